+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_ram_1p.sv
rtl/pri_key_slot.sv
rtl/pri_key_xfer.sv
rtl/pri_key.sv
