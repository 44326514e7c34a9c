`verilator_config

// Symbol index registers that the wrap test preloads after reset
public_flat_rw -module "ftd_in" -var "ftd_in_symbols"
public_flat_rw -module "ftd_sync_prep" -var "count"
public_flat_rw -module "ftd_plumb_sva" -var "written"
