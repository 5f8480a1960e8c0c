+incdir+rtl
rtl/pri_mul_tile.sv
rtl/pri_mul64.sv
