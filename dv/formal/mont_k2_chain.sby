# =============================================================================
# mont_k2_chain.sby : half engine, progress of two chained products
# =============================================================================

[options]
mode bmc
depth 150
timeout 420

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D PRI_NO_ASSERT -I . --top fv_mont_core -G BlockDigits=2 -G Lanes=4 -G MaxDigits=4 -G Words=3 -G Mode=1 -G Other=0 -G CheckResult=0 -G DoneBound=74 @RTL_NAMES@ fv_mont_reference.sv fv_mont_core.sv
prep -top fv_mont_core

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_mont_reference.sv
@ROOT@/dv/formal/fv_mont_core.sv
