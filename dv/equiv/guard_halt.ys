# =============================================================================
# guard_halt.ys : guard with the halt copy compare against the release guard
# =============================================================================

# Release guard in the same wrapper, which then adds no pair, so that both
# flattened guards name their registers alike
read_slang -D PRI_NO_ASSERT --top guard_halt_wrap gold/rtl/pri_pkg.sv gold/rtl/pri_guard.sv ../../../dv/equiv/guard_halt_wrap.sv
hierarchy -top guard_halt_wrap
proc
flatten
rename guard_halt_wrap gold
design -stash gold

# Revised guard behind the release guard's ports
read_slang -D PRI_NO_ASSERT --top guard_halt_wrap gate/rtl/pri_pkg.sv gate/rtl/pri_guard.sv ../../../dv/equiv/guard_halt_wrap.sv
hierarchy -top guard_halt_wrap
proc
flatten
rename guard_halt_wrap gate
design -stash gate

design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
async2sync
opt_clean

# Registers are paired by name. The halt copies share their next state, so
# the compare register that only the revision has is zero from the second
# step of the induction on.
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 3
equiv_status -assert
