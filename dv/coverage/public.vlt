`verilator_config
// =============================================================================
// public.vlt  Nets the cocotb testbench reads in the coverage build
// =============================================================================

public_flat_rw -module "kh_tb" -var "*"
public_flat_rw -module "kh_hnf" -var "cfg"

// Observation nets of interface specification section 13.1
public_flat_rd -module "kh_hnf" -var "cg_en_trk"
public_flat_rd -module "kh_hnf" -var "cg_en_buf"
public_flat_rd -module "kh_hnf" -var "cg_en_pipe"
public_flat_rd -module "kh_hnf" -var "sf_macro_ce"
public_flat_rd -module "kh_hnf" -var "trk_valid"
public_flat_rd -module "kh_hnf" -var "trk_lkup_req"
public_flat_rd -module "kh_hnf" -var "sf_lkup_valid"
public_flat_rd -module "kh_hnf" -var "sf_lkup"
public_flat_rd -module "kh_hnf" -var "sf_lkup_ready"
public_flat_rd -module "kh_hnf" -var "connected"
public_flat_rd -module "kh_hnf" -var "sweep_valid"
public_flat_rd -module "kh_hnf" -var "sweep"
public_flat_rd -module "kh_hnf" -var "sweep_ready"
public_flat_rd -module "kh_hnf" -var "sweep_done"
public_flat_rd -module "kh_hnf" -var "macro_read"
public_flat_rd -module "kh_hnf" -var "macro_alloc"
public_flat_rd -module "kh_hnf" -var "macro_pwr"
public_flat_rd -module "kh_hnf" -var "sf_ways"
public_flat_rd -module "kh_hnf" -var "way_busy"
public_flat_rd -module "kh_hnf" -var "way_change"
public_flat_rd -module "kh_hnf" -var "sf_occupancy"
public_flat_rd -module "kh_hnf" -var "quiesce"
public_flat_rd -module "kh_hnf" -var "qstate"
public_flat_rd -module "kh_hnf" -var "err_valid"
public_flat_rd -module "kh_hnf" -var "err"

// Lookup results of the snoop filter, read by the disconnect tests
public_flat_rd -module "kh_sf" -var "o_res_valid"
public_flat_rd -module "kh_sf" -var "o_res"
