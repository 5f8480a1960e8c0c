+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_ram_1p.sv
rtl/pri_opmem_bank.sv
rtl/pri_opmem.sv
