// =============================================================================
// pri_mont_front_pkg.sv : Montgomery array front-end types
// =============================================================================

package pri_mont_front_pkg;
  import pri_pkg::*;
  import pri_mont_pkg::*;

  localparam int unsigned NumMontSlots = 4;
  localparam int unsigned NumViews = NumMontSlots + 1;  // launch views, the places and the port
  localparam int unsigned StoreRows = MaxWords / NumBanks;
  localparam int unsigned ContextRows = StoreRows / 2;
  localparam int unsigned NarrowWords = 16;
  localparam int unsigned StoreRowW = $clog2(StoreRows);

  typedef logic [StoreRowW-1:0] store_row_t;

  // Where the rows of one source come from, fixed at launch
  typedef enum logic [1:0] {
    RK_MEMORY = 2'd0,
    RK_STORE  = 2'd1,
    RK_ALU    = 2'd2
  } row_kind_e;

  typedef struct packed {
    row_kind_e   kind;
    logic [1:0]  store;  // slot, or entry of the ALU store
    logic        check;  // tag compared at every row
    logic        alu;    // a candidate of the source is the ALU
    chain_tag_t  tag;
    opmem_addr_t addr;
  } front_src_t;

  // A launched command as the operand reader sees it
  typedef struct packed {
    core_op_e    op;
    logic        pair;
    logic        context_id;
    logic [1:0]  halves;
    word_count_t words;
    front_src_t  a;
    front_src_t  b;
    front_src_t  c;
  } front_launch_t;

  // Store row of a slot: context 1 of a half uses the upper rows
  function automatic store_row_t store_index(logic context_id, store_row_t row);
    return context_id ? store_row_t'(ContextRows) + row : row;
  endfunction

endpackage
