-f dv/tb/kh_tb.f
dv/tb/kh_tb_cover.sv
