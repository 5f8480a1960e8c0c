`verilator_config
// The halt copies are written by the testbench to flip one of them
public_flat_rw -module "pri_guard" -var "halt_copy_q"
