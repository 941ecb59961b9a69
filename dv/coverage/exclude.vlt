`verilator_config
// Coverage exclusions
