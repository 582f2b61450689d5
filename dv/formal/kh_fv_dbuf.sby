# =============================================================================
# kh_fv_dbuf.sby  Proofs of the line buffer allocation
# =============================================================================

# unit alloc_unique kh_dbuf
# unit none_lost kh_dbuf
# unit credits kh_dbuf
# timeout credits 1800

[tasks]
alloc_unique
none_lost
credits

[options]
alloc_unique: mode prove
none_lost:    mode bmc
none_lost:    depth 7
credits:      mode bmc
credits:      depth 12

[engines]
alloc_unique: abc pdr
none_lost:    abc bmc3
credits:      abc bmc3

[script]
alloc_unique: read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="alloc_unique" --top kh_fv_dbuf kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_ram_1r1w.sv kh_fv_clkgate.sv kh_dbuf_rd.sv kh_dbuf.sv kh_fv_dbuf.sv
none_lost:    read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="none_lost" --top kh_fv_dbuf kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_ram_1r1w.sv kh_fv_clkgate.sv kh_dbuf_rd.sv kh_dbuf.sv kh_fv_dbuf.sv
credits:      read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="credits" --top kh_fv_dbuf kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_ram_1r1w.sv kh_fv_clkgate.sv kh_dbuf_rd.sv kh_dbuf.sv kh_fv_dbuf.sv
prep -top kh_fv_dbuf
# Registers without reset start at zero. Each is written before it is read.
flatten
setundef -init -zero
opt -full
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_rr_arb.sv
rtl/kh_ram_1r1w.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_dbuf_rd.sv
rtl/kh_dbuf.sv
dv/formal/kh_fv_dbuf.sv
