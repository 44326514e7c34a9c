`verilator_config

// The synchronizer checker counts the locks made on an open window from it
lint_off -rule UNUSEDSIGNAL -file "*/ftd_sync_decide.v" -match "*'best_early'*"
