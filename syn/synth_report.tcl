source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

set report_file $::env(WORK_HOME)/synth_$::env(FLOW_VARIANT)_report.txt
set out [open $report_file w]

# CELLS AND AREA
set block [ord::get_db_block]
set std_count 0
set std_area 0.0
set macro_count 0
set macro_area 0.0
array set macro_kinds {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[ord::dbu_to_microns [$master getWidth]] * [ord::dbu_to_microns [$master getHeight]]}]
  if { [$master isBlock] } {
    incr macro_count
    set macro_area [expr {$macro_area + $area}]
    set name [$master getName]
    if { [info exists macro_kinds($name)] } {
      incr macro_kinds($name)
    } else {
      set macro_kinds($name) 1
    }
  } else {
    incr std_count
    set std_area [expr {$std_area + $area}]
  }
}

puts $out "Build: $::env(FLOW_VARIANT)"
puts $out ""
puts $out [format "%-28s %10s %14s" "Group" "Count" "Area (um2)"]
puts $out [format "%-28s %10d %14.1f" "standard cells" $std_count $std_area]
puts $out [format "%-28s %10d %14.1f" "macros" $macro_count $macro_area]
foreach name [lsort [array names macro_kinds]] {
  puts $out [format "  %-26s %10d" $name $macro_kinds($name)]
}
puts $out [format "%-28s %10d %14.1f" "total" [expr {$std_count + $macro_count}] \
  [expr {$std_area + $macro_area}]]

# SETUP AT THE SLOW CORNER
# Reset and enable nets are still unbuffered before placement, so recovery and
# removal checks on the asynchronous reset pins are left out and only data pins
# are timed.
sta::set_recovery_removal_checks_enabled 0
puts $out ""
puts $out [format "Worst setup slack at WC: %.1f ps" [sta::worst_slack -max -corner WC]]
puts $out [format "Total negative setup slack at WC: %.1f ps" \
  [sta::total_negative_slack -max -corner WC]]
puts $out "\nWorst endpoints at WC (one path each)"
close $out

report_checks -path_delay max -corner WC -group_path_count 25 -endpoint_path_count 1 \
  -unique_paths_to_endpoint -format end >> $report_file

set out [open $report_file a]
puts $out "\nWorst paths at WC"
close $out
report_checks -path_delay max -corner WC -group_path_count 5 -endpoint_path_count 1 \
  -fields {fanout cap slew} -digits 1 >> $report_file

# PATHS BY UNIT
# The worst path into each group below, so that the paths the review named are
# reported even when another path is worse. A group that matches no pin is
# written as missing, which the reader must treat as not measured.
proc report_group { title pattern } {
  global report_file
  set pins [get_pins -quiet $pattern]
  set out [open $report_file a]
  if { [llength $pins] == 0 } {
    puts $out "\n$title: MISSING, no pin matches $pattern"
    close $out
    return
  }
  puts $out [format "\n%s (%d endpoints)" $title [llength $pins]]
  close $out
  report_checks -path_delay max -corner WC -to $pins -group_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report_file
}

# The patterns leave out the unit's instance name, so that they match in the
# top build and in the build of the unit alone.
report_group "Trie level 4 macro inputs" {*g_level?4?.u_ram.u_sram.*/*_in*}
report_group "Route result macro inputs" {*u_result_ram.u_sram.*/*_in*}
report_group "Perform decision registers" {*maint_hit_s0*/D}
report_group "Error log" {*u_error_log.*/D}
report_group "Buddy allocators" {*g_alloc*/D}
