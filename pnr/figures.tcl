# =============================================================================
# figures.tcl : sign-off figures of the final layout
# =============================================================================

# Writes 6_figures.rpt beside the flow's reports, one figure a line, for
# pnr_report.py. Slacks and sums are in ps, written unrounded so that the
# report compares the exact values.
set figures_file [file join $::env(REPORTS_DIR) 6_figures.rpt]
set out [open $figures_file w]

# A unit without a reset port has no recovery or removal checks
if {[llength [get_ports -quiet rst_ni]] > 0} {
  puts $out "reset port"
} else {
  puts $out "reset none"
}

# Timing per corner, path group and check
# Group clk holds setup and hold of the data pins, group asynchronous the
# recovery (max) and removal (min) checks of the reset pins.
foreach corner $::env(CORNERS) {
  foreach group {clk asynchronous} {
    foreach delay {max min} {
      set worst [find_timing_paths -path_group $group -path_delay $delay -corner $corner]
      if {[llength $worst] == 0} {
        puts $out "timing $corner $group $delay none"
        continue
      }
      set failing [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
                     -slack_max 0 -group_path_count 1000000 -endpoint_path_count 1]
      set total 0.0
      foreach path $failing {
        set total [expr {$total + [get_property $path slack]}]
      }
      puts $out [format "timing %s %s %s wns %.17g tns %.17g failing %d" $corner $group $delay \
                   [get_property [lindex $worst 0] slack] $total [llength $failing]]
    }
  }
}

# Worst failing endpoints
# The ten worst endpoints of each failing check, one path each, with the
# path's start point.
foreach corner $::env(CORNERS) {
  foreach group {clk asynchronous} {
    foreach delay {max min} {
      set failing [find_timing_paths -path_group $group -path_delay $delay -corner $corner \
                     -slack_max 0 -group_path_count 10 -endpoint_path_count 1]
      foreach path $failing {
        puts $out [format "path %s %s %s slack %.17g from %s to %s" $corner $group $delay \
                     [get_property $path slack] [get_full_name [get_property $path startpoint]] \
                     [get_full_name [get_property $path endpoint]]]
      }
    }
  }
}

# Area and cells
set block [ord::get_db_block]
set core  [$block getCoreArea]
set dbu   [$block getDbUnitsPerMicron]
set core_area [expr {double([$core dx]) * [$core dy] / $dbu / $dbu}]

set logic_cells 0
set macros 0
set physical 0
set cell_area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  if {[$master isBlock]} {
    incr macros
    set cell_area [expr {$cell_area + $area}]
  } elseif {[$master getType] in {CORE CORE_TIEHIGH CORE_TIELOW}} {
    incr logic_cells
    set cell_area [expr {$cell_area + $area}]
  } else {
    incr physical
  }
}
puts $out [format "area core_um2 %.1f cells_um2 %.1f utilization_pct %.1f" $core_area $cell_area \
             [expr {100.0 * $cell_area / $core_area}]]
puts $out "cells logic $logic_cells macros $macros physical $physical"

# Routing
# Every net but the supply nets needs routing once it joins two or more
# pins, clock nets included. A net counts as routed only if the router's
# check of the wiring finds no open on it.
set need_routing 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[$net getITermCount] + [$net getBTermCount] >= 2} {
    incr need_routing
  }
}

# The check is the router's own, from the script that WIRING_CHECK_TCL names.
# Without it the report reads the wiring as unchecked and fails.
if {[info exists ::env(WIRING_CHECK_TCL)] && [file exists $::env(WIRING_CHECK_TCL)]} {
  source $::env(WIRING_CHECK_TCL)
  set wiring [wiring_check]
  set open_nets [dict get $wiring open]
  puts $out "nets need_routing $need_routing open [llength $open_nets]"
  puts $out "wiring faults [dict get $wiring faults] listed [dict get $wiring listed]"
} else {
  set open_nets {}
  puts $out "wiring unchecked"
}
foreach name [lrange $open_nets 0 9] {
  puts $out "open $name"
}

# Constraints as timed
# The report compares them with the constraints of synthesis.
write_sdc -no_timestamp [file join $::env(REPORTS_DIR) 6_timed.sdc]
set ports_file [open [file join $::env(REPORTS_DIR) 6_ports.rpt] w]
foreach term [$block getBTerms] {
  if {[[$term getNet] getSigType] in {POWER GROUND}} {
    continue
  }
  puts $ports_file "[string tolower [$term getIoType]] [$term getName]"
}
close $ports_file

close $out
puts "figures.tcl: wrote $figures_file"
