`verilator_config
// =============================================================================
// public.vlt  Nets the cocotb testbench reads in the coverage build
// =============================================================================

public_flat_rw -module "kh_tb" -var "*"
public_flat_rd -module "kh_hnf" -var "trk_valid"
public_flat_rd -module "kh_hnf" -var "trk_lkup_req"
public_flat_rd -module "kh_hnf" -var "sf_lkup_valid"
public_flat_rd -module "kh_hnf" -var "sf_lkup"
public_flat_rd -module "kh_hnf" -var "sf_lkup_ready"
public_flat_rw -module "kh_hnf" -var "cfg"
