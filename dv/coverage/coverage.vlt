// =============================================================================
// coverage.vlt : coverage counters on the RTL only
// =============================================================================

`verilator_config

coverage_off -file "*/dv/*"
coverage_off -file "dv/*"
