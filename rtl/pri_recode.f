+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_recode_pkg.sv
rtl/pri_mul_tile.sv
rtl/pri_mul64.sv
rtl/pri_recode_pool.sv
rtl/pri_recode_fill.sv
rtl/pri_recode_scan.sv
rtl/pri_recode_blind.sv
rtl/pri_recode.sv
