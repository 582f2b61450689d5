# =============================================================================
# kh_fv_link_rx.sby  Proofs of the receive link and channels
# =============================================================================

# unit handshake kh_link_rx_ctl
# unit stop_clear kh_link_rx_ctl
# unit credit_bound kh_link_rx_chan
# unit credit_return kh_link_rx_chan
# unit cg_hold kh_link_rx_chan

[tasks]
handshake
stop_clear
credit_bound
credit_return
cg_hold

[options]
mode prove

[engines]
abc pdr

[script]
handshake:     read_slang -DSYNTHESIS -G PROPERTY="handshake" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
stop_clear:    read_slang -DSYNTHESIS -G PROPERTY="stop_clear" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
credit_bound:  read_slang -DSYNTHESIS -G PROPERTY="credit_bound" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
credit_return: read_slang -DSYNTHESIS -G PROPERTY="credit_return" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
cg_hold:       read_slang -DSYNTHESIS -G PROPERTY="cg_hold" --top kh_fv_link_rx kh_pkg.sv kh_fifo.sv kh_link_rx_ctl.sv kh_link_rx_chan.sv kh_fv_link_rx.sv
prep -top kh_fv_link_rx
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_link_rx_ctl.sv
rtl/kh_link_rx_chan.sv
dv/formal/kh_fv_link_rx.sv
