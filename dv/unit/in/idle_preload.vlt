`verilator_config

// Idle count that the saturation case preloads
public_flat_rw -module "ftd_in" -var "idle_count"
