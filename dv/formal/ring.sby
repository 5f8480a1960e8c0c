# =============================================================================
# ring.sby : ring manager job accounting
# =============================================================================

[options]
mode bmc
depth 20
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL -D PRI_NO_ASSERT -I . --top fv_ring pri_pkg.sv pri_ring_pkg.sv pri_ring_validate.sv pri_ring_watchdog.sv pri_ring_fetch.sv pri_ring_sched.sv pri_ring_job.sv pri_ring.sv fv_ring.sv
prep -top fv_ring

[files]
../../rtl/pri_assert.svh
../../rtl/pri_pkg.sv
../../rtl/pri_ring_pkg.sv
../../rtl/pri_ring_validate.sv
../../rtl/pri_ring_watchdog.sv
../../rtl/pri_ring_fetch.sv
../../rtl/pri_ring_sched.sv
../../rtl/pri_ring_job.sv
../../rtl/pri_ring.sv
fv_ring.sv
