# Sign-off figures of the routed design, one line each, for scripts/check_pnr.py

set signoff_file $::env(REPORTS_DIR)/signoff.rpt
set paths_file $::env(REPORTS_DIR)/signoff_paths.rpt
set out [open $signoff_file w]
puts $out "design $::env(DESIGN_NAME)"

# Slack by corner
# Both checks are made at both corners, although setup binds at the slow
# corner and hold at the fast one.
set path_report [open $paths_file w]
close $path_report
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -path_delay $delay -corner $corner \
      -sort_by_slack -group_path_count 1]
    if { [llength $paths] == 0 } {
      puts $out "slack $corner $check none"
      continue
    }
    set worst [sta::format_time [[lindex $paths 0] slack] 3]
    puts $out "slack $corner $check $worst"
    set failing [find_timing_paths -path_delay $delay -corner $corner \
      -slack_max -0.0001 -group_path_count 100000]
    set total 0.0
    foreach path $failing {
      set total [expr {$total + [sta::format_time [$path slack] 3]}]
    }
    puts $out "failing_ends $corner $check [llength $failing]"
    puts $out [format "tns %s %s %.1f" $corner $check $total]
    report_checks -path_delay $delay -corner $corner -group_path_count 5 \
      -format end >> $paths_file
    report_checks -path_delay $delay -corner $corner -group_path_count 1 \
      -fields {slew cap fanout} -format full_clock_expanded >> $paths_file
  }
}

# Ports without a delay
# A port that lacks a minimum or a maximum delay would go untimed. Ports
# that nothing inside reads or drives have no path and are only listed.
set block [ord::get_db_block]
set clock_sources {}
foreach clock [all_clocks] {
  lappend clock_sources {*}[get_property $clock sources]
}
set clock_ports [get_ports $clock_sources]
# An output that only a tie cell drives is a constant with no path, so it is
# listed apart as well.
proc driven_by_tie { net } {
  foreach iterm [$net getITerms] {
    if { ![$iterm isOutputSignal] } {
      continue
    }
    foreach mterm [[[$iterm getInst] getMaster] getMTerms] {
      if { [$mterm getSigType] == "SIGNAL" && [$mterm getIoType] == "INPUT" } {
        return 0
      }
    }
    return 1
  }
  return 0
}

set untimed 0
foreach port [concat [all_inputs] [all_outputs]] {
  if { [lsearch -exact $clock_ports $port] >= 0 } {
    continue
  }
  set name [get_full_name $port]
  set direction [get_property $port direction]
  set net [[$block findBTerm $name] getNet]
  # A port wired straight to another port has a path, so it is timed
  if { $net == "NULL" || ([llength [$net getITerms]] == 0 && [llength [$net getBTerms]] < 2) } {
    puts $out "unused_port $name"
    continue
  }
  if { $direction == "output" && [driven_by_tie $net] } {
    puts $out "constant_port $name"
    continue
  }
  foreach delay {min max} {
    if { $direction == "input" } {
      set paths [find_timing_paths -from $port -path_delay $delay]
    } else {
      set paths [find_timing_paths -to $port -path_delay $delay]
    }
    if { [llength $paths] == 0 } {
      puts $out "untimed_port $name $delay"
      incr untimed
    }
  }
}
puts $out "untimed_ports $untimed"

# Electrical limits
puts $out "slew_violations [sta::max_slew_violation_count]"
puts $out "cap_violations [sta::max_capacitance_violation_count]"
puts $out "fanout_violations [sta::max_fanout_violation_count]"

# Cells and area
# Fill, tap and end cells are counted apart and left out of the area, which
# holds the standard cells and the macros.
set microns [$block getDbUnitsPerMicron]
set cells 0
set physical 0
set macros 0
set cell_area 0.0
set macro_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
  if { [$master isFiller] || [$master isEndCap] \
         || [$master getType] in {CORE_WELLTAP CORE_SPACER CORE_ANTENNACELL} } {
    incr physical
  } elseif { [$master isBlock] } {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } else {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}
set core [$block getCoreArea]
set core_area [expr {double([$core dx]) * [$core dy] / $microns / $microns}]
puts $out "cells $cells"
puts $out "macros $macros"
puts $out "physical_cells $physical"
puts $out [format "cell_area %.1f" $cell_area]
puts $out [format "macro_area %.1f" $macro_area]
puts $out [format "core_area %.1f" $core_area]
puts $out [format "utilization %.1f" [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]

# Routing
# A signal net with two or more pins must carry a wire.
set unrouted 0
set routed 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $pins < 2 } {
    continue
  }
  if { [$net getWire] == "NULL" } {
    incr unrouted
    if { $unrouted <= 20 } {
      puts $out "unrouted_net [$net getName]"
    }
  } else {
    incr routed
  }
}
puts $out "routed_nets $routed"
puts $out "unrouted_nets $unrouted"

# Opens in the wiring
# A net that has a wire can still be open. The router's own check of the
# wiring is not an OpenROAD command, so the flow gives it as a script that
# writes a "wiring_faults" line to $out. Without it the line is missing and
# the sign-off check fails.
if { [info exists ::env(SIGNOFF_WIRING_TCL)] && $::env(SIGNOFF_WIRING_TCL) != "" } {
  source $::env(SIGNOFF_WIRING_TCL)
}
close $out

# Design rules of the final layout, fill cells included
drt::check_drc -output_file $::env(REPORTS_DIR)/signoff_drc.rpt
