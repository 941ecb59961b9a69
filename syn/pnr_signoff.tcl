# Routed sign-off figures per corner

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# Time on the extracted wires, as the flow's final report does
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary $::env(REPORTS_DIR)/6_signoff.txt
puts "signoff: $::env(DESIGN_NAME) at the corners $::env(CORNERS)"
set out [open $summary w]
puts $out "design $::env(DESIGN_NAME)"

# Worst setup and hold slack per corner
set sta_recovery_removal_checks_enabled 1
set async_pins [all_registers -async_pins]
foreach corner $::env(CORNERS) {
  puts $out [format "setup_ws_ps %s %.1f" $corner [worst_slack -max -corner $corner]]
  puts $out [format "setup_tns_ps %s %.1f" $corner [total_negative_slack -max -corner $corner]]
  puts $out [format "hold_ws_ps %s %.1f" $corner [worst_slack -min -corner $corner]]
  puts $out [format "hold_tns_ps %s %.1f" $corner [total_negative_slack -min -corner $corner]]

  # Report the reset release apart, and none where rst_n reaches no timed clear
  foreach {kind delay} {recovery max removal min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner -to $async_pins]
    if {[llength $paths] == 0} {
      puts $out [format "%s_ws_ps %s none" $kind $corner]
    } else {
      puts $out [format "%s_ws_ps %s %.1f" $kind $corner [get_property [lindex $paths 0] slack]]
    }
  }
}

# Count signal nets with two or more pins and no wire
set block [ord::get_db_block]
set unrouted {}
set signal_nets 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] == "NULL"} {
    lappend unrouted [$net getName]
  }
}
puts $out "signal_nets $signal_nets"
puts $out "unrouted_nets [llength $unrouted]"
foreach name [lrange $unrouted 0 9] {
  puts $out "unrouted_net $name"
}
close $out
puts [exec cat $summary]

# Write the worst paths of each corner
set report $::env(REPORTS_DIR)/6_signoff.rpt
set file [open $report w]
close $file
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    report_checks -path_delay $delay -corner $corner -group_path_count 3 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
    report_checks -path_delay $delay -corner $corner -to $async_pins -group_path_count 1 \
      -endpoint_path_count 1 -fields {fanout cap slew} -digits 1 >> $report
  }
}
puts "signoff: paths in $report"
