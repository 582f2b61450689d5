# =============================================================================
# kh_fv_pocq_arb.sby  Proofs of the tracker held-grant arbiter
# =============================================================================

# unit grant_legal kh_pocq_arb
# unit grant_held kh_pocq_arb
# unit wait_bound kh_pocq_arb
# unit held_output kh_pocq_arb
# unit grant_legal_nohold kh_pocq_arb
# unit wait_bound_nohold kh_pocq_arb
# unit held_output_nohold kh_pocq_arb

[tasks]
grant_legal
grant_held
wait_bound
held_output
grant_legal_nohold
wait_bound_nohold
held_output_nohold

[options]
mode prove

[engines]
abc pdr

[script]
grant_legal:        read_slang -DSYNTHESIS -G PROPERTY="grant_legal" --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
grant_held:         read_slang -DSYNTHESIS -G PROPERTY="grant_held" --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
wait_bound:         read_slang -DSYNTHESIS -G PROPERTY="wait_bound" --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
held_output:        read_slang -DSYNTHESIS -G PROPERTY="held_output" --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
grant_legal_nohold: read_slang -DSYNTHESIS -G PROPERTY="grant_legal" -G HOLD=0 --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
wait_bound_nohold:  read_slang -DSYNTHESIS -G PROPERTY="wait_bound" -G HOLD=0 --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
held_output_nohold: read_slang -DSYNTHESIS -G PROPERTY="held_output" -G HOLD=0 --top kh_fv_pocq_arb kh_pocq_arb.sv kh_fv_pocq_arb.sv
prep -top kh_fv_pocq_arb
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pocq_arb.sv
dv/formal/kh_fv_pocq_arb.sv
