source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set report_file $::env(WORK_HOME)/pnr_$::env(FLOW_VARIANT)_report.txt
set out [open $report_file w]
set failures {}

proc read_text { path } {
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

# CELLS, MACROS AND AREA
# Fill, decap and tap cells are physical only, so they are left out of the cell
# count and the utilization.
set block [ord::get_db_block]
set microns [expr {double([$block getDbUnitsPerMicron])}]
set cells 0
set cell_area 0.0
set macro_area 0.0
set physical 0
array set macros {}
set unknown {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / ($microns * $microns)}]
  set type [$master getType]
  switch -- $type {
    CORE -
    CORE_TIEHIGH -
    CORE_TIELOW {
      incr cells
      set cell_area [expr {$cell_area + $area}]
    }
    CORE_SPACER -
    CORE_WELLTAP {
      incr physical
    }
    BLOCK {
      set name [$master getName]
      if { [info exists macros($name)] } {
        incr macros($name)
      } else {
        set macros($name) 1
      }
      set macro_area [expr {$macro_area + $area}]
    }
    default {
      lappend unknown "[$inst getName] ($type)"
    }
  }
}
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / ($microns * $microns)}]

puts $out "Standard cells: $cells"
puts $out [format "Standard cell area: %.1f um2" $cell_area]
if { [array size macros] == 0 } {
  puts $out "Macros: 0"
} else {
  set counts {}
  foreach name [lsort [array names macros]] {
    lappend counts "$macros($name) $name"
  }
  puts $out "Macros: [join $counts {, }]"
}
puts $out [format "Macro area: %.1f um2" $macro_area]
puts $out "Fill, decap and tap cells: $physical"
if { [llength $unknown] != 0 } {
  puts $out "Instances of an unknown master class: [join [lrange $unknown 0 9] {, }]"
  lappend failures "unknown instance class"
}
if { $cells == 0 || $core_area <= 0 } {
  puts $out "No standard cells or no core area in the final database"
  lappend failures "empty design"
} else {
  puts $out [format "Core area: %.1f um2" $core_area]
  puts $out [format "Utilization: %.1f %%" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
}

# HOLD BUFFERS
# Hold is repaired after the clock tree and again after global routing. The
# clock tree step must have left one of the two repair messages.
set hold_buffers 0
foreach {stage required} {4_1_cts 1 5_1_grt 0} {
  set log_file $::env(LOG_DIR)/$stage.log
  if { ![file exists $log_file] } {
    if { $required } {
      puts $out "Log $stage missing"
      lappend failures "no $stage log"
    }
    continue
  }
  set text [read_text $log_file]
  set inserted [regexp -all -inline -line {Inserted (\d+) hold buffers} $text]
  foreach {line count} $inserted {
    incr hold_buffers $count
  }
  if { $required && [llength $inserted] == 0 && ![regexp {No hold violations found} $text] } {
    puts $out "No hold repair result in $stage log"
    lappend failures "hold repair not reported"
  }
}
puts $out "Hold buffers inserted: $hold_buffers"

# ROUTING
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
# Every line of the report must be one of the router's three line forms.
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if { ![file exists $drc_file] } {
  puts $out "Router DRC report missing"
  lappend failures "no DRC report"
} else {
  set violations 0
  set unparsed 0
  foreach line [split [read_text $drc_file] "\n"] {
    if { [regexp {^\s*violation type:} $line] } {
      incr violations
    } elseif { [regexp {^\s*$} $line] || [regexp {^\s*srcs:} $line] \
        || [regexp {^\s*bbox = .* on Layer } $line] } {
      continue
    } else {
      incr unparsed
    }
  }
  puts $out "Router DRC violations: $violations"
  if { $violations != 0 } {
    lappend failures "router DRC"
  }
  if { $unparsed != 0 } {
    puts $out "Unparsed lines in the router DRC report: $unparsed"
    lappend failures "unparsed DRC report"
  }
}

# TIMING
# Extracted parasitics are required because a timing figure from estimates is
# not signed off. A slack with no constrained path behind it is a failure.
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
      if { ![string is double -strict $slack] || abs($slack) > 1e6 } {
        puts $out "Worst $name slack at $corner: no constrained path ($slack)"
        lappend failures "no $name path at $corner"
        continue
      }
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

puts [read_text $report_file]
if { [llength $failures] != 0 } {
  exit 1
}
