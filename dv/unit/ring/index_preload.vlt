`verilator_config

// The wrap phase preloads the checker's symbol count once from the testbench
lint_off -rule MULTIDRIVEN -file "*/ftd_plumb_sva.sv" -match "*written*"
