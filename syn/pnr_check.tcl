source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(WORK_HOME)/pnr_$::env(FLOW_VARIANT)_report.txt
set out [open $report_file w]
set failures {}

# ROUTING
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $terminals > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $out "Unrouted signal nets: $unrouted"
if { $unrouted != 0 } {
  lappend failures "unrouted nets"
}

# ROUTER DRC
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  puts $out "Router DRC report missing"
  lappend failures "no DRC report"
} else {
  set handle [open $drc_file r]
  set violations [regexp -all -line {^\s*violation type} [read $handle]]
  close $handle
  puts $out "Router DRC violations: $violations"
  if { $violations != 0 } {
    lappend failures "router DRC"
  }
}

# TIMING
# Extracted parasitics are required because a timing figure from estimates is not signed off.
set spef_file $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef_file] } {
  puts $out "Extracted parasitics missing"
  lappend failures "no SPEF"
} else {
  read_spef $spef_file
  set_propagated_clock [all_clocks]
  foreach corner {WC BC} {
    foreach check {max min} {
      set slack [sta::worst_slack -$check -corner $corner]
      set name [expr {$check eq "max" ? "setup" : "hold"}]
      puts $out [format "Worst %s slack at %s: %.1f ps" $name $corner $slack]
      if { $slack < 0 } {
        lappend failures "$name at $corner"
      }
    }
  }
}

if { [llength $failures] == 0 } {
  puts $out "PASS"
} else {
  puts $out "FAIL: [join $failures {, }]"
}
close $out

set handle [open $report_file r]
puts [read $handle]
close $handle
if { [llength $failures] != 0 } {
  exit 1
}
