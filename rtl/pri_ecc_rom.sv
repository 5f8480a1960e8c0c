// =============================================================================
// pri_ecc_rom.sv : micro-program ROM, bank select and entry points
// =============================================================================

module pri_ecc_rom
  import pri_pkg::*;
  import pri_ecc_pkg::*;
#(
    parameter bit Ahead = 1'b0
) (
    input  rom_addr_t  addr_i,
    output uinstr_t    instr_o,
    input  ecc_entry_e entry_i,
    output rom_addr_t  entry_addr_o
);

  // The lower half holds the point and job programs and the upper half the
  // ECDSA_VERIFY program, which starts at its first address.
  localparam rom_addr_t VerifyEntry = rom_addr_t'(1 << RomBankW);

  uinstr_t   point_instr;
  uinstr_t   verify_instr;
  rom_addr_t point_entry;
  logic      verify_bank;

  // With Ahead set the ROM returns the word after the address. Each bank
  // returns its own first word at its last address, so the bank of the
  // address after is taken.
  assign verify_bank = Ahead ? (addr_i[RomBankW] ^ (&addr_i[RomBankW-1:0])) : addr_i[RomBankW];

  pri_ecc_rom_point #(
      .Ahead(Ahead)
  ) u_point (
      .addr_i      (addr_i[RomBankW-1:0]),
      .instr_o     (point_instr),
      .entry_i     (entry_i),
      .entry_addr_o(point_entry)
  );

  pri_ecc_rom_verify #(
      .Ahead(Ahead)
  ) u_verify (
      .addr_i (addr_i[RomBankW-1:0]),
      .instr_o(verify_instr)
  );

  assign instr_o      = verify_bank ? verify_instr : point_instr;
  assign entry_addr_o = (entry_i == EP_ECDSA_VERIFY) ? VerifyEntry : point_entry;

endmodule
