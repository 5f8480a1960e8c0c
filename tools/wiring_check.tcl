# =============================================================================
# wiring_check.tcl : laypnr's wiring check for the final figures
# =============================================================================

# The final report's figures (pnr/figures.tcl) call wiring_check, which
# returns the router's count of wiring faults, the number of faults that it
# lists, and the nets with an open. check_wiring follows the metal from pin
# to pin on every net, clock nets included.
proc wiring_check {} {
  set faults 0
  sta::with_output_to_variable text {
    set faults [check_wiring -verbose]
  }

  # One line a fault, then the DRT-9905 count
  set listed 0
  set open {}
  foreach line [split $text "\n"] {
    if {[regexp {^\[} $line] || [string trim $line] eq ""} {
      continue
    }
    incr listed
    if {[regexp {^Open (\S+) } $line -> name]} {
      dict set open $name 1
    }
  }
  return [dict create faults $faults listed $listed open [dict keys $open]]
}
