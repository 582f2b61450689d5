rtl/kh_pkg.sv
rtl/kh_clkgate.sv
rtl/kh_excl.sv
dv/unit/excl/tb_excl.sv
dv/formal/kh_sva_excl.sv
