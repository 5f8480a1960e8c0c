// =============================================================================
// pri_ecc_rom.sv : micro-program ROM, bank select and entry points
// =============================================================================

module pri_ecc_rom
  import pri_pkg::*;
  import pri_ecc_pkg::*;
(
    input  rom_addr_t  addr_i,
    output uinstr_t    instr_o,
    output flow_t      flow_o,
    input  ecc_entry_e entry_i,
    output rom_addr_t  entry_addr_o
);

  // The lower half holds the point and job programs and the upper half the
  // ECDSA_VERIFY program, which starts at its first address.
  localparam rom_addr_t VerifyEntry = rom_addr_t'(1 << RomBankW);

  uinstr_t   point_instr;
  uinstr_t   verify_instr;
  flow_t     point_flow;
  flow_t     verify_flow;
  rom_addr_t point_entry;

  pri_ecc_rom_point u_point (
      .addr_i      (addr_i[RomBankW-1:0]),
      .instr_o     (point_instr),
      .flow_o      (point_flow),
      .entry_i     (entry_i),
      .entry_addr_o(point_entry)
  );

  pri_ecc_rom_verify u_verify (
      .addr_i (addr_i[RomBankW-1:0]),
      .instr_o(verify_instr),
      .flow_o (verify_flow)
  );

  assign instr_o      = addr_i[RomBankW] ? verify_instr : point_instr;
  assign flow_o       = addr_i[RomBankW] ? verify_flow : point_flow;
  assign entry_addr_o = (entry_i == EP_ECDSA_VERIFY) ? VerifyEntry : point_entry;

endmodule
