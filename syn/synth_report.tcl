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
proc report_group { title pattern { from_port "" } } {
  global report_file
  set pins [get_pins -quiet $pattern]
  set out [open $report_file a]
  if { [llength $pins] == 0 } {
    puts $out "\n$title: MISSING, no pin matches $pattern"
    close $out
    return
  }
  set from_args {}
  set from_text ""
  if { $from_port ne "" } {
    set from [get_ports -quiet $from_port]
    if { [llength $from] == 0 } {
      puts $out "\n$title: MISSING, no port $from_port"
      close $out
      return
    }
    set from_args [list -from $from]
    set from_text ", from $from_port"
  }
  puts $out [format "\n%s (%d endpoints%s)" $title [llength $pins] $from_text]
  close $out
  report_checks -path_delay max -corner WC {*}$from_args -to $pins -group_path_count 1 \
    -fields {fanout cap slew} -digits 1 >> $report_file
}

# The patterns leave out the unit's instance name, so that they match in the
# top build and in the build of the unit alone.
report_group "Trie level 4 macro inputs" {*g_level?4?.u_ram.u_sram.*/*_in*}
report_group "Route result macro inputs" {*u_result_ram.u_sram.*/*_in*}
report_group "Perform decision registers" {*maint_hit_s0*/D}
report_group "Error log" {*u_error_log.*/D}
report_group "Buddy allocators" {*g_alloc*/D}
report_group "Interrupt status from the completion ready" {*irq_status_q*/D} m_cpl_axis_tready

# SLACK BY MEMORY AND BY UNIT
# The worst setup slack at WC into the macro inputs of each memory, and into the
# register data pins of each unit instance of the top, one line each. A group
# with no timed path is written as unconstrained, which means not measured.
proc group_of { name pattern { other "" } } {
  if { [regexp $pattern $name -> group] } {
    return $group
  }
  if { $other ne "" } {
    return $other
  }
  return $name
}

proc slack_text { slack } {
  if { $slack eq "" } {
    return "unconstrained"
  }
  return [format "%.1f ps" $slack]
}

proc add_slack { array_name group pin } {
  upvar $array_name worst
  set slack [get_property $pin slack_max]
  if { ![string is double -strict $slack] } {
    set slack ""
  }
  if { ![info exists worst($group)] } {
    set worst($group) $slack
  } elseif { $slack ne "" && ($worst($group) eq "" || $slack < $worst($group)) } {
    set worst($group) $slack
  }
}

array set memory_slack {}
array set memory_tiles {}
foreach cell [get_cells *] {
  if { ![string match fake* [get_property $cell ref_name]] } {
    continue
  }
  set memory [group_of [get_full_name $cell] {^(.*u_sram)}]
  incr memory_tiles($memory)
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    add_slack memory_slack $memory $pin
  }
}

set out [open $report_file a]
puts $out "\nMacro inputs by memory, worst setup slack at WC"
puts $out [format "%-64s %6s %16s" "Memory" "Tiles" "Worst slack"]
foreach memory [lsort [array names memory_tiles]] {
  puts $out [format "%-64s %6d %16s" $memory $memory_tiles($memory) \
    [slack_text $memory_slack($memory)]]
}
close $out

array set unit_slack {}
array set unit_registers {}
foreach pin [all_registers -data_pins] {
  # A few flops come out of synthesis with a generated name and no unit in it
  set unit [group_of [get_full_name $pin] {^([^./]+)\.} "flops with generated names"]
  incr unit_registers($unit)
  add_slack unit_slack $unit $pin
}

set out [open $report_file a]
puts $out "\nRegister data pins by unit, worst setup slack at WC"
puts $out [format "%-64s %8s %16s" "Unit" "Pins" "Worst slack"]
foreach unit [lsort [array names unit_registers]] {
  puts $out [format "%-64s %8d %16s" $unit $unit_registers($unit) [slack_text $unit_slack($unit)]]
}
close $out

# PORT GROUPS
# The worst path of each port group of uaru_top, one line per group, in three
# parts: inputs to registers and macros, registers and macros to outputs, and
# inputs to outputs. The ports are timed against clk too, so a path whose far
# end is a port of the wrong kind is skipped. The depth counts every cell
# between the launch and the capture point, buffers and inverters included.
# A port in no group fails the script, and so does a group with inputs but no
# timed path from them or with outputs but no timed path to them. The host
# interface's layout unit carries four of the groups, and there its other ports
# are unit boundaries and not reported.
set port_groups {
  key        s_key_axis_
  result     m_result_axis_
  command    s_cmd_axis_
  completion m_cpl_axis_
  CSR        s_csr_axil_
  interrupt  irq
}

