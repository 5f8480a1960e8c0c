# =============================================================================
# primrose_pka.sdc : timing constraints, ASAP7 units (ps)
# =============================================================================

# Clock
set clock_period 2083
create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets
# A third of the period is left to the logic outside the block on every data
# port, inputs and outputs alike.
set input_max  [expr {$clock_period * 0.33}]
set input_min  20
set output_max [expr {$clock_period * 0.33}]
set output_min 20

set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk_i]]
set data_inputs [lsearch -inline -all -not -exact $data_inputs [get_ports -quiet rst_ni]]

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# Reset
# The reset input gets no input delay. Its net is unbuffered until layout,
# so its recovery and removal are timed in the layout flow, not here.

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
