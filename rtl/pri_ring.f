+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_ecc_pkg.sv
rtl/pri_ring_pkg.sv
rtl/pri_ring_validate.sv
rtl/pri_ring_watchdog.sv
rtl/pri_ring_fetch.sv
rtl/pri_ring_sched.sv
rtl/pri_ring_load.sv
rtl/pri_ring_job.sv
rtl/pri_ring.sv
