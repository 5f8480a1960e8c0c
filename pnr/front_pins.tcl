# =============================================================================
# front_pins.tcl : pins of the store read beside its row outputs
# =============================================================================

# The ALU's store read runs from alu_read_i straight to alu_row_o within the
# cycle, so its inputs are placed on the bottom edge inside the span of the
# row outputs, over the channel between the half engines
set store_read_pins {}
foreach port [get_ports alu_read_i*] {
  lappend store_read_pins [get_full_name $port]
}
set_io_pin_constraint -pin_names $store_read_pins -region bottom:361-461
