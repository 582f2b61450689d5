rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_rr_arb.sv
rtl/kh_clkgate.sv
rtl/kh_link_rx_chan.sv
rtl/kh_link_rx_ctl.sv
rtl/kh_link_tx_chan.sv
rtl/kh_link_tx_ctl.sv
rtl/kh_link_dat_merge.sv
rtl/kh_link_err.sv
rtl/kh_link_fwd.sv
rtl/kh_link.sv
dv/unit/link/tb_link_reserve.sv
dv/formal/kh_sva_link_tx_chan.sv
dv/formal/kh_sva_link_tx_ctl.sv
