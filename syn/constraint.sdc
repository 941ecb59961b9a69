# Block clock and port constraints

set clk_period 3000
create_clock -name clk -period $clk_period [get_ports clk]

# Port delays, taken from the clock at a register of the design. A unit laid
# out alone has its own clock tree, up to 600 ps deep at the BC corner, while
# its neighbour in the block shares that tree, so the delays are measured from
# where the clock reaches the registers rather than from the clk port. Before
# the clock tree is built the register's clock arrives at zero.
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
set reference_pin [lindex [all_registers -clock_pins] 0]
set_input_delay -max [expr $clk_period * 0.30] -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min [expr $clk_period * 0.05] -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max [expr $clk_period * 0.30] -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min [expr $clk_period * 0.05] -clock clk -reference_pin $reference_pin [all_outputs]

# The block's rst_n port only clears the reset synchronizer, whose release is
# on the clock, so the port itself has no timed path. In a unit laid out alone
# rst_n is the synchronized reset, which has no buffer tree before placement.
# It is cut here too, and syn/cts_hooks.tcl times its release from clock tree
# synthesis on.
set_false_path -from [get_ports rst_n]

# The synchronized reset of plk_top also reaches data pins, but its net of
# some 100,000 loads has no buffer tree until placement. Runs that stop
# before placement set PLK_PREPLACE to cut the paths it launches, because
# setup repair would otherwise spend itself on them. syn/timing.tcl counts
# them separately.
if {[info exists ::env(PLK_PREPLACE)]} {
  set reset_cells [get_cells -quiet {u_rst_sync*}]
  if {[llength $reset_cells] > 0} {
    set_false_path -from $reset_cells
  }
}
