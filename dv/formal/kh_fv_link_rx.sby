# =============================================================================
# kh_fv_link_rx.sby  Proofs of the receive link and channels
# =============================================================================

# unit handshake kh_link_rx_ctl
# unit stop_clear kh_link_rx_ctl
# unit credit_bound_3 kh_link_rx_chan
# unit credit_bound_4 kh_link_rx_chan
# unit credit_return_3 kh_link_rx_chan
# unit credit_return_4 kh_link_rx_chan
# unit cg_hold_3 kh_link_rx_chan
# unit cg_hold_4 kh_link_rx_chan
# unit order_3 kh_link_rx_chan
# unit order_4 kh_link_rx_chan
# unit invariants_3 kh_link_rx_chan
# unit invariants_4 kh_link_rx_chan

[tasks]
handshake
stop_clear
credit_bound_3
credit_bound_4
credit_return_3
credit_return_4
cg_hold_3
cg_hold_4
order_3
order_4
invariants_3
invariants_4

[options]
mode prove

[engines]
abc pdr

[script]
handshake:       read_slang -DSYNTHESIS -G PROPERTY="handshake" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
stop_clear:      read_slang -DSYNTHESIS -G PROPERTY="stop_clear" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
credit_bound_3:  read_slang -DSYNTHESIS -G PROPERTY="credit_bound" -G DEPTH=3 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
credit_bound_4:  read_slang -DSYNTHESIS -G PROPERTY="credit_bound" -G DEPTH=4 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
credit_return_3: read_slang -DSYNTHESIS -G PROPERTY="credit_return" -G DEPTH=3 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
credit_return_4: read_slang -DSYNTHESIS -G PROPERTY="credit_return" -G DEPTH=4 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
cg_hold_3:       read_slang -DSYNTHESIS -G PROPERTY="cg_hold" -G DEPTH=3 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
cg_hold_4:       read_slang -DSYNTHESIS -G PROPERTY="cg_hold" -G DEPTH=4 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
order_3:         read_slang -DSYNTHESIS -G PROPERTY="order" -G DEPTH=3 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
order_4:         read_slang -DSYNTHESIS -G PROPERTY="order" -G DEPTH=4 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
invariants_3:    read_slang -DSYNTHESIS -G PROPERTY="invariants" -G DEPTH=3 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
invariants_4:    read_slang -DSYNTHESIS -G PROPERTY="invariants" -G DEPTH=4 --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
prep -top kh_fv_link_rx
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_link_rx_ctl.sv
rtl/kh_link_rx_chan.sv
dv/formal/kh_fv_link_rx.sv
