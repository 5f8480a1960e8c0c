# =============================================================================
# mont_k2_idle.sby : half engine, one product with context 1 idle
# =============================================================================

[options]
mode bmc
depth 64
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=3 -G Mode=0 -G Other=0 -G DoneBound=62 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
