# =============================================================================
# mont_k2_nprime.sby : half engine, N' of a three-digit modulus
# =============================================================================

[options]
mode bmc
depth 80
timeout 300

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=3 -G Mode=2 -G Other=0 -G DoneBound=78 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
