`verilator_config
// =============================================================================
// fault.vlt : registers writable from C++ for fault injection
// =============================================================================

// Array pipeline and control
public_flat_rw -module "pri_mont*" -var "*_q"
public_flat_rw -module "pri_mul*" -var "*_q"

// Operand memory: banks, wrapper storage and read data path
public_flat_rw -module "pri_opmem*" -var "*"
public_flat_rw -module "pri_ram_1p" -var "*"
