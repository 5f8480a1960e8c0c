# =============================================================================
# ring.sby : ring manager job accounting
# =============================================================================

[options]
mode prove
depth 3
timeout 900

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D PRI_NO_ASSERT -I . --top fv_ring @RTL_NAMES@ fv_ring.sv
prep -top fv_ring

[files]
@ROOT@/rtl/pri_assert.svh
@RTL_FILES@
@ROOT@/dv/formal/fv_ring.sv
