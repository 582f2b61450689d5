# =============================================================================
# kh_fv_snp.sby  Bounded checks of the snoop unit
# =============================================================================

# unit done_once kh_snp
# unit cg_hold kh_snp

[tasks]
done_once
cg_hold

[options]
mode bmc
depth 8

[engines]
abc bmc3

[script]
done_once: read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="done_once" --top kh_fv_snp kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_fv_clkgate.sv kh_snp.sv kh_fv_snp.sv
cg_hold:   read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="cg_hold" --top kh_fv_snp kh_pkg.sv kh_fifo.sv kh_rr_arb.sv kh_fv_clkgate.sv kh_snp.sv kh_fv_snp.sv
prep -top kh_fv_snp
# Registers without reset start at zero. Each is written before it is read.
flatten
setundef -init -zero
opt -full
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_fifo.sv
rtl/kh_rr_arb.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_snp.sv
dv/formal/kh_fv_snp.sv
