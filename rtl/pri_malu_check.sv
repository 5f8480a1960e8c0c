// =============================================================================
// pri_malu_check.sv : chained candidates of one waiting ALU command
// =============================================================================

module pri_malu_check
  import pri_pkg::*;
  import pri_malu_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the fields that name sources and the result
    input  malu_cmd_t                           cmd_i,
    input  decode_t                             decode_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // the other command entry of the ALU
    input  logic                                other_valid_i,
    input  chain_tag_t                          other_tag_i,
    input  logic                                other_ready_i,
    // the ALU store
    input  logic               [NumEntries-1:0] store_valid_i,
    input  chain_tag_t                          store_tag_i   [NumEntries],
    // the array's status of the cycle before, and its last selects now
    input  mont_chain_status_t                  mont_chain_q_i,
    input  logic               [           3:0] mont_last_i,
    output logic                                held_o,
    output logic                                bad_o
);

  typedef enum logic [1:0] {
    CL_NONE   = 2'd0,
    CL_HELD   = 2'd1,
    CL_COMING = 2'd2
  } chain_class_e;

  // Held, coming or none. A tag that matches more than one live result of
  // its producer names no single one and counts as none. An array result
  // is judged on the status of the cycle before, in which a product that
  // selects its last row now was already running, so only the last select
  // itself is taken from this cycle. Producer codes above CP_ALU name no
  // store and find no hit.
  function automatic chain_class_e classify(chain_tag_t tag);
    chain_class_e       result;
    logic         [1:0] slot;
    logic               named;
    logic               stored_hit;
    logic               run_hit;
    logic               wait_hit;
    result = CL_NONE;
    slot   = tag.producer[1:0];
    named  = tag.producer < CP_ALU;

    // ALU store and the other entry
    if (tag.producer == CP_ALU) begin
      stored_hit = store_valid_i[tag.seq[0]] && (store_tag_i[tag.seq[0]] == tag);
      run_hit    = other_valid_i && (other_tag_i == tag);
      if (stored_hit && run_hit) result = CL_NONE;
      else if (stored_hit || (run_hit && other_ready_i)) result = CL_HELD;
      else result = run_hit ? CL_COMING : CL_NONE;
    end

    // Array slot. Other codes find no hit here and keep their class.
    stored_hit = named && mont_chain_q_i.stored[slot].valid && (mont_chain_q_i.stored[slot].tag == tag);
    run_hit    = named && mont_chain_q_i.running[slot].valid && (mont_chain_q_i.running[slot].tag == tag);
    wait_hit   = named && mont_chain_q_i.waiting[slot].valid && (mont_chain_q_i.waiting[slot].tag == tag);
    if (run_hit && !stored_hit && !wait_hit &&
        (mont_chain_q_i.last[slot] || mont_last_i[slot])) begin
      result = CL_HELD;
    end else if (named) begin
      unique case ({
        stored_hit, run_hit, wait_hit
      })
        3'b100:         result = CL_HELD;
        3'b010, 3'b001: result = CL_COMING;
        default:        result = CL_NONE;
      endcase
    end
    return result;
  endfunction

  // Every candidate of every chained source
  sources_t                       chained;
  logic         [NumOperands-1:0] forward;
  chain_tag_t                     tag     [NumOperands][2];
  chain_class_e                   class_id[NumOperands][2];

  assign chained = chained_sources(cmd_i, decode_i);

  always_comb begin
    for (int unsigned index = 0; index < NumOperands; index++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      mont_src_t src;
      /* verilator lint_on UNUSEDSIGNAL */
      src            = source(cmd_i, index);
      forward[index] = src.forward;
      for (int unsigned cand = 0; cand < 2; cand++) begin
        tag[index][cand]      = src.candidate[cand];
        class_id[index][cand] = classify(tag[index][cand]);
      end
    end
  end

  always_comb begin
    held_o = 1'b1;
    bad_o  = decode_i.load_mod && cmd_i.src_a.chain;
    for (int unsigned index = 0; index < NumOperands; index++) begin
      if (chained[index]) begin
        if (forward[index]) bad_o = 1'b1;
        for (int unsigned cand = 0; cand < 2; cand++) begin
          if (tag[index][cand].owner != cmd_i.owner) bad_o = 1'b1;
          if ((tag[index][cand].producer == CP_ALU) &&
              (cmd_i.words > word_count_t'(StoreWords))) begin
            bad_o = 1'b1;
          end
          if (class_id[index][cand] == CL_NONE) bad_o = 1'b1;
          if (class_id[index][cand] != CL_HELD) held_o = 1'b0;
        end
      end
    end
  end

endmodule
