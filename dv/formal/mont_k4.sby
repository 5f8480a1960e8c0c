# =============================================================================
# mont_k4.sby : half engine, four-digit blocks, five-digit moduli
# =============================================================================

[options]
mode bmc
depth 76
timeout 3600

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=4 -G Lanes=8 -G MaxDigits=8 -G Words=5 -G Mode=0 -G Other=0 -G DoneBound=74 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
