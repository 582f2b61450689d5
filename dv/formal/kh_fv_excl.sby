# =============================================================================
# kh_fv_excl.sby  Clock-gate proof of the exclusive monitor
# =============================================================================

# unit cg_hold kh_excl

[tasks]
cg_hold

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
cg_hold: read_slang -DSYNTHESIS -G PROPERTY="cg_hold" --top kh_fv_excl kh_pkg.sv kh_fv_clkgate.sv kh_excl.sv kh_fv_excl.sv
prep -top kh_fv_excl
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_excl.sv
dv/formal/kh_fv_excl.sv
