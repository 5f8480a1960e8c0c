# =============================================================================
# time_reset.tcl : constraints read again with the reset buffered
# =============================================================================

# Placement has buffered the reset net by now. Reading the constraints again
# adds the recovery and removal checks of rst_ni, and the clock tree stage
# writes them on to the later stages.
read_sdc $::env(SDC_FILE)

if {[llength [get_ports -quiet rst_ni]] > 0 && !$::reset_timed} {
  error "time_reset.tcl: rst_ni still drives more than $::reset_buffered_loads pins after placement"
}
puts "time_reset.tcl: rst_ni timed for recovery and removal"
