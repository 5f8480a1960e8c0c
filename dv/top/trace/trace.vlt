`verilator_config
// =============================================================================
// trace.vlt : operand-memory requests readable from C++
// =============================================================================

public_flat_rd -module "pri_opmem*" -var "req_i"
