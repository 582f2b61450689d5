rtl/kh_pkg.sv
rtl/kh_clkgate.sv
rtl/kh_rr_arb.sv
rtl/kh_pocq_arb.sv
rtl/kh_pocq_err.sv
dv/formal/kh_sva_rr_arb.sv
dv/formal/kh_sva_pocq_arb.sv
+incdir+dv/unit/common
dv/unit/regs/tb_pocq_err.sv
