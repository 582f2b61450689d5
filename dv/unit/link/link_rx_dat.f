rtl/kh_pkg.sv
rtl/kh_clkgate.sv
rtl/kh_link_rx_chan.sv
dv/unit/link/tb_link_rx_dat.sv
