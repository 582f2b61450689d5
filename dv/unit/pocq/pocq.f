rtl/kh_pkg.sv
rtl/kh_pocq_pkg.sv
rtl/kh_rr_arb.sv
rtl/kh_clkgate.sv
rtl/kh_excl.sv
rtl/kh_pocq_arb.sv
rtl/kh_pocq_cam.sv
rtl/kh_pocq_entry.sv
rtl/kh_pocq_victim.sv
rtl/kh_pocq_free.sv
rtl/kh_pocq_order.sv
rtl/kh_pocq_err.sv
rtl/kh_pocq_direct.sv
rtl/kh_pocq_issue.sv
rtl/kh_pocq.sv
+incdir+dv/unit/pocq
dv/unit/pocq/tb_pocq.sv
dv/formal/kh_sva_rr_arb.sv
dv/formal/kh_sva_pocq_arb.sv
dv/formal/kh_sva_pocq_cam.sv
dv/formal/kh_sva_pocq_free.sv
dv/formal/kh_sva_pocq_entry.sv
dv/formal/kh_sva_pocq_victim.sv
dv/formal/kh_sva_excl.sv
