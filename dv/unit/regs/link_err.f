rtl/kh_pkg.sv
rtl/kh_rr_arb.sv
rtl/kh_link_err.sv
+incdir+dv/unit/common
dv/unit/regs/tb_link_err.sv
dv/formal/kh_sva_rr_arb.sv
