+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_fifo.sv
rtl/pri_ram_1p.sv
rtl/pri_malu_pkg.sv
rtl/pri_malu_word.sv
rtl/pri_malu_sum.sv
rtl/pri_malu_arith.sv
rtl/pri_malu_read.sv
rtl/pri_malu_check.sv
rtl/pri_malu_store.sv
rtl/pri_malu.sv
