+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_mont_pkg.sv
rtl/pri_mont_front_pkg.sv
rtl/pri_ram_1p.sv
rtl/pri_mul_tile.sv
rtl/pri_mul64.sv
rtl/pri_mont_lane.sv
rtl/pri_mont_column.sv
rtl/pri_mont_wide_add.sv
rtl/pri_mont_quotient.sv
rtl/pri_mont_half_file.sv
rtl/pri_mont_half_operands.sv
rtl/pri_mont_half_sums.sv
rtl/pri_mont_half_retire.sv
rtl/pri_mont_half_arrive.sv
rtl/pri_mont_half_written.sv
rtl/pri_mont_half_seq.sv
rtl/pri_mont_half_issue.sv
rtl/pri_mont_half_accum.sv
rtl/pri_mont_half_final.sv
rtl/pri_mont_half.sv
rtl/pri_mont_front_cmd.sv
rtl/pri_mont_front_read.sv
rtl/pri_mont_front_store.sv
rtl/pri_mont_front_write.sv
rtl/pri_mont.sv
