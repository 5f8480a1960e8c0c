# =============================================================================
# time_reset.tcl : constraints read again before the clock tree
# =============================================================================

# Port reference
# The ports are timed from the clock at one flip-flop of the block, which
# stands for the registers of the neighbouring units. Any flip-flop serves,
# because the tree is balanced and the clock uncertainty covers its skew.
set flops [get_cells -hierarchical -quiet -filter "ref_name =~ DFF*" *]
set ::port_reference_pin [get_pins -quiet -of_objects [lindex $flops 0] -filter "is_clock == 1"]
if {[llength $::port_reference_pin] != 1} {
  error "time_reset.tcl: no flip-flop clock pin to time the ports from"
}

# Constraints again
# Placement has buffered the reset net by now. Reading the constraints again
# adds the recovery and removal checks of rst_ni and the port reference, and
# the clock tree stage writes them on to the later stages.
# The flow keeps only the variables of its own stage here, so the file is
# found from this script's folder and not through SDC_FILE
read_sdc [file join [file dirname [file normalize [info script]]] .. syn primrose_pka.sdc]

if {[llength $::port_reference] == 0} {
  error "time_reset.tcl: the constraints took no port reference"
}
if {[llength [get_ports -quiet rst_ni]] > 0 && !$::reset_timed} {
  error "time_reset.tcl: rst_ni still drives more than $::reset_buffered_loads pins after placement"
}
puts "time_reset.tcl: ports timed from the clock at [get_full_name $::port_reference_pin]"
puts "time_reset.tcl: rst_ni timed for recovery and removal"
