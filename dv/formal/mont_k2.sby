# =============================================================================
# mont_k2.sby : half engine, two-digit blocks, three-digit moduli
# =============================================================================

[options]
mode bmc
depth 122
timeout 240

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=3 -G DoneBound=120 @RTL_NAMES@ fv_mont_core.sv
prep -top fv_mont_core

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_core.sv
