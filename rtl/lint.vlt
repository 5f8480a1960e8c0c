// =============================================================================
// lint.vlt : Verilator lint waivers for the shipped build
// =============================================================================

`verilator_config

// The register file gives no meaning to AXI4-Lite protection bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/primrose_pka.sv" -match "*s_axil_*prot*"

// The curve-constant writer (RQ_CURVE) only writes, so its response lane of
// operand memory is never read
lint_off -rule UNUSEDSIGNAL -file "*rtl/primrose_pka.sv" -match "*'opmem_rsp'[1339:1072]"

// Package constants are shared with the testbenches and the register header
lint_off -rule UNUSEDPARAM -file "*rtl/pri_pkg.sv"

// The sequencers wait for their own slots' completions, so nothing reads the
// array's slot busy flags yet
lint_off -rule UNUSEDSIGNAL -file "*rtl/primrose_pka.sv" -match "*mont_slot_busy*"
