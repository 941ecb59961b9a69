# Setup timing after floorplan

source $::env(SCRIPTS_DIR)/load.tcl
if {[env_var_equals TIMING_STAGE synth]} {
  load_design 1_synth.odb 1_synth.sdc
} else {
  load_design 2_1_floorplan.odb 2_1_floorplan.sdc
}

# Leave out recovery checks on the asynchronous resets, because the reset
# nets are not buffered until placement and would hide the data paths.
set sta_recovery_removal_checks_enabled 0

set report $::env(REPORTS_DIR)/timing_wc.rpt
set summary $::env(REPORTS_DIR)/timing_wc.txt
puts "timing: $::env(DESIGN_NAME) at the WC corner"

# Count cells and area
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set std_cells 0
set std_area 0.0
set macros 0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $inst_area}]
  } else {
    incr std_cells
    set std_area [expr {$std_area + $inst_area}]
  }
}

# Summarize the worst setup paths
set wns [worst_slack -max -corner WC]
set tns [total_negative_slack -max -corner WC]
set out [open $summary w]
puts $out "design $::env(DESIGN_NAME)"
puts $out "std_cells $std_cells"
puts $out "macros $macros"
puts $out [format "std_area_um2 %.0f" $std_area]
puts $out [format "macro_area_um2 %.0f" $macro_area]
puts $out [format "wns_ps %.1f" $wns]
puts $out [format "tns_ps %.1f" $tns]
# List the three worst paths with distinct start and end registers
set paths [find_timing_paths -path_delay max -corner WC -group_path_count 5000 \
  -endpoint_path_count 1 -sort_by_slack]
set seen {}
foreach path $paths {
  set start [get_full_name [get_property $path startpoint]]
  set end [get_full_name [get_property $path endpoint]]
  set key [regsub -all {\[[0-9]+\]} "$start $end" {}]
  if {[lsearch -exact $seen $key] >= 0} {
    continue
  }
  lappend seen $key
  set slack [get_property $path slack]

  # Count the cells after the launching register or port
  set depth 0
  foreach point [get_property $path points] {
    if {[get_property [get_property $point pin] direction] == "output"} {
      incr depth
    }
  }
  if {[string first "/" $start] >= 0} {
    incr depth -1
  }
  puts $out [format "path %.1f %d %s %s" $slack $depth $start $end]
  if {[llength $seen] == 3} {
    break
  }
}

# Flag unregistered paths from input to output ports
set data_inputs [delete_from_list [all_inputs] [get_ports {clk rst_n}]]
foreach path [find_timing_paths -path_delay max -corner WC -from $data_inputs \
  -to [all_outputs] -group_path_count 1] {
  puts $out [format "feedthrough %.1f %s %s" [get_property $path slack] \
    [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
}
close $out
puts [exec cat $summary]

# Write the full reports
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_checks -path_delay max -corner WC -group_path_count 50 -endpoint_path_count 1 \
  -format end -digits 1 >> $report
puts "timing: full paths in $report"
