`verilator_config

// Shared include files declare constants that not every including module uses
lint_off -rule UNUSEDPARAM -file "*include/plk_*.vh"

// The reset synchronizer output drives the asynchronous resets of the block by design
lint_off -rule SYNCASYNCNET -file "*plk_rst_sync.v"
