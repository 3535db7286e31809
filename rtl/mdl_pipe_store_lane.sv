// One store lane of the pipeline, S0 to S5, with S4 and S5 in mdl_pipe_store_write.
// A store that hits in E or M is written in S4 and answered DONE. A partial
// store reads its word in S2/S3 and writes the merged word only over a clean or
// poisoned one. A store that cannot be performed in its pass is answered RETRY,
// and the order logic in mdl_pipe answers every younger store RETRY with it.
// AMO, LR, SC and CBO requests take the same order and hazards as a store but
// write nothing here: we look the line up, ask for it as a store miss with no
// byte enabled where the op needs it, and hand the op to the AMO sequencer in S4.
// A STORE back from the retry queue that fails its pass waits in a one-entry repass
// register and runs again, because as the pending store miss it is never answered RETRY.
module mdl_pipe_store_lane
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

    // Core port
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  st_req_t  req_i,
    output logic     resp_valid_o,
    output st_resp_t resp_o,

    // AMO sequencer: S4 report and the answer for this port
    output amo_req_t  amo_req_o,
    input  amo_resp_t amo_resp_i,
    output logic      amo_resp_ready_o,

    // Retry queue and completion of the pending store miss
    input  logic     rq_valid_i,
    input  mem_op_t  rq_op_i,
    input  logic     rq_error_i,
    output logic     rq_ready_o,
    input  st_done_t done_i,
    output logic     done_ready_o,

    // Tags and maintenance-lane sets in S1 to S4
    output set_t                      tag_rd_set_o,
    input  tag_entry_t [NUM_WAYS-1:0] tag_rd_ways_i,
    input  tag_wr_t    [         1:0] tag_wr_i,
    input  set_t       [         1:0] tag_wr_next_set_i,
    input  logic       [         3:0] m_busy_valid_i,
    input  set_t       [         3:0] m_busy_set_i,

    // Store sets in S0 to S3, for the maintenance lane
    output logic [3:0] busy_valid_o,
    output set_t [3:0] busy_set_o,

    // Banks
    output bank_rd_req_t                 rd_req_o,
    input  logic                         rd_gnt_i,
    output bank_acc_t                    rd_acc_o,
    output bank_wr_req_t                 wr_req_o,
    input  logic                         wr_gnt_i,
    output bank_acc_t                    wr_acc_o,
    output bank_wr_req_t                 scrub_req_o,
    input  logic                         scrub_gnt_i,
    output bank_acc_t                    scrub_acc_o,
    input  code_t        [NUM_BANKS-1:0] bank_rdata_i,

    // Forwarding between the store lanes
    input  st_slot_t  [NUM_ST_PORTS-1:0] st_s4_i,
    input  st_write_t [NUM_ST_PORTS-1:0] st_s5_i,
    output st_slot_t                     st_s4_o,
    output st_write_t                    st_s5_o,

    // Misses
    input  line_event_t [    FB_ENTRIES-1:0] fill_busy_i,
    output line_event_t                      s2_line_o,
    output miss_cand_t                       miss_cand_o,
    input  logic                             miss_gnt_i,
    input  logic        [        PORT_W-1:0] miss_port_i,
    input  miss_rsp_t   [NUM_MISS_PORTS-1:0] miss_rsp_i,

    // Store order (S0 request, failures in S1 to S4, kills in S0 to S4)
    output logic       s0_store_o,
    output logic       s0_restart_o,
    output logic       s0_retried_o,
    output logic [3:0] blocker_o,
    output logic       risky_s3_o,
    output logic       risky_s4_o,
    output logic       miss_s3_o,
    output logic       miss_s4_o,
    input  logic       miss_block_i,
    input  logic [4:0] doom_i,
    output logic       retry_pending_o,
    input  logic       pause_i,
    output logic       pend_set_o,
    output logic       pend_clear_o,

    // Results
    output lane_hit_t     lane_hit_o,
    output logic          rq_hit_o,
    output logic          hit_evt_o,
    output logic          miss_evt_o,
    output ras_data_evt_t data_evt_o,
    output ras_par_evt_t  par_evt_o
);

  `include "mdl_assert.svh"

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);
  localparam logic [LANE_W-1:0] LANE = LANE_W'(NUM_LD_PORTS + PORT);

  // A failed repass waits this long, so a fill or M-lane pass on its set can finish first
  localparam int unsigned REPASS_DELAY = 8;
  localparam int unsigned REPASS_W = $clog2(REPASS_DELAY);

  typedef logic [REPASS_W-1:0] delay_t;

  // Helpers
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(paddr_t addr);
    return addr[LINE_OFF_W+:SET_W] & SET_MASK;
  endfunction

  function automatic row_t row_of(way_t way, set_t set);
    return row_t'(way) * row_t'(NUM_SETS) + row_t'(set);
  endfunction

  function automatic logic tag_write_hits(tag_wr_t [1:0] writes, set_t set);
    return (writes[0].valid && (writes[0].set == set)) || (writes[1].valid && (writes[1].set == set));
  endfunction

  // Tag writes of this cycle on the set, from the set compares registered a cycle ahead
  function automatic logic early_write_hits(tag_wr_t [1:0] writes, logic [1:0] on_set);
    return (writes[0].valid && on_set[0]) || (writes[1].valid && on_set[1]);
  endfunction

  function automatic logic fill_busy_hits(line_event_t [FB_ENTRIES-1:0] busy, line_t line);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      found = found || (busy[slot].valid && (busy[slot].line == line));
    end
    return found;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic     valid;
    lane_op_t op;
    atom_t    atom;
    logic     retry;
  } s1_t;

  typedef struct packed {
    logic                      valid;
    lane_op_t                  op;
    atom_t                     atom;
    logic                      retry;
    logic                      granted;
    logic                      tag_written;
    tag_entry_t [NUM_WAYS-1:0] ways;
  } s2_t;

  typedef struct packed {
    logic       valid;
    lane_op_t   op;
    atom_t      atom;
    logic       retry;
    logic       perform;
    logic       held;
    logic       miss_path;
    logic       lost;
    logic       read;
    logic       hit;
    way_t       hit_way;
    logic       hit_dirty;
    row_t       row;
    logic       tag_written;
    logic [1:0] write_on_set;
    logic       fill_busy;
  } s3_t;

  s1_t s1_q, s1_d;
  s2_t s2_q, s2_d;
  s3_t s3_q, s3_d;
  st_s4_t s4_d;
  ras_par_evt_t par_evt_q, par_evt_d;
  logic     active_q;
  logic     rq_wait_q;
  logic     answer_wait;

  // Repass register
  logic     repass;
  lane_op_t repass_op;
  logic     repass_valid_q;
  logic     repass_valid_d;
  delay_t   repass_wait_q;
  delay_t   repass_wait_d;
  lane_op_t repass_op_q;
  logic     repass_due;

  // ---------------------------------------------------------------------------
  // S0: source select
  // ---------------------------------------------------------------------------

  lane_op_t core_op;
  lane_op_t rq_op;
  lane_op_t s0_op;
  atom_t    core_atom;
  atom_t    rq_atom;
  atom_t    s0_atom;
  logic     s0_valid;
  logic     core_take;
  logic     rq_take;
  logic     repass_take;

  always_comb begin
    core_op            = '0;
    core_op.op.kind    = (req_i.op == ST_OP_RFO) ? OP_RFO : OP_STORE;
    core_op.op.port    = PORT_W'(PORT);
    core_op.op.tag     = req_i.tag;
    core_op.op.paddr   = req_i.paddr;
    core_op.op.size    = SIZE_D;
    core_op.op.data    = req_i.data;
    core_op.op.mask    = req_i.mask;
    core_op.translated = 1'b1;

    core_atom          = '0;
    core_atom.valid    = !((req_i.op == ST_OP_STORE) || (req_i.op == ST_OP_RFO));
    core_atom.op       = req_i.op;
    core_atom.amo      = req_i.amo;

    rq_op              = '0;
    rq_op.op           = rq_op_i;
    rq_op.op.retried   = 1'b1;
    rq_op.translated   = 1'b1;
    rq_op.entry_error  = rq_error_i;

    // While the sequencer waits for its line, the only store-lane op in the retry
    // queue is its line request, so an entry that failed parity is taken for it
    rq_atom            = '0;
    rq_atom.valid      = (rq_op_i.mask == '0) || rq_error_i;
    rq_atom.line_op    = (rq_op_i.mask == '0) || rq_error_i;
    rq_atom.op         = ST_OP_STORE;
  end

  // The retry queue yields to a store the port has already taken, and the port
  // then pauses for a cycle, since its ready must come from flops. A due repass
  // goes first and closes the port in its cycle.
  assign repass_due = repass_valid_q && (repass_wait_q == '0);
  assign req_ready_o = active_q && !rq_wait_q && !answer_wait && !pause_i && !repass_due;
  assign core_take = req_valid_i && req_ready_o;
  assign repass_take = active_q && repass_due;

  assign rq_ready_o = active_q && !core_take && !repass_take;

  assign rq_take = rq_valid_i && rq_ready_o;
  assign s0_valid = repass_take || rq_take || core_take;

  always_comb begin
    s0_op   = core_op;
    s0_atom = core_atom;
    if (repass_take) begin
      s0_op   = repass_op_q;
      s0_atom = '0;
    end else if (rq_take) begin
      s0_op   = rq_op;
      s0_atom = rq_atom;
    end
  end

  assign s0_store_o   = s0_valid && is_store(s0_op);
  assign s0_restart_o = core_take && req_i.restart;
  assign s0_retried_o = repass_take || rq_take;


  // Stores already killed and not yet answered
  logic retry_pending_s4;

  assign retry_pending_o = (s1_q.valid && is_store(
      s1_q.op
  ) && s1_q.retry) || (s2_q.valid && is_store(
      s2_q.op
  ) && s2_q.retry) || (s3_q.valid && is_store(
      s3_q.op
  ) && s3_q.retry) || retry_pending_s4;

  always_comb begin
    s1_d.valid = s0_valid;
    s1_d.op    = s0_op;
    s1_d.atom  = s0_atom;
    s1_d.retry = is_store(s0_op) && doom_i[0];
  end

  // ---------------------------------------------------------------------------
  // S1: tag read, read slot, maintenance-lane exclusion
  // ---------------------------------------------------------------------------

  logic s1_live;
  logic s1_m_conflict;
  logic s1_fail;
  set_t s1_set;

  assign s1_set       = set_of(s1_q.op.op.paddr);
  assign tag_rd_set_o = s1_set;
  assign s1_live      = s1_q.valid && is_store(s1_q.op) && !s1_q.retry && !s1_q.op.entry_error;

  always_comb begin
    s1_m_conflict = 1'b0;
    for (int stage = 0; stage < 4; stage++) begin
      s1_m_conflict = s1_m_conflict || (m_busy_valid_i[stage] && (m_busy_set_i[stage] == s1_set));
    end
  end

  assign rd_req_o.valid = s1_live && !s1_q.atom.valid && is_partial(s1_q.op);
  assign rd_req_o.bank = bank_of(s1_q.op.op.paddr);
  assign rd_req_o.aged = 1'b0;

  assign s1_fail = s1_live && (s1_m_conflict || (rd_req_o.valid && !rd_gnt_i));

  always_comb begin
    s2_d.valid       = s1_q.valid;
    s2_d.op          = s1_q.op;
    s2_d.atom        = s1_q.atom;
    s2_d.retry       = s1_q.retry || (is_store(s1_q.op) && (s1_fail || doom_i[1]));
    s2_d.granted     = rd_gnt_i;
    s2_d.tag_written = tag_write_hits(tag_wr_i, s1_set);
    s2_d.ways        = tag_rd_ways_i;
  end

  // ---------------------------------------------------------------------------
  // S2: tag compare, partial read
  // ---------------------------------------------------------------------------

  tag_cmp_t  s2_cmp;
  logic      s2_live;
  logic      s2_lookup;
  logic      s2_writable;
  way_mask_t s2_lost_ways;
  logic      s2_lost;
  logic      s2_fail;
  logic      s2_miss_path;
  logic      s2_rfo_miss;
  logic      s2_atom;
  logic      s2_wants_line;
  set_t      s2_set;

  // A store near a lost way is answered ERROR and neither written nor sent,
  // and an RFO there is dropped
  assign s2_set = set_of(s2_q.op.op.paddr);
  assign s2_cmp = compare_tags(s2_q.ways, tag_of(s2_q.op.op.paddr));
  assign s2_live = s2_q.valid && is_store(s2_q.op) && !s2_q.retry && !s2_q.op.entry_error;
  assign s2_lookup = s2_live || (s2_q.valid && is_rfo(s2_q.op));
  assign s2_writable = s2_cmp.hit && s2_cmp.state.writable;
  assign s2_lost_ways = lost_near(s2_q.ways, tag_of(s2_q.op.op.paddr));
  assign s2_lost = !s2_cmp.parity_error && (s2_lost_ways != '0);
  assign s2_fail = s2_live && s2_cmp.parity_error;
  assign s2_atom = s2_live && s2_q.atom.valid;
  assign s2_wants_line = !s2_q.atom.valid || needs_line(s2_q.atom);
  assign s2_miss_path = s2_live && !s2_cmp.parity_error && !s2_lost && !s2_writable &&
      s2_wants_line;
  assign s2_rfo_miss = s2_lookup && !s2_live && !s2_cmp.parity_error && !s2_lost && !s2_writable;

  always_comb begin
    rd_acc_o = '0;
    rd_acc_o.en = s2_live && !s2_q.atom.valid && !s2_cmp.parity_error && s2_writable &&
        is_partial(s2_q.op) && s2_q.granted;
    rd_acc_o.bank = bank_of(s2_q.op.op.paddr);
    rd_acc_o.row = row_of(s2_cmp.way, s2_set);
  end

  always_comb begin
    s3_d.valid = s2_q.valid;
    s3_d.op = s2_q.op;
    s3_d.atom = s2_q.atom;
    s3_d.retry = s2_q.retry || (is_store(s2_q.op) && (s2_fail || doom_i[2]));
    s3_d.perform = s2_live && !s2_q.atom.valid && !s2_cmp.parity_error && !s2_lost && s2_writable;
    s3_d.held = s2_atom && !s2_cmp.parity_error && !s2_lost && s2_writable;
    s3_d.miss_path = s2_miss_path || s2_rfo_miss;
    s3_d.lost = s2_live && s2_lost;
    s3_d.read = rd_acc_o.en;
    s3_d.hit = s2_cmp.hit;
    s3_d.hit_way = s2_cmp.way;
    s3_d.hit_dirty = s2_cmp.state.dirty;
    s3_d.row = rd_acc_o.row;
    s3_d.tag_written = s2_q.tag_written || tag_write_hits(tag_wr_i, s2_set);
    s3_d.write_on_set = {tag_wr_next_set_i[1] == s2_set, tag_wr_next_set_i[0] == s2_set};
    s3_d.fill_busy = fill_busy_hits(fill_busy_i, line_of(s2_q.op.op.paddr));
  end

  always_comb begin
    par_evt_d           = '0;
    par_evt_d.valid     = s2_lookup && s2_cmp.parity_error;
    par_evt_d.set       = s2_set;
    par_evt_d.tag_bad   = tag_parity_bad(s2_q.ways);
    par_evt_d.state_bad = state_parity_bad(s2_q.ways);
  end

  assign par_evt_o = par_evt_q;

  // Line searched by the MSHR file, the link and the write-back buffer for a miss in S3
  always_comb begin
    s2_line_o       = '0;
    s2_line_o.valid = s2_q.valid;
    s2_line_o.line  = line_of(s2_q.op.op.paddr);
  end

  // ---------------------------------------------------------------------------
  // S3: write slot, miss request, forwarding match
  // ---------------------------------------------------------------------------

  logic s3_live;
  logic s3_cancel;
  logic s3_blocked;
  logic s3_want;
  logic s3_offer;
  logic s3_fail;

  assign s3_live = s3_q.valid && is_store(s3_q.op) && !s3_q.retry && !s3_q.op.entry_error;

  assign wr_req_o.valid = s3_live && s3_q.perform;
  assign wr_req_o.bank = bank_of(s3_q.op.op.paddr);

  // A store miss also waits for every older store that may still fail, because
  // once sent it cannot be answered RETRY. The miss port is given from
  // registered state, so this hold and a tag write of this cycle on the set
  // cancel the miss after it has its port.
  assign s3_cancel = early_write_hits(tag_wr_i, s3_q.write_on_set) || (is_store(s3_q.op)
                                                                        && miss_block_i);
  assign s3_blocked = s3_q.tag_written || s3_q.fill_busy || s3_cancel;

  assign s3_want = s3_q.valid && s3_q.miss_path && (s3_live || is_rfo(s3_q.op))
                && !s3_q.tag_written && !s3_q.fill_busy;
  assign s3_offer = s3_want && !s3_cancel;

  always_comb begin
    miss_cand_o                 = '0;
    miss_cand_o.valid           = s3_want;
    miss_cand_o.cancel          = s3_cancel;
    miss_cand_o.demand          = is_store(s3_q.op);
    miss_cand_o.req.valid       = s3_want;
    miss_cand_o.req.lane        = LANE;
    miss_cand_o.req.write       = 1'b1;
    miss_cand_o.req.upgrade     = s3_q.hit;
    miss_cand_o.req.upgrade_way = s3_q.hit_way;
    miss_cand_o.req.op          = s3_q.op.op;
    if (s3_q.atom.valid) begin
      miss_cand_o.req.op.mask = '0;
    end
  end

  assign s3_fail = s3_live && ((s3_q.perform && !wr_gnt_i) ||
                               (s3_q.miss_path && (s3_blocked || !miss_gnt_i)));
  assign miss_evt_o = s3_offer && miss_gnt_i && is_store(s3_q.op) && !s3_q.atom.valid;

  always_comb begin
    s4_d.valid     = s3_q.valid;
    s4_d.op        = s3_q.op;
    s4_d.atom      = s3_q.atom;
    s4_d.retry     = s3_q.retry || (is_store(s3_q.op) && (s3_fail || doom_i[3]));
    s4_d.perform   = s3_q.perform;
    s4_d.held      = s3_q.held;
    s4_d.written   = s3_q.perform && wr_gnt_i;
    s4_d.miss_sent = s3_offer && miss_gnt_i;
    s4_d.miss_port = miss_port_i;
    s4_d.lost      = s3_q.lost;
    s4_d.hit_way   = s3_q.hit_way;
    s4_d.hit_dirty = s3_q.hit_dirty;
    s4_d.row       = row_of(s3_q.hit_way, set_of(s3_q.op.op.paddr));
    s4_d.code      = bank_rdata_i[bank_of(s3_q.op.op.paddr)];
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      s4_d.forward[port] = s3_q.read && st_s4_i[port].valid &&
          (st_s4_i[port].bank == bank_of(s3_q.op.op.paddr)) && (st_s4_i[port].row == s3_q.row);
    end
  end

  // ---------------------------------------------------------------------------
  // S4 and S5
  // ---------------------------------------------------------------------------

  logic s4_blocker;

  mdl_pipe_store_write #(
      .NUM_SETS(NUM_SETS),
      .PORT    (PORT)
  ) u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s4_i            (s4_d),
      .doom_i          (doom_i[4]),
      .active_i        (active_q),
      .resp_valid_o    (resp_valid_o),
      .resp_o          (resp_o),
      .amo_req_o       (amo_req_o),
      .amo_resp_i      (amo_resp_i),
      .amo_resp_ready_o(amo_resp_ready_o),
      .done_i          (done_i),
      .done_ready_o    (done_ready_o),
      .wr_acc_o        (wr_acc_o),
      .scrub_req_o     (scrub_req_o),
      .scrub_gnt_i     (scrub_gnt_i),
      .scrub_acc_o     (scrub_acc_o),
      .st_s5_i         (st_s5_i),
      .st_s4_o         (st_s4_o),
      .st_s5_o         (st_s5_o),
      .miss_rsp_i      (miss_rsp_i),
      .blocker_o       (s4_blocker),
      .risky_o         (risky_s4_o),
      .miss_o          (miss_s4_o),
      .retry_pending_o (retry_pending_s4),
      .answer_wait_o   (answer_wait),
      .pend_set_o      (pend_set_o),
      .pend_clear_o    (pend_clear_o),
      .repass_o        (repass),
      .repass_op_o     (repass_op),
      .lane_hit_o      (lane_hit_o),
      .rq_hit_o        (rq_hit_o),
      .hit_evt_o       (hit_evt_o),
      .data_evt_o      (data_evt_o)
  );

  // ---------------------------------------------------------------------------
  // Store order
  // ---------------------------------------------------------------------------

  // An op for the sequencer kills every younger store, as a miss does
  assign blocker_o[0] = s1_fail || (s1_live && s1_q.atom.valid);
  assign blocker_o[1] = s2_fail || s2_miss_path || s2_atom;
  assign blocker_o[2] = s3_fail || (s3_live && (s3_q.miss_path || s3_q.atom.valid));
  assign blocker_o[3] = s4_blocker;

  // Older stores that may still fail after a younger miss was sent
  assign risky_s3_o = s3_live && (s3_q.miss_path || (s3_q.perform && is_partial(s3_q.op)));
  assign miss_s3_o = s3_live && s3_q.miss_path;

  // Sets a store may touch before the maintenance lane could see its write
  assign busy_valid_o[0] = s0_store_o;
  assign busy_set_o[0] = set_of(s0_op.op.paddr);
  assign busy_valid_o[1] = s1_live;
  assign busy_set_o[1] = s1_set;
  assign busy_valid_o[2] = s2_live;
  assign busy_set_o[2] = s2_set;
  assign busy_valid_o[3] = s3_live;
  assign busy_set_o[3] = set_of(s3_q.op.op.paddr);

  // ---------------------------------------------------------------------------
  // Repass of the pending store miss
  // ---------------------------------------------------------------------------

  always_comb begin
    repass_valid_d = repass_valid_q;
    repass_wait_d  = repass_wait_q;
    if (repass) begin
      repass_valid_d = 1'b1;
      repass_wait_d  = delay_t'(REPASS_DELAY - 1);
    end else if (repass_take) begin
      repass_valid_d = 1'b0;
    end else if (repass_valid_q && (repass_wait_q != '0)) begin
      repass_wait_d = repass_wait_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q       <= 1'b0;
      rq_wait_q      <= 1'b0;
      repass_valid_q <= 1'b0;
      repass_wait_q  <= '0;
      s1_q           <= '0;
      s2_q           <= '0;
      s3_q           <= '0;
      par_evt_q      <= '0;
    end else begin
      active_q       <= 1'b1;
      rq_wait_q      <= rq_valid_i && !rq_ready_o;
      repass_valid_q <= repass_valid_d;
      repass_wait_q  <= repass_wait_d;
      s1_q           <= s1_d;
      s2_q           <= s2_d;
      s3_q           <= s3_d;
      par_evt_q      <= par_evt_d;
    end
  end

  // Repass payload is not reset
  always_ff @(posedge clk_i) begin
    if (repass) begin
      repass_op_q <= repass_op;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(rq_op_is_store, rq_valid_i |-> rq_op_i.kind == OP_STORE)
  `MDL_ASSERT(rq_own_port, rq_valid_i |-> rq_op_i.port == PORT_W'(PORT))
  // Only the pending store miss repasses, so nothing else of the port is queued meanwhile
  `MDL_ASSERT(repass_alone, repass_valid_q |-> !rq_valid_i && !repass)
  `MDL_ASSERT(repass_store, repass_valid_q |-> is_store(repass_op_q) && repass_op_q.op.retried)
  `MDL_COVER(repass_taken, repass_take)
  `MDL_ASSERT(store_mask_nonzero, req_valid_i && req_i.op == ST_OP_STORE |-> req_i.mask != '0)
  for (genvar port = 0; port < 2; port++) begin : g_early_write
    `MDL_ASSERT(early_write_set,
                s3_q.valid && tag_wr_i[port].valid |->
                    s3_q.write_on_set[port] == (tag_wr_i[port].set == set_of(s3_q.op.op.paddr)))
  end
`endif

endmodule
