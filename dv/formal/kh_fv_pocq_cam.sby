# =============================================================================
# kh_fv_pocq_cam.sby  Bounded checks of the line hazard CAM
# =============================================================================

# unit one_active kh_pocq_cam
# unit arrival_order kh_pocq_cam
# unit links kh_pocq_cam
# timeout one_active 900
# timeout links 900

[tasks]
one_active
arrival_order
links

[options]
mode bmc
depth 7

[engines]
abc bmc3

[script]
one_active:    read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="one_active" --top kh_fv_pocq_cam kh_pkg.sv kh_fv_clkgate.sv kh_pocq_cam.sv kh_fv_pocq_cam.sv
arrival_order: read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="arrival_order" --top kh_fv_pocq_cam kh_pkg.sv kh_fv_clkgate.sv kh_pocq_cam.sv kh_fv_pocq_cam.sv
links:         read_slang -DSYNTHESIS -DKH_CFG_FORMAL -G PROPERTY="links" --top kh_fv_pocq_cam kh_pkg.sv kh_fv_clkgate.sv kh_pocq_cam.sv kh_fv_pocq_cam.sv
prep -top kh_fv_pocq_cam
# Registers without reset start at zero. Each is written before it is read.
flatten
setundef -init -zero
opt -full
select -assert-min 1 t:$check t:$assert

[files]
rtl/kh_pkg.sv
dv/formal/kh_fv_clkgate.sv
rtl/kh_pocq_cam.sv
dv/formal/kh_fv_pocq_cam.sv
