rtl/kh_pkg.sv
rtl/kh_sf_pkg.sv
rtl/kh_clkgate.sv
rtl/kh_sf_report.sv
+incdir+dv/unit/common
dv/unit/regs/tb_sf_report.sv
