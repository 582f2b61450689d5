# =============================================================================
# kh_fv_pocq_free.sby  Proofs of the tracker free list
# =============================================================================

# unit alloc_unique kh_pocq_free
# unit none_lost kh_pocq_free
# unit counts kh_pocq_free
# unit none_lost_reduced kh_pocq_free

[tasks]
alloc_unique
none_lost
counts
none_lost_reduced

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
alloc_unique:      read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="alloc_unique" --top kh_fv_pocq_free kh_pkg.sv kh_fv_clkgate.sv kh_pocq_free.sv kh_fv_pocq_free.sv
none_lost:         read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="none_lost" --top kh_fv_pocq_free kh_pkg.sv kh_fv_clkgate.sv kh_pocq_free.sv kh_fv_pocq_free.sv
none_lost_reduced: read_slang -DSYNTHESIS -DKH_CFG_REDUCED -G PROPERTY="none_lost" --top kh_fv_pocq_free kh_pkg.sv kh_fv_clkgate.sv kh_pocq_free.sv kh_fv_pocq_free.sv
counts:            read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="counts" --top kh_fv_pocq_free kh_pkg.sv kh_fv_clkgate.sv kh_pocq_free.sv kh_fv_pocq_free.sv
prep -top kh_fv_pocq_free
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_pocq_free.sv
dv/formal/kh_fv_pocq_free.sv
