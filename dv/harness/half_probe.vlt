`verilator_config

// Half boundaries and engine stalls that --halves counts
public_flat_rd -module "ftd_ctl_seq" -var "ftd_seq_half_start"
public_flat_rd -module "ftd_ctl_seq" -var "ftd_seq_half_c2"
public_flat_rd -module "ftd_ctl_seq" -var "ftd_seq_half_first"
public_flat_rd -module "ftd_ctl_seq" -var "ftd_llr_half_done"
public_flat_rd -module "ftd_ctl_seq" -var "ftd_pi_xw_done"
public_flat_rd -module "ftd_pi_xbank" -var "ftd_eng_hold"
public_flat_rd -module "ftd_pi_xbank" -var "ftd_eng_starve"
