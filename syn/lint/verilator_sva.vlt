`verilator_config

// Checkers sample the asynchronous reset in disable iff, which builds no logic
lint_off -rule SYNCASYNCNET
