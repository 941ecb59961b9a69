`verilator_config

// The reset synchronizer output drives the asynchronous resets of the block by design
lint_off -rule SYNCASYNCNET -file "*plk_rst_sync.v"
