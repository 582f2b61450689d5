rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_clkgate.sv
rtl/kh_amo_alu.sv
rtl/kh_amo.sv
dv/unit/amo/tb_amo.sv