proc port_group_of { name } {
  global port_groups
  foreach { group prefix } $port_groups {
    if { [string match "${prefix}*" $name] } {
      return $group
    }
  }
  return ""
}

# The register clock pin on the path, or an empty string when the path
# begins at a port.
proc launch_clock_pin { pins } {
  foreach pin $pins {
    if { ![$pin is_top_level_port] && [get_property $pin is_register_clock] } {
      return $pin
    }
  }
  return ""
}

# The launch point is the register whose clock pin is on the path, or else
# the input port where the path begins.
proc path_launch { pins } {
  set clock_pin [launch_clock_pin $pins]
  if { $clock_pin ne "" } {
    return [get_full_name [$clock_pin instance]]
  }
  return [get_full_name [lindex $pins end]]
}

proc path_levels { pins launch } {
  array set cells {}
  foreach pin $pins {
    if { [$pin is_top_level_port] || ![$pin is_driver] } {
      continue
    }
    set cell [get_full_name [$pin instance]]
    if { $cell ne $launch } {
      set cells($cell) 1
    }
  }
  return [array size cells]
}

# A path of the in-reg part must not end at a port, and one of the reg-out part
# must start at a register clock pin, not at an input or the clock port.
proc path_text { from to title } {
  set ends [find_timing_paths -from $from -to $to -path_delay max -corner WC \
    -group_path_count 100 -endpoint_path_count 1]
  foreach path_end $ends {
    set pins [[$path_end path] pins]
    set end_is_port [[$path_end pin] is_top_level_port]
    set start_is_port [expr { [launch_clock_pin $pins] eq "" }]
    if { ($title eq "in-reg" && $end_is_port) || ($title eq "reg-out" && $start_is_port) } {
      continue
    }
    set launch [path_launch $pins]
    return [format "%s ps %s to %s, depth %d" [sta::format_time [$path_end slack] 1] \
      $launch [get_full_name [$path_end pin]] [path_levels $pins $launch]]
  }
  return ""
}

set port_errors {}
set out [open $report_file a]
puts $out "\nPort groups, worst setup path at WC"
set unit_groups(uaru_top) {key result command completion CSR interrupt}
set unit_groups(uaru_host_if) {command completion CSR interrupt}
if { ![info exists unit_groups($::env(DESIGN_NAME))] } {
  puts $out "The port groups are reported for uaru_top and uaru_host_if only."
  close $out
} else {
  set is_top [expr { $::env(DESIGN_NAME) eq "uaru_top" }]
  set reported $unit_groups($::env(DESIGN_NAME))
  array set group_inputs {}
  array set group_outputs {}
  foreach port [get_ports *] {
    set name [get_full_name $port]
    if { $name eq "clk" || $name eq "rst_n" } {
      continue
    }
    set group [port_group_of $name]
    if { $group eq "" || [lsearch -exact $reported $group] < 0 } {
      if { $is_top } {
        lappend port_errors "port $name matches no group"
      }
      continue
    }
    if { [get_property $port direction] eq "input" } {
      lappend group_inputs($group) $port
    } else {
      lappend group_outputs($group) $port
    }
  }

  set core_clock [get_clocks clk]
  foreach { group prefix } $port_groups {
    if { [lsearch -exact $reported $group] < 0 } {
      continue
    }
    set inputs {}
    set outputs {}
    if { [info exists group_inputs($group)] } {
      set inputs $group_inputs($group)
    }
    if { [info exists group_outputs($group)] } {
      set outputs $group_outputs($group)
    }
    if { [llength $inputs] == 0 && [llength $outputs] == 0 } {
      lappend port_errors "group $group matches no port"
      continue
    }

    set parts {}
    foreach { title from to needed } [list \
      "in-reg" $inputs $core_clock [llength $inputs] \
      "reg-out" $core_clock $outputs [llength $outputs] \
      "in-out" $inputs $outputs 0] {
      set text ""
      if { [llength $from] > 0 && [llength $to] > 0 } {
        set text [path_text $from $to $title]
      }
      if { $text eq "" } {
        if { $needed } {
          lappend port_errors "group $group has no timed path $title"
        }
        set text "none"
      }
      lappend parts "$title $text"
    }
    puts $out [format "%-10s %-16s %s" $group "${prefix}*" [join $parts " | "]]
  }

  foreach message $port_errors {
    puts $out "ERROR: $message"
  }
  close $out
  if { [llength $port_errors] > 0 } {
    puts "Port group report failed: [join $port_errors {, }]"
    exit 1
  }
}
