# =============================================================================
# kh_fv_pocq_direct.sby  Proofs of the tracker's buffer allocation
# =============================================================================

# unit waiter kh_pocq_direct
# unit credit kh_pocq_direct
# unit reserve kh_pocq_direct
# unit cg_hold kh_pocq_direct
# unit amo kh_pocq_direct

[tasks]
waiter
credit
reserve
cg_hold
amo

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
waiter:  read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="waiter" --top kh_fv_pocq_direct kh_pkg.sv kh_pocq_pkg.sv kh_fv_clkgate.sv kh_pocq_arb.sv kh_pocq_direct.sv kh_fv_pocq_direct.sv
credit:  read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="credit" --top kh_fv_pocq_direct kh_pkg.sv kh_pocq_pkg.sv kh_fv_clkgate.sv kh_pocq_arb.sv kh_pocq_direct.sv kh_fv_pocq_direct.sv
reserve: read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="reserve" --top kh_fv_pocq_direct kh_pkg.sv kh_pocq_pkg.sv kh_fv_clkgate.sv kh_pocq_arb.sv kh_pocq_direct.sv kh_fv_pocq_direct.sv
cg_hold: read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="cg_hold" --top kh_fv_pocq_direct kh_pkg.sv kh_pocq_pkg.sv kh_fv_clkgate.sv kh_pocq_arb.sv kh_pocq_direct.sv kh_fv_pocq_direct.sv
amo:     read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="amo" --top kh_fv_pocq_direct kh_pkg.sv kh_pocq_pkg.sv kh_fv_clkgate.sv kh_pocq_arb.sv kh_pocq_direct.sv kh_fv_pocq_direct.sv
prep -top kh_fv_pocq_direct
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_pocq_pkg.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_pocq_arb.sv
rtl/kh_pocq_direct.sv
dv/formal/kh_fv_pocq_direct.sv
