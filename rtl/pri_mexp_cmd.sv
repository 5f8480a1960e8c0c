// =============================================================================
// pri_mexp_cmd.sv : array and ALU command of each sequencer phase
// =============================================================================

module pri_mexp_cmd
  import pri_pkg::*;
  import pri_mexp_pkg::*;
(
    input  phase_e      phase_i,
    input  logic        count_even_i,
    input  word_count_t words_i,
    input  size_bits_t  top_bit_i,
    input  opmem_addr_t addr_n_i,
    input  opmem_addr_t addr_a_i,
    input  opmem_addr_t addr_b_i,
    input  opmem_addr_t addr_r2_i,
    input  opmem_addr_t addr_acc_i,
    input  opmem_addr_t addr_tmp_i,
    input  opmem_addr_t addr_res_i,
    input  opmem_addr_t addr_one_i,
    input  opmem_addr_t addr_table_i,
    input  opmem_addr_t addr_high_i,
    input  opmem_addr_t table_addr_i,
    input  opmem_addr_t stride_i,
    input  opmem_addr_t acc_addr_i,
    input  opmem_addr_t acc_other_i,
    input  opmem_addr_t digit_addr_i,
    input  logic        last_valid_i,
    input  opmem_addr_t last_dest_i,
    input  opmem_addr_t addr_range_i,
    input  logic        chain_a_i,
    input  logic        chain_b_i,
    input  chain_tag_t  chain_tag_i,
    output unit_e       unit_o,
    output malu_cmd_t   alu_cmd_o,
    output mont_cmd_t   mul_cmd_o
);

  logic        mul_load;
  opmem_addr_t mul_a;
  opmem_addr_t mul_b;
  opmem_addr_t mul_dest;

  // Defaults, then the fields each phase changes
  always_comb begin
    unit_o                = UNIT_NONE;
    alu_cmd_o             = '0;
    alu_cmd_o.op          = MA_ZERO;
    alu_cmd_o.words       = words_i;
    alu_cmd_o.mod_context = ModContext;
    alu_cmd_o.src_a.addr  = addr_n_i;
    alu_cmd_o.src_b.addr  = addr_n_i;
    alu_cmd_o.src_c.addr  = addr_n_i;
    alu_cmd_o.dest        = addr_tmp_i;
    alu_cmd_o.imm_index   = 6'(top_bit_i >> 6);
    alu_cmd_o.imm_value   = word_t'(1) << top_bit_i[5:0];
    mul_load              = 1'b0;
    mul_a                 = addr_a_i;
    mul_b                 = addr_r2_i;
    mul_dest              = addr_tmp_i;
    case (phase_i)
      PH_CHECK_MODULUS: begin
        unit_o = UNIT_ALU;
      end
      PH_CHECK_RANGE_A: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_CMP;
        alu_cmd_o.src_a.addr = addr_a_i;
      end
      PH_CHECK_RANGE_B: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_CMP;
        alu_cmd_o.src_a.addr = addr_b_i;
      end
      PH_CHECK_EXPONENT: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.src_a.addr = addr_b_i;
      end
      PH_CHECK_INVERSE: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.src_a.addr = addr_a_i;
      end
      PH_LOAD_ALU: begin
        unit_o       = UNIT_ALU;
        alu_cmd_o.op = MA_LOAD_MOD;
      end
      PH_LOAD_MONT: begin
        unit_o   = UNIT_MONT;
        mul_load = 1'b1;
        mul_a    = addr_n_i;
      end
      PH_INV_TWO: begin
        unit_o              = UNIT_ALU;
        alu_cmd_o.op        = MA_IMM;
        alu_cmd_o.imm_index = '0;
        alu_cmd_o.imm_value = word_t'(2);
      end
      PH_INV_ZERO: begin
        unit_o              = UNIT_ALU;
        alu_cmd_o.op        = MA_IMM;
        alu_cmd_o.dest      = addr_res_i;
        alu_cmd_o.imm_index = '0;
        alu_cmd_o.imm_value = '0;
      end
      PH_INV_EXPONENT: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_SUB;
        alu_cmd_o.src_a.addr = addr_res_i;
        alu_cmd_o.src_b.addr = addr_tmp_i;
        alu_cmd_o.dest       = addr_b_i;
      end
      PH_INV_TOP: begin
        unit_o       = UNIT_ALU;
        alu_cmd_o.op = MA_IMM;
      end
      PH_INV_LENGTH: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_CMP;
        alu_cmd_o.src_a.addr = addr_b_i;
        alu_cmd_o.src_b.addr = addr_tmp_i;
      end
      PH_SEED: begin
        unit_o         = UNIT_ALU;
        alu_cmd_o.op   = MA_IMM;
        alu_cmd_o.dest = addr_r2_i;
      end
      PH_DOUBLE: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_ADD;
        alu_cmd_o.src_a.addr = addr_r2_i;
        alu_cmd_o.src_b.addr = addr_r2_i;
        alu_cmd_o.dest       = addr_r2_i;
      end
      PH_SQUARE_R2: begin
        // Six squarings from RG_R2 that end in RG_R2
        unit_o   = UNIT_MONT;
        mul_a    = count_even_i ? addr_r2_i : addr_tmp_i;
        mul_b    = mul_a;
        mul_dest = count_even_i ? addr_tmp_i : addr_r2_i;
      end
      PH_ONE: begin
        unit_o              = UNIT_ALU;
        alu_cmd_o.op        = MA_IMM;
        alu_cmd_o.dest      = addr_one_i;
        alu_cmd_o.imm_index = '0;
        alu_cmd_o.imm_value = word_t'(1);
      end
      PH_MUL_ENTER: begin
        unit_o = UNIT_MONT;
      end
      PH_MUL_PRODUCT: begin
        unit_o   = UNIT_MONT;
        mul_a    = addr_tmp_i;
        mul_b    = addr_b_i;
        mul_dest = addr_res_i;
      end
      PH_RED_COPY: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_COPY;
        alu_cmd_o.src_a.addr = addr_high_i;
      end
      PH_RED_HIGH: begin
        unit_o   = UNIT_MONT;
        mul_a    = addr_tmp_i;
        mul_dest = addr_acc_i;
      end
      PH_RED_LOW: begin
        unit_o = UNIT_MONT;
      end
      PH_RED_EXIT: begin
        unit_o   = UNIT_MONT;
        mul_a    = addr_tmp_i;
        mul_b    = addr_one_i;
        mul_dest = addr_res_i;
      end
      PH_RED_ADD: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_ADD;
        alu_cmd_o.src_a.addr = addr_acc_i;
        alu_cmd_o.src_b.addr = addr_res_i;
        alu_cmd_o.dest       = addr_res_i;
      end
      PH_TABLE_ENTER: begin
        unit_o   = UNIT_MONT;
        mul_dest = addr_table_i;
      end
      PH_TABLE_SQUARE: begin
        unit_o = UNIT_MONT;
        mul_a  = addr_table_i;
        mul_b  = addr_table_i;
      end
      PH_TABLE_NEXT: begin
        unit_o   = UNIT_MONT;
        mul_a    = table_addr_i;
        mul_b    = addr_tmp_i;
        mul_dest = table_addr_i + stride_i;
      end
      PH_SQUARE: begin
        unit_o   = UNIT_MONT;
        mul_a    = acc_addr_i;
        mul_b    = acc_addr_i;
        mul_dest = acc_other_i;
      end
      PH_MULTIPLY: begin
        unit_o   = UNIT_MONT;
        mul_a    = acc_addr_i;
        mul_b    = digit_addr_i;
        mul_dest = acc_other_i;
      end
      PH_EXIT: begin
        unit_o   = UNIT_MONT;
        mul_a    = acc_addr_i;
        mul_b    = addr_one_i;
        mul_dest = addr_res_i;
      end
      PH_RANGE: begin
        unit_o               = UNIT_ALU;
        alu_cmd_o.op         = MA_CMP;
        alu_cmd_o.src_a.addr = addr_res_i;
        alu_cmd_o.src_b.addr = addr_range_i;
      end
      default: unit_o = UNIT_NONE;
    endcase
  end

  // Array command
  always_comb begin
    mul_cmd_o               = '0;
    mul_cmd_o.op            = mul_load ? MC_MOD_LOAD : MC_MUL;
    mul_cmd_o.owner         = OWN_MEXP;
    mul_cmd_o.slot          = MontSlot;
    mul_cmd_o.mod_id        = ModId;
    mul_cmd_o.both_halves   = 1'b0;
    mul_cmd_o.words         = words_i;
    mul_cmd_o.src_a.addr    = mul_a;
    mul_cmd_o.src_b.addr    = mul_b;
    mul_cmd_o.src_a.forward = !mul_load && last_valid_i && (mul_a == last_dest_i);
    mul_cmd_o.src_b.forward = !mul_load && last_valid_i && (mul_b == last_dest_i);
    mul_cmd_o.dest_a        = mul_dest;

    // A chained source names the product before it on the slot
    if (chain_a_i) begin
      mul_cmd_o.src_a.chain        = 1'b1;
      mul_cmd_o.src_a.candidate[0] = chain_tag_i;
      mul_cmd_o.src_a.candidate[1] = chain_tag_i;
      mul_cmd_o.src_a.forward      = 1'b0;
    end
    if (chain_b_i) begin
      mul_cmd_o.src_b.chain        = 1'b1;
      mul_cmd_o.src_b.candidate[0] = chain_tag_i;
      mul_cmd_o.src_b.candidate[1] = chain_tag_i;
      mul_cmd_o.src_b.forward      = 1'b0;
    end
  end

endmodule
