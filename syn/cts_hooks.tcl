# Clock tree hooks

source [file join [file dirname [info script]] place_hooks.tcl]

# Time the synchronized reset of a unit laid out alone from here on, after
# placement has buffered its net, so that clock tree repair and sign-off see
# recovery and removal at every flip-flop. Its delays stand for the
# synchronizer's clock-to-output and the block's reset tree down to the unit,
# taken from a register's clock as for the data ports in constraint.sdc.
if {$::env(DESIGN_NAME) != "plk_top"} {
  set reset_port [get_ports rst_n]
  set reset_period [get_property [get_clocks clk] period]
  set reset_reference [lindex [all_registers -clock_pins] 0]
  unset_path_exceptions -from $reset_port
  set_input_delay -max [expr {$reset_period * 0.30}] -clock clk -reference_pin $reset_reference \
    $reset_port
  set_input_delay -min [expr {$reset_period * 0.05}] -clock clk -reference_pin $reset_reference \
    $reset_port
  set sta_recovery_removal_checks_enabled 1
  puts "cts_hooks: rst_n timed with recovery and removal checks"
}
