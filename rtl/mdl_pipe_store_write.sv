// S4 and S5 of a store lane.
// In S4 a store that holds its write slot merges its bytes into the word it read, encodes
// the result and writes it, and a store whose miss was sent learns from the miss port
// whether it is pending or must be retried. A STORE back from the retry queue is the
// pending store miss, so instead of a RETRY it is handed back to the lane for another
// pass. An op for the AMO sequencer is handed over here, a correctable word under a
// partial store is scrubbed, and S5 registers the answer of the lane, the pending store
// miss or the sequencer.
module mdl_pipe_store_write
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
  import mdl_ras_pkg::*;
  import mdl_amo_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF,
    parameter int unsigned PORT     = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Op entering S4, and whether the lane is out of reset
    input st_s4_t s4_i,
    input logic   doom_i,
    input logic   active_i,

    // Core answer
    output logic     resp_valid_o,
    output st_resp_t resp_o,

    // AMO sequencer: S4 report and the answer for this port
    output amo_req_t  amo_req_o,
    input  amo_resp_t amo_resp_i,
    output logic      amo_resp_ready_o,

    // Completion of the pending store miss
    input  st_done_t done_i,
    output logic     done_ready_o,

    // Banks
    output bank_acc_t    wr_acc_o,
    output bank_wr_req_t scrub_req_o,
    input  logic         scrub_gnt_i,
    output bank_acc_t    scrub_acc_o,

    // Forwarding between the store lanes
    input  st_write_t [NUM_ST_PORTS-1:0] st_s5_i,
    output st_slot_t                     st_s4_o,
    output st_write_t                    st_s5_o,

    // Miss answer for a store sent in S3
    input miss_rsp_t [NUM_MISS_PORTS-1:0] miss_rsp_i,

    // Store order in S4 and S5
    output logic blocker_o,
    output logic risky_o,
    output logic miss_o,
    output logic retry_pending_o,
    output logic answer_wait_o,
    output logic pend_set_o,
    output logic pend_clear_o,

    // Pending store miss that failed its pass from the retry queue
    output logic     repass_o,
    output lane_op_t repass_op_o,

    // Results
    output lane_hit_t     lane_hit_o,
    output logic          rq_hit_o,
    output logic          hit_evt_o,
    output ras_data_evt_t data_evt_o
);

  `include "mdl_assert.svh"

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);

  // The helper takes a whole address and looks at one field
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(paddr_t addr);
    return addr[LINE_OFF_W+:SET_W] & SET_MASK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic done_valid;

  assign done_valid = done_i.valid && (done_i.port == PORT_W'(PORT));

  st_s4_t s4_q;
  st_write_t st_s5_q, st_s5_d;
  logic resp_valid_q, resp_valid_d;
  st_resp_t resp_q, resp_d;
  ras_data_evt_t data_evt_q, data_evt_d;
  logic      done_wait_q;
  logic      amo_wait_q;

  // ---------------------------------------------------------------------------
  // S4: merge, encode, write, response
  // ---------------------------------------------------------------------------

  code_t     s4_code;
  word_t     s4_merged;
  code_t     s4_encoded;
  code_t     s4_wdata;
  logic      s4_ce;
  logic      s4_ue;
  logic      s4_poison;
  logic      s4_refetch;
  logic      s4_live;
  logic      s4_partial;
  logic      s4_fail;
  logic      s4_write;
  logic      s4_pending;
  logic      s4_atom_live;
  logic      s4_line_held;
  miss_act_e s4_act;
  logic      s4_respond;
  logic      s4_repass;
  status_e   s4_status;

  always_comb begin
    s4_code = s4_q.code;
    if (s4_q.forward[0] && st_s5_i[0].valid) begin
      s4_code = st_s5_i[0].code;
    end
    if (s4_q.forward[1] && st_s5_i[1].valid) begin
      s4_code = st_s5_i[1].code;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  mdl_secded_dec u_dec (
      .code_i    (s4_code),
      .data_o    (),
      .syndrome_o(),
      .ce_o      (s4_ce),
      .ue_o      (s4_ue),
      .poison_o  (s4_poison)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The merge uses the raw word, which is written only when it was clean or
  // poisoned, and a poisoned word keeps its poison
  assign s4_partial = is_partial(s4_q.op);
  assign s4_merged  = merge_bytes(s4_code[WORD_W-1:0], s4_q.op.op.data, s4_q.op.op.mask);

  mdl_secded_enc u_enc (
      .data_i(s4_merged),
      .code_o(s4_encoded)
  );

  always_comb begin
    s4_wdata = s4_encoded;
    if (s4_partial && s4_ue) begin
      s4_wdata[CODE_W-1:WORD_W] = s4_encoded[CODE_W-1:WORD_W] ^ POISON_FLIP;
    end
  end

  // A raw double-bit error in a clean line is left for the error unit to
  // invalidate, and the store is retried until it misses
  assign s4_refetch = s4_q.perform && s4_partial && s4_ue && !s4_poison && !s4_q.hit_dirty;

  assign s4_act = pick_miss_act(miss_rsp_i, s4_q.miss_port);
  assign s4_live = s4_q.valid && is_store(s4_q.op) && !s4_q.retry && !s4_q.op.entry_error;
  assign s4_fail = s4_live && ((s4_q.perform && s4_partial && (s4_ce || s4_refetch)) ||
                               (s4_q.miss_sent && ((s4_act == MISS_RETRY) ||
                                                   (s4_act == MISS_REPLAY))));
  assign s4_write = s4_live && s4_q.written && !s4_fail && !doom_i;
  assign s4_pending = s4_live && s4_q.miss_sent && !s4_fail;

  // The sequencer takes every op for it that the lane does not answer here
  assign s4_atom_live = s4_live && s4_q.atom.valid && !s4_fail && !doom_i && !s4_q.lost;
  assign s4_line_held = s4_atom_live && s4_q.atom.line_op && s4_q.held;

  always_comb begin
    amo_req_o         = '0;
    amo_req_o.valid   = s4_q.valid && s4_q.atom.valid && (s4_q.atom.line_op || s4_atom_live);
    amo_req_o.line_op = s4_q.atom.line_op;
    amo_req_o.op      = s4_q.atom.op;
    amo_req_o.amo     = s4_q.atom.amo;
    amo_req_o.port    = PORT_W'(PORT);
    amo_req_o.tag     = s4_q.op.op.tag;
    amo_req_o.paddr   = s4_q.op.op.paddr;
    amo_req_o.data    = s4_q.op.op.data;
    amo_req_o.mask    = s4_q.op.op.mask;
    amo_req_o.held    = s4_atom_live && s4_q.held;
    amo_req_o.way     = s4_q.hit_way;
    amo_req_o.pending = s4_atom_live && s4_q.miss_sent;
    amo_req_o.failed  = !s4_atom_live;
  end

  always_comb begin
    wr_acc_o       = '0;
    wr_acc_o.en    = s4_write;
    wr_acc_o.we    = 1'b1;
    wr_acc_o.bank  = bank_of(s4_q.op.op.paddr);
    wr_acc_o.row   = s4_q.row;
    wr_acc_o.wdata = s4_wdata;
  end

  // A retried STORE that fails its pass keeps its place as the pending store miss
  assign s4_repass = s4_q.valid && is_store(
      s4_q.op
  ) && s4_q.op.op.retried && !s4_q.atom.valid && !s4_q.op.entry_error &&
      (s4_q.retry || s4_fail || doom_i);
  assign repass_o = s4_repass;
  assign repass_op_o = s4_q.op;

  always_comb begin
    s4_respond = 1'b0;
    s4_status  = STATUS_DONE;
    if (s4_q.valid) begin
      if (s4_q.op.entry_error) begin
        s4_respond = 1'b1;
        s4_status  = STATUS_ERROR;
      end else if (is_rfo(s4_q.op)) begin
        s4_respond = 1'b1;
      end else if (s4_repass) begin
        s4_respond = 1'b0;
      end else if (s4_q.retry || s4_fail || doom_i) begin
        s4_respond = 1'b1;
        s4_status  = STATUS_RETRY;
      end else if (s4_q.lost) begin
        s4_respond = 1'b1;
        s4_status  = STATUS_ERROR;
      end else if (s4_write) begin
        s4_respond = 1'b1;
      end
    end
  end

  assign pend_set_o = s4_pending && !doom_i;
  // A retried store leaves its old pending state, whether answered or pending again
  assign pend_clear_o = (s4_respond || s4_pending || s4_line_held) && is_store(
      s4_q.op
  ) && s4_q.op.op.retried;
  assign rq_hit_o = (s4_respond || s4_line_held) && s4_q.op.op.retried;
  assign hit_evt_o = s4_write;

  always_comb begin
    lane_hit_o           = '0;
    lane_hit_o.valid     = s4_write;
    lane_hit_o.set       = set_of(s4_q.op.op.paddr);
    lane_hit_o.way       = s4_q.hit_way;
    lane_hit_o.set_dirty = 1'b1;
  end

  always_comb begin
    st_s5_d       = '0;
    st_s5_d.valid = s4_write;
    st_s5_d.bank  = wr_acc_o.bank;
    st_s5_d.row   = wr_acc_o.row;
    st_s5_d.code  = s4_wdata;
  end

  // The word a partial store read, when it holds an error
  always_comb begin
    data_evt_d = '0;
    data_evt_d.valid = s4_q.valid && is_store(s4_q.op) && s4_q.perform && s4_partial &&
        (s4_ce || s4_ue);
    data_evt_d.paddr = s4_q.op.op.paddr;
    data_evt_d.way = s4_q.hit_way;
    data_evt_d.dirty = s4_q.hit_dirty;
    data_evt_d.code = s4_code;
  end

  assign data_evt_o = data_evt_q;

  assign st_s4_o.valid = s4_q.valid && s4_q.written && !s4_q.retry;
  assign st_s4_o.bank = bank_of(s4_q.op.op.paddr);
  assign st_s4_o.row = s4_q.row;
  assign st_s5_o = st_s5_q;

  // ---------------------------------------------------------------------------
  // Scrub of a correctable word under a partial store
  // ---------------------------------------------------------------------------

  // The store is answered RETRY and its word is written back corrected: found
  // in S4, corrected in S5 with a write slot reserved, encoded and written in S6.
  // Every younger store is killed with it, so nothing writes the word meanwhile.
  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    row_t              row;
    code_t             code;
  } scrub_hold_t;

  typedef struct packed {
    logic              valid;
    logic [BANK_W-1:0] bank;
    row_t              row;
    word_t             data;
  } scrub_write_t;

  scrub_hold_t  scrub_hold_q;
  scrub_hold_t  scrub_hold_d;
  scrub_write_t scrub_write_q;
  scrub_write_t scrub_write_d;
  word_t        scrub_corrected;
  code_t        scrub_code;

  always_comb begin
    scrub_hold_d       = '0;
    scrub_hold_d.valid = s4_live && !doom_i && s4_q.perform && s4_partial && s4_ce;
    scrub_hold_d.bank  = bank_of(s4_q.op.op.paddr);
    scrub_hold_d.row   = s4_q.row;
    scrub_hold_d.code  = s4_code;
  end

  assign scrub_req_o.valid = scrub_hold_q.valid;
  assign scrub_req_o.bank  = scrub_hold_q.bank;

  /* verilator lint_off PINCONNECTEMPTY */
  mdl_secded_dec u_scrub_dec (
      .code_i    (scrub_hold_q.code),
      .data_o    (scrub_corrected),
      .syndrome_o(),
      .ce_o      (),
      .ue_o      (),
      .poison_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    scrub_write_d       = '0;
    scrub_write_d.valid = scrub_hold_q.valid && scrub_gnt_i;
    scrub_write_d.bank  = scrub_hold_q.bank;
    scrub_write_d.row   = scrub_hold_q.row;
    scrub_write_d.data  = scrub_corrected;
  end

  mdl_secded_enc u_scrub_enc (
      .data_i(scrub_write_q.data),
      .code_o(scrub_code)
  );

  always_comb begin
    scrub_acc_o       = '0;
    scrub_acc_o.en    = scrub_write_q.valid;
    scrub_acc_o.we    = 1'b1;
    scrub_acc_o.bank  = scrub_write_q.bank;
    scrub_acc_o.row   = scrub_write_q.row;
    scrub_acc_o.wdata = scrub_code;
  end

  // ---------------------------------------------------------------------------
  // S5: response, or the completion of the pending store miss
  // ---------------------------------------------------------------------------

  logic amo_valid;

  assign done_ready_o = active_i && !s4_q.valid;
  assign amo_valid = amo_resp_i.valid && (amo_resp_i.port == PORT_W'(PORT));
  assign amo_resp_ready_o = done_ready_o && !done_valid;

  always_comb begin
    resp_valid_d = 1'b0;
    resp_d       = '0;
    if (s4_respond) begin
      resp_valid_d  = 1'b1;
      resp_d.tag    = s4_q.op.op.tag;
      resp_d.status = s4_status;
    end else if (done_valid && done_ready_o) begin
      resp_valid_d  = 1'b1;
      resp_d.tag    = done_i.tag;
      resp_d.status = done_i.status;
    end else if (amo_valid && amo_resp_ready_o) begin
      resp_valid_d  = 1'b1;
      resp_d.tag    = amo_resp_i.tag;
      resp_d.status = amo_resp_i.status;
      resp_d.data   = amo_resp_i.data;
    end
  end

  assign resp_valid_o = resp_valid_q;
  assign resp_o = resp_q;

  // ---------------------------------------------------------------------------
  // Store order
  // ---------------------------------------------------------------------------

  assign blocker_o = s4_fail || (s4_live && (s4_q.miss_sent || s4_q.atom.valid));
  assign risky_o = s4_live && s4_q.perform && s4_partial;
  assign miss_o = s4_live && s4_q.miss_sent;

  // Stores already killed and not yet answered
  assign retry_pending_o = (s4_q.valid && is_store(
      s4_q.op
  ) && s4_q.retry) || (resp_valid_q && (resp_q.status == STATUS_RETRY));

  // An answer that waited keeps the core port closed for a cycle
  assign answer_wait_o = done_wait_q || amo_wait_q;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_wait_q   <= 1'b0;
      amo_wait_q    <= 1'b0;
      s4_q          <= '0;
      st_s5_q       <= '0;
      scrub_hold_q  <= '0;
      scrub_write_q <= '0;
      resp_valid_q  <= 1'b0;
      resp_q        <= '0;
      data_evt_q    <= '0;
    end else begin
      done_wait_q   <= done_valid && !done_ready_o;
      amo_wait_q    <= amo_valid && !amo_resp_ready_o;
      s4_q          <= s4_i;
      st_s5_q       <= st_s5_d;
      scrub_hold_q  <= scrub_hold_d;
      scrub_write_q <= scrub_write_d;
      resp_valid_q  <= resp_valid_d;
      resp_q        <= resp_d;
      data_evt_q    <= data_evt_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(response_not_twice, !(s4_respond && done_valid && done_ready_o))
  `MDL_ASSERT(miss_rsp_valid, s4_q.valid && s4_q.miss_sent |-> miss_rsp_i[s4_q.miss_port].valid)
  `MDL_ASSERT(store_not_dropped, s4_live && s4_q.miss_sent |-> s4_act != MISS_DROPPED)
  // A live store in S4 either writes, fails or waits for its miss
  `MDL_ASSERT(store_has_outcome,
              s4_live && !doom_i |-> s4_write || s4_fail || s4_pending || s4_q.lost || s4_atom_live)
  `MDL_ASSERT(lost_store_idle, s4_q.lost |-> !s4_q.perform && !s4_q.miss_sent)
  `MDL_ASSERT(atom_never_written, s4_q.atom.valid |-> !s4_q.perform && !s4_q.written)
  `MDL_ASSERT(atom_line_found, s4_atom_live && needs_line(s4_q.atom
                               ) |-> s4_q.held != s4_q.miss_sent)
  `MDL_ASSERT(answer_once, !(amo_valid && amo_resp_ready_o && (s4_respond || done_valid)))
  `MDL_ASSERT(write_reserved, wr_acc_o.en |-> s4_q.written)
  `MDL_ASSERT(repass_not_sent, s4_repass |-> !s4_pending && !s4_write)
  `MDL_ASSERT(scrub_word_correctable, scrub_hold_q.valid |-> $past(s4_ce))
  `MDL_ASSERT_KNOWN(resp_valid_known, resp_valid_o)
`endif

endmodule
