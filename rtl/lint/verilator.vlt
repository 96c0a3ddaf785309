`verilator_config

// assertions name the asynchronous reset in disable iff, which Verilator counts as a synchronous use
lint_off -rule SYNCASYNCNET
