# =============================================================================
# kh_fv_sf_ecc.sby  Proofs of the snoop-filter SECDED functions
# =============================================================================

# unit clean kh_sf_pkg
# unit single_corrected kh_sf_pkg
# unit double_flagged kh_sf_pkg
# unit single_corrected_reduced kh_sf_pkg
# unit double_flagged_reduced kh_sf_pkg

[tasks]
clean
single_corrected
double_flagged
single_corrected_reduced
double_flagged_reduced

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
clean:                    read_slang -DSYNTHESIS -G PROPERTY="clean" --top kh_fv_sf_ecc kh_pkg.sv kh_sf_pkg.sv kh_fv_sf_ecc.sv
single_corrected:         read_slang -DSYNTHESIS -G PROPERTY="single_corrected" --top kh_fv_sf_ecc kh_pkg.sv kh_sf_pkg.sv kh_fv_sf_ecc.sv
double_flagged:           read_slang -DSYNTHESIS -G PROPERTY="double_flagged" --top kh_fv_sf_ecc kh_pkg.sv kh_sf_pkg.sv kh_fv_sf_ecc.sv
single_corrected_reduced: read_slang -DSYNTHESIS -DKH_CFG_REDUCED -G PROPERTY="single_corrected" --top kh_fv_sf_ecc kh_pkg.sv kh_sf_pkg.sv kh_fv_sf_ecc.sv
double_flagged_reduced:   read_slang -DSYNTHESIS -DKH_CFG_REDUCED -G PROPERTY="double_flagged" --top kh_fv_sf_ecc kh_pkg.sv kh_sf_pkg.sv kh_fv_sf_ecc.sv
prep -top kh_fv_sf_ecc
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
rtl/kh_sf_pkg.sv
dv/formal/kh_fv_sf_ecc.sv
