+incdir+rtl
rtl/pri_pkg.sv
rtl/pri_ecc_pkg.sv
rtl/pri_ram_1p.sv
rtl/pri_ecc_curves.sv
rtl/pri_ecc_rom_point.sv
rtl/pri_ecc_rom_verify.sv
rtl/pri_ecc_rom.sv
rtl/pri_ecc_scalar.sv
rtl/pri_ecc_shamir.sv
rtl/pri_ecc_slots.sv
rtl/pri_ecc_board.sv
rtl/pri_ecc_issue.sv
rtl/pri_ecc_copy.sv
rtl/pri_ecc_engine.sv
rtl/pri_ecc_writer.sv
rtl/pri_ecc.sv
