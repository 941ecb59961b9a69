`verilator_config

// Full case default
// The sine table decodes all 256 values of its 8-bit index, so its default
// item can never be selected. Verilator still counts it as a case item.
coverage_off -file "*rtl/plk_rot_sin.v" -lines 270
