# =============================================================================
# ring_sched.ys : ring scheduler against its form before the one-hot pick
# =============================================================================

# Reference
read_slang -D PRI_NO_ASSERT --top pri_ring_sched gold/rtl/pri_pkg.sv gold/rtl/pri_ring_sched.sv
rename pri_ring_sched gold
proc
flatten
rename -hide w:next_ring w:next_weight
opt_clean
design -stash gold

# Revision without its one-hot pick, which the reference lacks. The ring
# manager asserts that the pick equals the encoded ring of every start.
read_slang -D PRI_NO_ASSERT --top pri_ring_sched gate/rtl/pri_pkg.sv gate/rtl/pri_ring_sched.sv
rename pri_ring_sched gate
proc
flatten
delete -port gate/pick_o
rename -hide w:next_ring w:next_weight
opt_clean
design -stash gate

# The next ring and its weight hold other values in cycles without a start,
# so only the ports and the registers are paired by name
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
