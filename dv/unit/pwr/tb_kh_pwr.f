rtl/kh_pkg.sv
rtl/kh_sync.sv
rtl/kh_pwr_coh.sv
rtl/kh_pwr_way.sv
rtl/kh_pwr_q.sv
rtl/kh_pwr.sv
dv/unit/pwr/tb_kh_pwr.sv
