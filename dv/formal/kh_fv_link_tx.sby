# =============================================================================
# kh_fv_link_tx.sby  Proofs of the transmit link and channel
# =============================================================================

# unit handshake kh_link_tx_ctl
# unit credit_count kh_link_tx_chan
# unit credit_return kh_link_tx_chan
# unit cg_hold kh_link_tx_chan
# unit reserve_count kh_link_tx_chan
# unit reserve_credit kh_link_tx_chan
# unit reserve_cg_hold kh_link_tx_chan

[tasks]
handshake
credit_count
credit_return
cg_hold
reserve_count
reserve_credit
reserve_cg_hold

[options]
mode prove

[engines]
abc pdr

[script]
handshake:       read_slang -DSYNTHESIS -G PROPERTY="handshake" --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
credit_count:    read_slang -DSYNTHESIS -G PROPERTY="credit_count" --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
credit_return:   read_slang -DSYNTHESIS -G PROPERTY="credit_return" --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
cg_hold:         read_slang -DSYNTHESIS -G PROPERTY="cg_hold" --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
reserve_count:   read_slang -DSYNTHESIS -G PROPERTY="reserve_count" -G RESERVE=1 --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
reserve_credit:  read_slang -DSYNTHESIS -G PROPERTY="reserve_credit" -G RESERVE=1 --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
reserve_cg_hold: read_slang -DSYNTHESIS -G PROPERTY="reserve_cg_hold" -G RESERVE=1 --top kh_fv_link_tx kh_pkg.sv kh_link_tx_ctl.sv kh_link_tx_chan.sv kh_fv_link_tx.sv
prep -top kh_fv_link_tx
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_link_tx_ctl.sv
rtl/kh_link_tx_chan.sv
dv/formal/kh_fv_link_tx.sv
