# =============================================================================
# ring.sby : ring manager job accounting
# =============================================================================

[options]
mode bmc
depth 20
timeout 900

[engines]
abc bmc3

[script]
read_slang -D FORMAL -D PRI_NO_ASSERT -I . --top fv_ring @RTL_NAMES@ fv_ring.sv
prep -top fv_ring

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_ring.sv
