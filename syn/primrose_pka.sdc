# =============================================================================
# primrose_pka.sdc : timing constraints, ASAP7 units (ps)
# =============================================================================

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# A third of the period is left to the logic outside the block on every data
# port. The minimum delays stand for the shortest path outside, so hold is
# timed at the ports as well.
set input_max  [expr {$clock_period * 0.33}]
set input_min  20
set output_max [expr {$clock_period * 0.33}]
set output_min 20

set reset_port  [get_ports -quiet rst_ni]
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
if {[llength $reset_port] > 0} {
  set data_inputs [lsearch -inline -all -not -exact $data_inputs $reset_port]
}

# Port delays count from the clock at a flip-flop of the block, because in
# the whole design the ports meet registers of the neighbouring units, whose
# clock arrives with the latency of the balanced tree. Counted from the clock
# port, an input would leave its register a whole tree's latency early, so
# hold would call for buffers on every input path, and an output would have
# that latency less for setup. The layout names the flip-flop
# (port_reference_pin) when it reads these constraints again before its
# clock tree. Until then the clock is ideal and the port serves.
set port_reference {}
if {[info exists ::port_reference_pin] && [llength $::port_reference_pin] == 1} {
  set port_reference [list -reference_pin $::port_reference_pin]
}

set_input_delay  -max $input_max  -clock clk {*}$port_reference $data_inputs
set_input_delay  -min $input_min  -clock clk {*}$port_reference $data_inputs
set_output_delay -max $output_max -clock clk {*}$port_reference [all_outputs]
set_output_delay -min $output_min -clock clk {*}$port_reference [all_outputs]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs

# Reset
# rst_ni leaves a flip-flop outside the block, so its release is timed by the
# recovery and removal checks of every register it reaches. The net drives
# every register straight from the port until placement buffers it, so the
# port is timed only once it has few loads. Before that only data pins are
# timed, and the layout reads these constraints again after placement.
set reset_buffered_loads 64
set reset_timed 0

if {[llength $reset_port] > 0} {
  set reset_loads [llength [get_pins -quiet -of_objects [get_nets -of_objects $reset_port] \
                              -filter "direction == input"]]
  if {$reset_loads <= $reset_buffered_loads} {
    set_input_delay -max $input_max -clock clk {*}$port_reference $reset_port
    set_input_delay -min $input_min -clock clk {*}$port_reference $reset_port
    set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
    set reset_timed 1
  }
}
