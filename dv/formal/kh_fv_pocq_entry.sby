# =============================================================================
# kh_fv_pocq_entry.sby  Clock-gate proof of a tracker entry
# =============================================================================

# unit cg_hold kh_pocq_entry

[tasks]
cg_hold

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
cg_hold: read_slang -DSYNTHESIS -G PROPERTY="cg_hold" --top kh_fv_pocq_entry kh_pkg.sv kh_pocq_pkg.sv kh_fv_clkgate.sv kh_pocq_entry.sv kh_fv_pocq_entry.sv
prep -top kh_fv_pocq_entry
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_pocq_pkg.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_pocq_entry.sv
dv/formal/kh_fv_pocq_entry.sv
