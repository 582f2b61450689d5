-f rtl/kh_hnf.f
dv/tb/kh_tb.sv
dv/formal/kh_sva_link_rx_chan.sv
dv/formal/kh_sva_link_rx_dat.sv
dv/formal/kh_sva_link_rx_ctl.sv
dv/formal/kh_sva_link_tx_chan.sv
dv/formal/kh_sva_link_tx_ctl.sv
dv/formal/kh_sva_pocq_arb.sv
dv/formal/kh_sva_pocq_cam.sv
dv/formal/kh_sva_pocq_free.sv
dv/formal/kh_sva_rr_arb.sv
dv/formal/kh_sva_sf_ecc.sv
dv/formal/kh_sva_excl.sv
dv/formal/kh_sva_pocq_entry.sv
dv/formal/kh_sva_pocq_victim.sv
dv/formal/kh_sva_snp.sv
dv/formal/kh_sva_dbuf.sv
