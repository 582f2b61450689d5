-f rtl/kh_hnf.f
dv/tb/kh_tb.sv
