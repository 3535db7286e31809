// AMO, LR/SC and CBO sequencer.
// The store lanes hand us one atomic op or CBO at a time, in store order, with the line
// either held in E or M or requested through the MSHR file. Once the line is held we lock
// it against snoops and eviction, read the word in one maintenance-lane pass, compute in
// mdl_amo_data and write the full word back in a second pass, each pass decided in S3 by
// mdl_amo_pass. CBOs hold back reads of their line at the link and wait until none is
// outstanding, take one pass that cleans or drops the line, then send their CMO and
// finish on its CmoAck.
module mdl_amo
  import mdl_pkg::*;
  import mdl_amo_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF
) (
    input logic clk_i,
    input logic rst_ni,
    // Of the configuration only the LR hold-off is used
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Store lanes
    input  amo_req_t  req_i,
    output logic      busy_o,
    output amo_resp_t resp_o,
    input  logic      resp_ready_i,

    // Completion of the line request as the pending store miss. Its port and tag are the
    // op's own, already held here.
    /* verilator lint_off UNUSEDSIGNAL */
    input  st_done_t st_done_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     st_done_ready_i,
    output logic     done_claim_o,

    // Maintenance lane. We need the source of no pass, since one of ours is in the lane at a
    // time, and of the fill's answer and the victim only the parts that grant us the line or
    // give a write-back slot.
    output m_req_t    m_req_o,
    input  logic      m_ready_i,
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t     m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output m_act_t    m_act_o,
    output amo_word_t word_o,
    input  amo_rd_t   rd_i,

    // A word read with a nonzero syndrome, for the error unit
    output ras_data_evt_t data_evt_o,
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_done_t   m_done_i,
    input  m_act_t    m_fill_act_i,
    input  victim_t   victim_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Line lock and reservation
    output amo_lock_t lock_o,
    output way_mask_t busy_ways_o,
    input  logic      rel_valid_i,
    input  line_t     rel_line_i,

    // Write-back buffer
    output line_t       wb_line_o,
    input  logic        wb_hit_i,
    output wb_event_t   wb_clean_o,
    // Any slot that leaves may be the one a replayed pass waits for
    /* verilator lint_off UNUSEDSIGNAL */
    input  line_event_t wb_release_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // CMO requests
    output cmo_req_t    cmo_req_o,
    input  logic        cmo_ready_i,
    input  cmo_ack_t    cmo_ack_i,
    output line_event_t cmo_hold_o,
    input  logic        cmo_busy_i,

    // Line of a CBO from its completed pass to its CmoAck
    output line_event_t cmo_line_o
);

  `include "mdl_assert.svh"

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);

  typedef enum logic [3:0] {
    SEQ_IDLE   = 4'd0,
    SEQ_LINE   = 4'd1,
    SEQ_REQ    = 4'd2,
    SEQ_S3     = 4'd3,
    SEQ_DONE   = 4'd4,
    SEQ_SLOT   = 4'd5,
    SEQ_DECODE = 4'd6,
    SEQ_ALU    = 4'd7,
    SEQ_ENCODE = 4'd8,
    SEQ_DRAIN  = 4'd9,
    SEQ_CMO    = 4'd10,
    SEQ_ACK    = 4'd11,
    SEQ_RESP   = 4'd12,
    SEQ_HOLD   = 4'd13
  } seq_state_e;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of_line(line_t line);
    return line[SET_W-1:0] & SET_MASK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic legal_mask(logic [7:0] mask);
    return (mask == MASK_WORD_LOW) || (mask == MASK_WORD_HIGH) || (mask == MASK_DOUBLE);
  endfunction

  function automatic req_op_e cmo_op(st_op_e op);
    case (op)
      ST_OP_CBO_CLEAN: return REQ_CLEAN_SHARED;
      ST_OP_CBO_FLUSH: return REQ_CLEAN_INV;
      default:         return REQ_MAKE_INV;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  seq_state_e state_q, state_d;
  amo_pass_e pass_q, pass_d;

  // The op being sequenced
  st_op_e                 op_q;
  amo_op_e                amo_q;
  logic    [  PORT_W-1:0] port_q;
  logic    [ST_TAG_W-1:0] tag_q;
  paddr_t                 paddr_q;
  logic    [         7:0] mask_q;
  logic illegal_q, illegal_d;
  logic pass_ok_q, pass_ok_d;
  logic slot_seen_q, slot_seen_d;
  status_e status_q, status_d;

  // Data stages
  logic raw_valid_q, raw_valid_d;
  logic capture;
  word_t answer_q, answer_d;
  word_t new_q, new_d;
  word_t old_value;
  word_t alu_result;
  code_t code;
  logic  raw_ue;

  // Lock and reservation
  logic lock_valid_q, lock_valid_d;
  logic lock_snoop_q, lock_snoop_d;
  line_t lock_line_q, lock_line_d;
  way_t lock_way_q, lock_way_d;
  logic hold_q, hold_d;
  logic [HOLDOFF_W-1:0] holdoff_q, holdoff_d;
  logic res_valid_q, res_valid_d;
  line_t res_line_q, res_line_d;
  wb_event_t clean_q, clean_d;
  logic repaired_q, repaired_d;

  line_t line_q;

  assign line_q = line_of(paddr_q);

  // ---------------------------------------------------------------------------
  // Inputs decoded
  // ---------------------------------------------------------------------------

  logic  new_op;
  logic  line_report;
  logic  new_legal;
  logic  new_needs_line;
  logic  new_is_cbo;
  line_t new_line;
  logic  sc_success;
  logic  rel_res;
  logic  rel_lock;
  logic  done_take;
  logic  done_mine;

  assign new_op = req_i.valid && !req_i.line_op;
  assign line_report = req_i.valid && req_i.line_op;
  assign new_line = line_of(req_i.paddr);
  assign new_needs_line = (req_i.op == ST_OP_AMO) || (req_i.op == ST_OP_LR) ||
      (req_i.op == ST_OP_CBO_ZERO);
  assign new_is_cbo = (req_i.op == ST_OP_CBO_CLEAN) || (req_i.op == ST_OP_CBO_FLUSH) ||
      (req_i.op == ST_OP_CBO_INVAL);

  always_comb begin
    new_legal = 1'b1;
    if ((req_i.op == ST_OP_AMO) || (req_i.op == ST_OP_LR) || (req_i.op == ST_OP_SC)) begin
      new_legal = legal_mask(req_i.mask);
    end
    if ((req_i.op == ST_OP_AMO) && (req_i.amo > AMO_MAXU)) begin
      new_legal = 1'b0;
    end
  end

  assign rel_res = rel_valid_i && (rel_line_i == res_line_q);
  assign rel_lock = rel_valid_i && (rel_line_i == lock_line_q);
  assign sc_success = res_valid_q && !rel_res && (res_line_q == new_line) && req_i.held;

  assign done_claim_o = state_q == SEQ_LINE;
  assign done_take = done_claim_o && st_done_i.valid && st_done_ready_i;

  assign done_mine = m_done_i.valid && (m_done_i.kind == MOP_CBO);

  // ---------------------------------------------------------------------------
  // Pass decision in S3 and data stages
  // ---------------------------------------------------------------------------

  logic s3_mine;
  logic read_pass_s3;
  logic pass_replay;
  logic pass_fine;
  logic hit_writable;
  logic hit_dirty;
  logic fill_grant;
  way_t fill_way;

  // Error repair of the locked set since the op was taken, which may remove the line before
  // our pass. Only the pass's assertions use it.
  assign repaired_d = !capture && (repaired_q || (lock_valid_q && m_s3_i.valid &&
      (m_s3_i.kind == MOP_REPAIR) && (m_s3_i.set == set_of_line(lock_line_q))));

  mdl_amo_pass u_pass (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .repaired_i  (repaired_q),
      .m_s3_i      (m_s3_i),
      .wait_i      (state_q == SEQ_S3),
      .pass_i      (pass_q),
      .op_i        (op_q),
      .paddr_i     (paddr_q),
      .wdata_i     (code),
      .victim_i    (victim_i),
      .m_fill_act_i(m_fill_act_i),
      .mine_o      (s3_mine),
      .m_act_o     (m_act_o),
      .word_o      (word_o),
      .clean_o     (clean_d),
      .replay_o    (pass_replay),
      .fine_o      (pass_fine),
      .writable_o  (hit_writable),
      .dirty_o     (hit_dirty),
      .fill_grant_o(fill_grant),
      .fill_way_o  (fill_way)
  );

  assign read_pass_s3 = s3_mine && (state_q == SEQ_S3) && (pass_q == PASS_READ);

  mdl_amo_data u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .capture_i   (capture),
      .src_i       (req_i.data),
      .op_i        (op_q),
      .amo_i       (amo_q),
      .paddr_i     (paddr_q),
      .mask_i      (mask_q),
      .read_pass_i (read_pass_s3),
      .read_way_i  (m_s3_i.hit_way),
      .read_dirty_i(hit_dirty),
      .rd_i        (rd_i),
      .decode_i    (state_q == SEQ_DECODE),
      .encode_i    (state_q == SEQ_ENCODE),
      .new_i       (new_q),
      .raw_ue_o    (raw_ue),
      .old_value_o (old_value),
      .result_o    (alu_result),
      .code_o      (code),
      .data_evt_o  (data_evt_o)
  );

  // ---------------------------------------------------------------------------
  // Sequencer
  // ---------------------------------------------------------------------------

  logic  lock_take;
  way_t  lock_take_way;
  line_t lock_take_line;
  logic  unlock;
  logic  hold_start;

  always_comb begin
    state_d        = state_q;
    pass_d         = pass_q;
    illegal_d      = illegal_q;
    pass_ok_d      = pass_ok_q;
    slot_seen_d    = slot_seen_q || wb_release_i.valid;
    status_d       = status_q;
    answer_d       = answer_q;
    new_d          = new_q;
    raw_valid_d    = raw_valid_q;
    res_valid_d    = res_valid_q && !rel_res;
    res_line_d     = res_line_q;
    capture        = 1'b0;
    lock_take      = 1'b0;
    lock_take_way  = req_i.way;
    lock_take_line = line_q;
    unlock         = 1'b0;
    hold_start     = 1'b0;

    case (state_q)
      SEQ_IDLE: begin
        if (new_op) begin
          capture        = 1'b1;
          illegal_d      = !new_legal;
          answer_d       = '0;
          status_d       = STATUS_DONE;
          lock_take_line = new_line;
          if ((req_i.op == ST_OP_LR) || (req_i.op == ST_OP_SC)) begin
            res_valid_d = 1'b0;
          end
          if (new_needs_line && req_i.pending) begin
            state_d = SEQ_LINE;
            unlock  = 1'b1;
          end else if (new_needs_line && req_i.held && !new_legal) begin
            state_d  = SEQ_RESP;
            status_d = STATUS_ERROR;
            unlock   = 1'b1;
          end else if (new_needs_line && req_i.held) begin
            lock_take = 1'b1;
            if (req_i.op == ST_OP_CBO_ZERO) begin
              state_d = SEQ_ENCODE;
              new_d   = '0;
            end else begin
              state_d = SEQ_REQ;
              pass_d  = PASS_READ;
            end
          end else if ((req_i.op == ST_OP_SC) && !new_legal) begin
            state_d  = SEQ_RESP;
            status_d = STATUS_ERROR;
            unlock   = 1'b1;
          end else if ((req_i.op == ST_OP_SC) && sc_success) begin
            lock_take = 1'b1;
            state_d   = SEQ_REQ;
            pass_d    = PASS_READ;
          end else if (req_i.op == ST_OP_SC) begin
            state_d  = SEQ_RESP;
            answer_d = word_t'(1);
            unlock   = 1'b1;
          end else if (new_is_cbo) begin
            state_d = SEQ_HOLD;
            pass_d  = PASS_CBO;
            unlock  = 1'b1;
          end else begin
            state_d  = SEQ_RESP;
            status_d = STATUS_RETRY;
            unlock   = 1'b1;
          end
        end
      end

      SEQ_LINE: begin
        if (fill_grant) begin
          lock_take     = 1'b1;
          lock_take_way = fill_way;
        end
        if ((done_take && (st_done_i.status == STATUS_DONE)) || (line_report && req_i.held)) begin
          if (line_report) begin
            lock_take = 1'b1;
          end
          if (illegal_q) begin
            state_d  = SEQ_RESP;
            status_d = STATUS_ERROR;
            unlock   = 1'b1;
          end else if (op_q == ST_OP_CBO_ZERO) begin
            state_d = SEQ_ENCODE;
            new_d   = '0;
          end else begin
            state_d = SEQ_REQ;
            pass_d  = PASS_READ;
          end
        end else if (done_take) begin
          state_d  = SEQ_RESP;
          status_d = STATUS_ERROR;
          unlock   = 1'b1;
        end else if (line_report && req_i.failed) begin
          state_d = SEQ_IDLE;
          unlock  = 1'b1;
        end
        // A lock taken in the cycle that ends the op would outlive its answer
        if (unlock) begin
          lock_take = 1'b0;
        end
      end

      SEQ_REQ: begin
        raw_valid_d = 1'b0;
        if (m_ready_i) begin
          state_d = SEQ_S3;
        end
      end

      SEQ_S3: begin
        if (s3_mine) begin
          pass_ok_d   = pass_fine;
          status_d    = STATUS_RETRY;
          slot_seen_d = wb_release_i.valid;
          state_d     = pass_replay ? SEQ_SLOT : SEQ_DONE;
          if (clean_d.valid) begin
            lock_take     = 1'b1;
            lock_take_way = m_s3_i.hit_way;
          end
        end
      end

      // A read sent before the hold took effect would install the line after our pass
      SEQ_HOLD: begin
        if (!cmo_busy_i) begin
          state_d = SEQ_REQ;
        end
      end

      SEQ_SLOT: begin
        if (slot_seen_q) begin
          state_d = SEQ_REQ;
        end
      end

      SEQ_DONE: begin
        if (rd_i.valid) begin
          raw_valid_d = 1'b1;
        end
        if (done_mine) begin
          if (!pass_ok_q) begin
            state_d = SEQ_RESP;
            unlock  = 1'b1;
          end else if (pass_q == PASS_READ) begin
            state_d = SEQ_DECODE;
          end else if (pass_q == PASS_WRITE) begin
            state_d  = SEQ_RESP;
            status_d = STATUS_DONE;
            unlock   = 1'b1;
          end else begin
            state_d = SEQ_DRAIN;
          end
        end
      end

      SEQ_DECODE: begin
        answer_d = old_value;
        if (raw_ue || !raw_valid_q) begin
          state_d  = SEQ_RESP;
          status_d = STATUS_ERROR;
          unlock   = 1'b1;
        end else if (op_q == ST_OP_LR) begin
          state_d     = SEQ_RESP;
          status_d    = STATUS_DONE;
          res_valid_d = 1'b1;
          res_line_d  = line_q;
          hold_start  = 1'b1;
        end else begin
          state_d = SEQ_ALU;
        end
      end

      SEQ_ALU: begin
        new_d   = alu_result;
        state_d = SEQ_ENCODE;
      end

      SEQ_ENCODE: begin
        state_d = SEQ_REQ;
        pass_d  = PASS_WRITE;
      end

      SEQ_DRAIN: begin
        if (!wb_hit_i) begin
          state_d = SEQ_CMO;
          unlock  = 1'b1;
        end
      end

      SEQ_CMO: begin
        if (cmo_ready_i) begin
          state_d = SEQ_ACK;
        end
      end

      SEQ_ACK: begin
        if (cmo_ack_i.valid) begin
          state_d  = SEQ_RESP;
          status_d = cmo_ack_i.error ? STATUS_ERROR : STATUS_DONE;
        end
      end

      SEQ_RESP: begin
        if (resp_ready_i) begin
          state_d = SEQ_IDLE;
        end
      end

      default: begin
        state_d = SEQ_IDLE;
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Lock and LR hold-off
  // ---------------------------------------------------------------------------

  // The hold-off counts from the cycle the LR is answered. A new op ends it early, and
  // so does a release of the line.
  always_comb begin
    lock_valid_d = lock_valid_q;
    lock_snoop_d = lock_snoop_q;
    lock_line_d  = lock_line_q;
    lock_way_d   = lock_way_q;
    hold_d       = hold_q;
    holdoff_d    = holdoff_q;

    if (hold_q) begin
      holdoff_d = holdoff_q - HOLDOFF_W'(1);
      if ((holdoff_q == HOLDOFF_W'(1)) || rel_lock) begin
        lock_valid_d = 1'b0;
        hold_d       = 1'b0;
      end
    end

    if (unlock) begin
      lock_valid_d = 1'b0;
      hold_d       = 1'b0;
    end

    if (lock_take) begin
      lock_valid_d = 1'b1;
      lock_snoop_d = !clean_d.valid;
      lock_line_d  = lock_take_line;
      lock_way_d   = lock_take_way;
      hold_d       = 1'b0;
    end

    if (hold_start) begin
      hold_d       = cfg_i.lr_holdoff != '0;
      holdoff_d    = cfg_i.lr_holdoff;
      lock_valid_d = cfg_i.lr_holdoff != '0;
    end
  end

  assign lock_o.valid = lock_valid_q && lock_snoop_q;
  assign lock_o.line  = lock_line_q;

  always_comb begin
    busy_ways_o = '0;
    if (lock_valid_q && (m_s3_i.set == set_of_line(lock_line_q))) begin
      busy_ways_o = way_mask_t'(1) << lock_way_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  assign busy_o = state_q != SEQ_IDLE;

  always_comb begin
    m_req_o       = '0;
    m_req_o.valid = state_q == SEQ_REQ;
    m_req_o.kind  = MOP_CBO;
    m_req_o.line  = line_q;
  end

  always_comb begin
    resp_o        = '0;
    resp_o.valid  = state_q == SEQ_RESP;
    resp_o.port   = port_q;
    resp_o.tag    = tag_q;
    resp_o.status = status_q;
    resp_o.data   = answer_q;
  end

  always_comb begin
    cmo_req_o       = '0;
    cmo_req_o.valid = state_q == SEQ_CMO;
    cmo_req_o.op    = cmo_op(op_q);
    cmo_req_o.line  = line_q;
  end

  assign cmo_hold_o.valid = (state_q != SEQ_IDLE) && (state_q != SEQ_RESP) &&
      ((op_q == ST_OP_CBO_CLEAN) || (op_q == ST_OP_CBO_FLUSH) || (op_q == ST_OP_CBO_INVAL));
  assign cmo_hold_o.line = line_q;

  assign cmo_line_o.valid = cmo_hold_o.valid && (state_q inside {SEQ_DRAIN, SEQ_CMO, SEQ_ACK});
  assign cmo_line_o.line = line_q;

  assign wb_line_o = line_q;
  assign wb_clean_o = clean_q;

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= SEQ_IDLE;
      pass_q       <= PASS_READ;
      op_q         <= ST_OP_AMO;
      amo_q        <= AMO_SWAP;
      port_q       <= '0;
      tag_q        <= '0;
      paddr_q      <= '0;
      mask_q       <= '0;
      illegal_q    <= 1'b0;
      pass_ok_q    <= 1'b0;
      slot_seen_q  <= 1'b0;
      status_q     <= STATUS_DONE;
      raw_valid_q  <= 1'b0;
      lock_valid_q <= 1'b0;
      lock_snoop_q <= 1'b0;
      lock_line_q  <= '0;
      lock_way_q   <= '0;
      hold_q       <= 1'b0;
      holdoff_q    <= '0;
      res_valid_q  <= 1'b0;
      res_line_q   <= '0;
      clean_q      <= '0;
      repaired_q   <= 1'b0;
    end else begin
      state_q      <= state_d;
      pass_q       <= pass_d;
      illegal_q    <= illegal_d;
      pass_ok_q    <= pass_ok_d;
      slot_seen_q  <= slot_seen_d;
      status_q     <= status_d;
      raw_valid_q  <= raw_valid_d;
      lock_valid_q <= lock_valid_d;
      lock_snoop_q <= lock_snoop_d;
      lock_line_q  <= lock_line_d;
      lock_way_q   <= lock_way_d;
      hold_q       <= hold_d;
      holdoff_q    <= holdoff_d;
      res_valid_q  <= res_valid_d;
      res_line_q   <= res_line_d;
      clean_q      <= clean_d;
      repaired_q   <= repaired_d;
      if (capture) begin
        op_q    <= req_i.op;
        amo_q   <= req_i.amo;
        port_q  <= req_i.port;
        tag_q   <= req_i.tag;
        paddr_q <= req_i.paddr;
        mask_q  <= req_i.mask;
      end
    end
  end

  // Answer and new word, not reset
  always_ff @(posedge clk_i) begin
    answer_q <= answer_d;
    new_q    <= new_d;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  // Lock bound of the interface specification, the LR hold-off aside
  localparam int unsigned LOCK_LIMIT = 128;

  int unsigned lock_age_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_age_q <= 0;
    end else if (lock_o.valid && !hold_q) begin
      lock_age_q <= lock_age_q + 1;
    end else begin
      lock_age_q <= 0;
    end
  end

  `MDL_ASSERT(lock_bounded, lock_age_q <= LOCK_LIMIT)
  `MDL_ASSERT_HANDSHAKE(m_req_held, m_req_o.valid, m_ready_i, m_req_o)
  `MDL_ASSERT_HANDSHAKE(resp_held, resp_o.valid, resp_ready_i, resp_o)
  `MDL_ASSERT_HANDSHAKE(cmo_req_held, cmo_req_o.valid, cmo_ready_i, cmo_req_o)
  `MDL_ASSERT(new_op_when_idle, new_op |-> state_q == SEQ_IDLE)
  `MDL_ASSERT(new_op_is_atomic, new_op |-> !((req_i.op == ST_OP_STORE) || (req_i.op == ST_OP_RFO)))
  `MDL_ASSERT(new_op_has_line, new_op && new_needs_line |-> req_i.held != req_i.pending)
  `MDL_ASSERT(new_op_not_failed, new_op |-> !req_i.failed)
  // A retry-queue entry that failed parity is reported as a failed line request
  // whatever it held, and is ignored unless we wait for our line
  `MDL_ASSERT(report_while_waiting, line_report && !req_i.failed |-> state_q == SEQ_LINE)
  `MDL_ASSERT(report_one_outcome, line_report |-> $onehot({req_i.held, req_i.pending, req_i.failed}
                                                             ))
  `MDL_ASSERT(pass_expected, s3_mine |-> state_q == SEQ_S3)
  `MDL_ASSERT(done_expected, done_mine |-> state_q == SEQ_DONE)
  `MDL_ASSERT(read_expected, rd_i.valid |-> (state_q == SEQ_DONE) && (pass_q == PASS_READ))
  `MDL_ASSERT(read_before_done,
              done_mine && pass_ok_q && (pass_q == PASS_READ) |-> raw_valid_q || rd_i.valid)
  `MDL_ASSERT(cmo_ack_expected, cmo_ack_i.valid |-> state_q == SEQ_ACK)
  `MDL_ASSERT(cbo_pass_after_reads, m_req_o.valid && (pass_q == PASS_CBO) |-> cmo_hold_o.valid)
  `MDL_ASSERT(cmo_under_hold, cmo_req_o.valid |-> cmo_hold_o.valid)
  `MDL_ASSERT(no_lock_after_failure,
              resp_o.valid && (resp_o.status != STATUS_DONE) |-> !lock_valid_q)
  `MDL_ASSERT(line_granted_before_done,
              done_take && (st_done_i.status == STATUS_DONE) |-> lock_valid_q || fill_grant)
  `MDL_ASSERT(locked_way_found,
              s3_mine && (pass_q != PASS_CBO) && hit_writable |-> m_s3_i.hit_way == lock_way_q)
  `MDL_ASSERT_KNOWN(busy_known, busy_o)
  `MDL_ASSERT_KNOWN(lock_known, lock_o.valid)
`endif

endmodule
