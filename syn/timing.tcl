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
array set unit_cells {}
array set unit_macros {}
array set unit_area {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set inst_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set slash [string first "/" [$inst getName]]
  set owner [expr {$slash < 0 ? $::env(DESIGN_NAME) : [string range [$inst getName] 0 [expr {$slash - 1}]]}]
  if {[$master isBlock]} {
    incr macros
    incr unit_macros($owner)
    set macro_area [expr {$macro_area + $inst_area}]
  } else {
    incr std_cells
    incr unit_cells($owner)
    if {![info exists unit_area($owner)]} {
      set unit_area($owner) 0.0
    }
    set unit_area($owner) [expr {$unit_area($owner) + $inst_area}]
    set std_area [expr {$std_area + $inst_area}]
  }
}

# Count flip-flops per unit and group them by register name
array set unit_flops {}
array set group_bits {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock] || ![$master isSequential]} {
    continue
  }
  set name [$inst getName]
  regsub {\$_.*$} $name {} name
  regsub -all {\\} $name {} name
  regsub -all {\[[0-9]+\]} $name {} name
  set slash [string first "/" $name]
  set owner [expr {$slash < 0 ? $::env(DESIGN_NAME) : [string range $name 0 [expr {$slash - 1}]]}]
  set key "$owner $name"
  incr unit_flops($owner)
  if {[info exists group_bits($key)]} {
    incr group_bits($key)
  } else {
    set group_bits($key) 1
  }
}
set groups {}
foreach key [array names group_bits] {
  lappend groups [list $key $group_bits($key)]
}
set groups [lsort -integer -decreasing -index 1 $groups]

# The synchronized reset also reaches data pins in some units. It has no
# buffer tree before placement, so those paths are counted and then left out
# of the summary below, as constraint.sdc does for the floorplan repair.
set reset_cells [get_cells -quiet {u_rst_sync*}]
set reset_lines {}
if {[llength $reset_cells] > 0} {
  unset_path_exceptions -from $reset_cells
  set reset_paths [find_timing_paths -path_delay max -corner WC -from $reset_cells \
    -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  array set reset_units {}
  foreach path $reset_paths {
    set end [get_full_name [get_property $path endpoint]]
    incr reset_units([lindex [split $end "/"] 0])
  }
  foreach owner [lsort [array names reset_units]] {
    lappend reset_lines "reset_data_endpoints $owner $reset_units($owner)"
  }
  if {[llength $reset_paths] > 0} {
    set first [lindex $reset_paths 0]
    lappend reset_lines [format "reset_data_worst_ps %.1f %s" [get_property $first slack] \
      [get_full_name [get_property $first endpoint]]]
  }
  # Path objects do not survive a change of exceptions, so keep only the lines
  unset -nocomplain reset_paths first path
  set_false_path -from $reset_cells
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
foreach owner [lsort [array names unit_cells]] {
  set owner_macros [expr {[info exists unit_macros($owner)] ? $unit_macros($owner) : 0}]
  set owner_flops [expr {[info exists unit_flops($owner)] ? $unit_flops($owner) : 0}]
  puts $out [format "cells %s %d flops %d macros %d std_area_um2 %.0f" $owner \
    $unit_cells($owner) $owner_flops $owner_macros $unit_area($owner)]
  set shown 0
  foreach entry $groups {
    if {[lindex [lindex $entry 0] 0] == $owner && $shown < 5} {
      puts $out "register_group [lindex $entry 1] [lindex $entry 0]"
      incr shown
    }
  }
}
puts $out [format "wns_ps %.1f" $wns]
puts $out [format "tns_ps %.1f" $tns]
foreach line $reset_lines {
  puts $out $line
}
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
# Group endpoints by unit and list the paths that cross a unit boundary
if {[info exists ::env(PLK_UNITS)] && $::env(PLK_UNITS) != ""} {
  set margin 400.0
  foreach unit $::env(PLK_UNITS) {
    set short [string range $unit 4 end]
    set unit_of(u_$short) $unit
    set unit_worst($unit) ""
    set unit_short($unit) 0
  }
  set top_worst ""
  set crossings {}
  set crossing_short 0
  set seen_pairs {}
  set paths [find_timing_paths -path_delay max -corner WC -group_path_count 50000 \
    -endpoint_path_count 1 -sort_by_slack]
  puts $out "paths_scanned [llength $paths]"
  if {[llength $paths] > 0} {
    puts $out [format "scan_cutoff_ps %.1f" [get_property [lindex $paths end] slack]]
  }
  foreach path $paths {
    set start [get_full_name [get_property $path startpoint]]
    set end [get_full_name [get_property $path endpoint]]
    set slack [get_property $path slack]
    set start_inst [lindex [split $start "/"] 0]
    set end_inst [lindex [split $end "/"] 0]
    set start_unit [expr {[info exists unit_of($start_inst)] ? $unit_of($start_inst) : "plk_top"}]
    set end_unit [expr {[info exists unit_of($end_inst)] ? $unit_of($end_inst) : "plk_top"}]
    if {$end_unit == "plk_top"} {
      if {$top_worst == ""} {
        set top_worst $slack
      }
    } else {
      if {$unit_worst($end_unit) == ""} {
        set unit_worst($end_unit) $slack
      }
      if {$slack < $margin} {
        incr unit_short($end_unit)
      }
    }
    if {$start_unit != $end_unit} {
      if {$slack < $margin} {
        incr crossing_short
      }
      set pair "$start_unit $end_unit"
      if {[lsearch -exact $seen_pairs $pair] < 0 && [llength $seen_pairs] < 40} {
        lappend seen_pairs $pair
        set depth 0
        foreach point [get_property $path points] {
          if {[get_property [get_property $point pin] direction] == "output"} {
            incr depth
          }
        }
        if {[string first "/" $start] >= 0} {
          incr depth -1
        }
        lappend crossings [format "crossing %.1f %d %s %s %s %s" $slack $depth \
          $start_unit $end_unit $start $end]
      }
    }
  }
  foreach unit $::env(PLK_UNITS) {
    set worst [expr {$unit_worst($unit) == "" ? "none" : [format %.1f $unit_worst($unit)]}]
    puts $out "unit $unit $worst $unit_short($unit)"
  }
  puts $out "unit plk_top [expr {$top_worst == "" ? "none" : [format %.1f $top_worst]}] -"
  puts $out "crossings_below_margin $crossing_short"
  foreach line $crossings {
    puts $out $line
  }
}
close $out
puts [exec cat $summary]

# Write the full reports
report_checks -path_delay max -corner WC -group_path_count 3 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 > $report
report_checks -path_delay max -corner WC -group_path_count 50 -endpoint_path_count 1 \
  -format end -digits 1 >> $report
puts "timing: full paths in $report"
