# =============================================================================
# kh_fv_rr_arb.sby  Proofs of the round-robin arbiter
# =============================================================================

# unit grant_legal kh_rr_arb
# unit wait_bound kh_rr_arb

[tasks]
grant_legal
wait_bound

[options]
mode prove

[engines]
abc pdr

[script]
grant_legal: read_slang -DSYNTHESIS -G PROPERTY="grant_legal" -G N=8 --top kh_fv_rr_arb kh_rr_arb.sv kh_fv_rr_arb.sv
wait_bound:  read_slang -DSYNTHESIS -G PROPERTY="wait_bound" -G N=8 --top kh_fv_rr_arb kh_rr_arb.sv kh_fv_rr_arb.sv
prep -top kh_fv_rr_arb
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_rr_arb.sv
dv/formal/kh_fv_rr_arb.sv
