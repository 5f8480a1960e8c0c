+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_guard.sv
