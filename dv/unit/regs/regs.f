rtl/kh_pkg.sv
rtl/kh_clkgate.sv
rtl/kh_regs_evt_sum.sv
rtl/kh_regs_cnt.sv
rtl/kh_regs_errlog.sv
rtl/kh_regs.sv
dv/unit/regs/tb_regs.sv
