# unit done_once kh_snp
# unit done_bound kh_snp
# unit cg_hold kh_snp

[tasks]
done_once
done_bound
cg_hold

[options]
mode prove

[engines]
abc pdr

[script]
done_once:  read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="done_once" --top kh_fv_snp kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_fv_clkgate.sv kh_snp.sv kh_fv_snp.sv
done_bound: read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="done_bound" --top kh_fv_snp kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_fv_clkgate.sv kh_snp.sv kh_fv_snp.sv
cg_hold:    read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="cg_hold" --top kh_fv_snp kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_fv_clkgate.sv kh_snp.sv kh_fv_snp.sv
prep -top kh_fv_snp
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_rr_arb.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_snp.sv
dv/formal/kh_fv_snp.sv
