# =============================================================================
# malu_check.ys : ALU chain check against the release RTL
# =============================================================================

# Reference
read_slang -D PRI_NO_ASSERT --top pri_malu_check gold/rtl/pri_pkg.sv gold/rtl/pri_malu_pkg.sv gold/rtl/pri_malu_check.sv
rename pri_malu_check gold
proc
flatten
opt_clean
design -stash gold

# Revision
read_slang -D PRI_NO_ASSERT --top pri_malu_check gate/rtl/pri_pkg.sv gate/rtl/pri_malu_pkg.sv gate/rtl/pri_malu_check.sv
rename pri_malu_check gate
proc
flatten
opt_clean
design -stash gate

# Every output proved equal over every input
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -undef
equiv_induct -undef
equiv_status -assert
