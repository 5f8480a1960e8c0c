// =============================================================================
// pri_recode_pkg.sv : local widths of the recoding unit
// =============================================================================

package pri_recode_pkg;

  import pri_pkg::*;

  // Digit words of a scan: bits + 1 digits for canonical signed digits
  localparam int unsigned DigitWordW = 7;  // 0..64
  localparam int unsigned BitIndexW = 6;  // digit within a word

  // Partition state at a word boundary: digits left in the open window and
  // the canonical-recoding carry
  localparam int unsigned RemainW = 3;
  localparam int unsigned CheckpointW = RemainW + 1;
  localparam int unsigned Checkpoints = MaxWords;

  // Control state exposed for the complement copies
  localparam int unsigned FillStateW = 8;
  localparam int unsigned ScanStateW = 3 + DigitWordW + BitIndexW + RemainW + 1;
  localparam int unsigned BlindStateW = 4;

endpackage
