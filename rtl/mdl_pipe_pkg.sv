// Types and helpers private to the lanes of mdl_pipe
package mdl_pipe_pkg;

  import mdl_pkg::*;

  // Replay storage of a load lane. Ops in S1 to S4, a corrected word waiting in
  // S5 and the op entering S0 all fit, so an op is never dropped.
  localparam int unsigned REPLAY_DEPTH = 6;
  localparam int unsigned REPLAY_COUNT_W = $clog2(REPLAY_DEPTH + 1);
  localparam int unsigned REPLAYS_W = 3;
  localparam logic [REPLAYS_W-1:0] AGED_REPLAYS = 3'd4;
  localparam int unsigned REPLAY_PUSH_PORTS = 5;

  // Line moves and completions held behind the maintenance lane
  localparam int unsigned MOVE_DEPTH = 8;
  localparam int unsigned MOVE_COUNT_W = $clog2(MOVE_DEPTH + 1);

  localparam logic [7:0] FULL_MASK = 8'hFF;

  // One operation in a load or store lane. Until it is translated, a core load
  // keeps its virtual address in op.paddr. A retried op whose retry-queue entry
  // failed its parity check carries entry_error and is only answered ERROR.
  typedef struct packed {
    mem_op_t              op;
    logic                 translated;
    logic                 from_fill;
    logic                 fill_error;
    logic                 entry_error;
    logic [REPLAYS_W-1:0] replays;
  } lane_op_t;

  // S1 request for the S2 read slot of a bank
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    logic              aged;
  } bank_rd_req_t;

  // S3 request for the S4 write slot of a bank
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
  } bank_wr_req_t;

  // One access offered to a bank in the current cycle
  typedef struct packed {
    logic              en;
    logic              we;
    logic [BANK_W-1:0] bank;
    row_t              row;
    code_t             wdata;
  } bank_acc_t;

  // A store write about to be made (S4) and one just made (S5)
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    row_t              row;
  } st_slot_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    row_t              row;
    code_t             code;
  } st_write_t;

  // An op for the AMO sequencer in a store lane, or the line request of one coming
  // back from the retry queue (a retried STORE with no byte enabled)
  typedef struct packed {
    logic    valid;
    logic    line_op;
    st_op_e  op;
    amo_op_e amo;
  } atom_t;

  // Kinds of store-lane op. The helpers take a whole op and look at one field.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_store(lane_op_t op);
    return op.op.kind == OP_STORE;
  endfunction

  function automatic logic is_rfo(lane_op_t op);
    return op.op.kind == OP_RFO;
  endfunction

  function automatic logic is_partial(lane_op_t op);
    return op.op.mask != FULL_MASK;
  endfunction

  // An op that needs its line writable before the sequencer takes it
  function automatic logic needs_line(atom_t atom);
    return atom.line_op || (atom.op == ST_OP_AMO) || (atom.op == ST_OP_LR) ||
        (atom.op == ST_OP_CBO_ZERO);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Store lane op entering S4
  typedef struct packed {
    logic                    valid;
    lane_op_t                op;
    atom_t                   atom;
    logic                    retry;
    logic                    perform;
    logic                    held;
    logic                    written;
    logic                    miss_sent;
    logic [PORT_W-1:0]       miss_port;
    logic                    lost;
    way_t                    hit_way;
    logic                    hit_dirty;
    row_t                    row;
    code_t                   code;
    logic [NUM_ST_PORTS-1:0] forward;
  } st_s4_t;

  // S3 miss offered to the miss ports from registered state, and its late cancel
  typedef struct packed {
    logic      valid;
    logic      cancel;
    logic      demand;
    miss_req_t req;
  } miss_cand_t;

  // A line move taken from the maintenance lane in S4. An AMO pass moves one word
  // instead: a read of one bank, or a write of the sequencer's code word to the
  // banks in word_wr, both in way rd_way.
  typedef struct packed {
    set_t                 set;
    logic                 rd_valid;
    way_t                 rd_way;
    rd_dest_e             rd_dest;
    wb_idx_t              rd_slot;
    logic                 wr_valid;
    fb_idx_t              wr_slot;
    way_t                 wr_way;
    tag_entry_t           wr_tag;
    logic                 plru_touch;
    logic                 word_rd;
    logic [BANK_W-1:0]    word_bank;
    logic [NUM_BANKS-1:0] word_wr;
    mop_kind_e            kind;
    logic [FB_IDX_W-1:0]  src;
  } move_t;

  // Tag compare of one set against a physical tag
  typedef struct packed {
    logic        parity_error;
    logic        hit;
    way_t        way;
    line_state_t state;
  } tag_cmp_t;

  // Lost ways never hit. A parity error anywhere in the set withholds the hit.
  // Tags are not reset, so the tag parity of an invalid way means nothing.
  function automatic tag_cmp_t compare_tags(tag_entry_t [NUM_WAYS-1:0] ways, tag_t tag);
    tag_cmp_t  result;
    way_mask_t match;
    result = '0;
    for (int unsigned way = 0; way < NUM_WAYS; way++) begin
      match[way] = ways[way].state.valid && !ways[way].state.lost && (ways[way].tag == tag);
      if ((ways[way].state.valid && (ways[way].tag_par != tag_parity(
              ways[way].tag
          ))) || (ways[way].state_par != state_parity(
              ways[way].state
          ))) begin
        result.parity_error = 1'b1;
      end
      if (match[way]) begin
        result.way   = way_t'(way);
        result.state = ways[way].state;
      end
    end
    result.hit = (|match) && !result.parity_error;
    return result;
  endfunction

  // Indexes are compared rather than used, so none can pass the last entry
  function automatic miss_act_e pick_miss_act(miss_rsp_t [NUM_MISS_PORTS-1:0] rsp,
                                              logic [PORT_W-1:0] port);
    miss_act_e act;
    act = MISS_REPLAY;
    for (int index = 0; index < NUM_MISS_PORTS; index++) begin
      if (port == PORT_W'(index)) begin
        act = rsp[index].act;
      end
    end
    return act;
  endfunction

  // Load data from the aligned word, placed low and extended
  function automatic word_t align_load(word_t word, logic [WORD_OFF_W-1:0] offset, size_e size,
                                       logic sign);
    word_t shifted;
    word_t result;
    shifted = word >> {offset, 3'b000};
    case (size)
      SIZE_B:  result = {{(WORD_W - 8) {sign && shifted[7]}}, shifted[7:0]};
      SIZE_H:  result = {{(WORD_W - 16) {sign && shifted[15]}}, shifted[15:0]};
      SIZE_W:  result = {{(WORD_W - 32) {sign && shifted[31]}}, shifted[31:0]};
      default: result = shifted;
    endcase
    return result;
  endfunction

  function automatic word_t merge_bytes(word_t old_word, word_t new_word, logic [7:0] mask);
    word_t result;
    for (int unsigned byte_index = 0; byte_index < 8; byte_index++) begin
      result[byte_index*8+:8] = mask[byte_index] ? new_word[byte_index*8+:8] :
          old_word[byte_index*8+:8];
    end
    return result;
  endfunction

endpackage
