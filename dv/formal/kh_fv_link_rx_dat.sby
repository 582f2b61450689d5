# =============================================================================
# kh_fv_link_rx_dat.sby  Proofs of the data receive channel and its buffer
# =============================================================================

# unit dat_credit_bound_3 kh_link_rx_chan
# unit dat_credit_bound_4 kh_link_rx_chan
# unit dat_credit_return_3 kh_link_rx_chan
# unit dat_credit_return_4 kh_link_rx_chan
# unit dat_order_3 kh_link_rx_chan
# unit dat_order_4 kh_link_rx_chan
# unit dat_write_once_3 kh_link_rx_chan
# unit dat_write_once_4 kh_link_rx_chan
# unit dat_cg_hold_3 kh_link_rx_chan
# unit dat_cg_hold_4 kh_link_rx_chan
# unit dat_invariants_3 kh_link_rx_chan
# unit dat_invariants_4 kh_link_rx_chan

[tasks]
dat_credit_bound_3
dat_credit_bound_4
dat_credit_return_3
dat_credit_return_4
dat_order_3
dat_order_4
dat_write_once_3
dat_write_once_4
dat_cg_hold_3
dat_cg_hold_4
dat_invariants_3
dat_invariants_4

[options]
mode prove

[engines]
abc pdr

[script]
dat_credit_bound_3:  read_slang -DSYNTHESIS -G PROPERTY="credit_bound" -G DEPTH=3 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_credit_bound_4:  read_slang -DSYNTHESIS -G PROPERTY="credit_bound" -G DEPTH=4 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_credit_return_3: read_slang -DSYNTHESIS -G PROPERTY="credit_return" -G DEPTH=3 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_credit_return_4: read_slang -DSYNTHESIS -G PROPERTY="credit_return" -G DEPTH=4 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_order_3:         read_slang -DSYNTHESIS -G PROPERTY="order" -G DEPTH=3 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_order_4:         read_slang -DSYNTHESIS -G PROPERTY="order" -G DEPTH=4 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_write_once_3:    read_slang -DSYNTHESIS -G PROPERTY="write_once" -G DEPTH=3 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_write_once_4:    read_slang -DSYNTHESIS -G PROPERTY="write_once" -G DEPTH=4 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_cg_hold_3:       read_slang -DSYNTHESIS -G PROPERTY="cg_hold" -G DEPTH=3 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_cg_hold_4:       read_slang -DSYNTHESIS -G PROPERTY="cg_hold" -G DEPTH=4 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_invariants_3:    read_slang -DSYNTHESIS -G PROPERTY="invariants" -G DEPTH=3 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
dat_invariants_4:    read_slang -DSYNTHESIS -G PROPERTY="invariants" -G DEPTH=4 --top kh_fv_link_rx_dat kh_pkg.sv kh_fv_clkgate.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx_dat.sv
prep -top kh_fv_link_rx_dat
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_link_rx_ctl.sv
rtl/kh_link_rx_chan.sv
dv/formal/kh_fv_link_rx_dat.sv
