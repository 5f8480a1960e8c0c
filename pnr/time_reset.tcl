# =============================================================================
# time_reset.tcl : constraints read again with the reset buffered
# =============================================================================

# Placement has buffered the reset net by now. Reading the constraints again
# adds the recovery and removal checks of rst_ni, and the clock tree stage
# writes them on to the later stages.
# The flow keeps only the variables of its own stage here, so the file is
# found from this script's folder and not through SDC_FILE
read_sdc [file join [file dirname [file normalize [info script]]] .. syn primrose_pka.sdc]

if {[llength [get_ports -quiet rst_ni]] > 0 && !$::reset_timed} {
  error "time_reset.tcl: rst_ni still drives more than $::reset_buffered_loads pins after placement"
}
puts "time_reset.tcl: rst_ni timed for recovery and removal"
