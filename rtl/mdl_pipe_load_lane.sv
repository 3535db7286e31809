// One load lane of the pipeline, S0 to S5.
// S0 picks a merged-load return, the replay queue, the core port, the retry
// queue or the prefetch queue, in that order. We translate in S0/S1, read tags
// in S1, compare in S2, read the bank in S3 and answer from S4. A word with a
// single-bit error is corrected in S5 and answered one cycle late, in the slot
// of the next op, which replays. Prefetches look up like loads, skip the TLB
// and the bank, and are never answered.
module mdl_pipe_load_lane
  import mdl_pkg::*;
  import mdl_pipe_pkg::*;
  import mdl_pf_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter int unsigned NUM_SETS = NUM_SETS_DEF,
    parameter int unsigned PORT     = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // Core port
    input  logic     req_valid_i,
    output logic     req_ready_o,
    input  ld_req_t  req_i,
    output logic     resp_valid_o,
    output ld_resp_t resp_o,
    output ret_done_t ret_done_o,

    // TLB
    output logic      tlb_req_valid_o,
    output tlb_req_t  tlb_req_o,
    input  tlb_resp_t tlb_resp_i,

    // Internal sources
    input  fill_ret_t fill_ret_i,
    input  logic      rq_valid_i,
    input  mem_op_t   rq_op_i,
    input  logic      rq_error_i,
    output logic      rq_ready_o,
    input  logic      pf_valid_i,
    input  mem_op_t   pf_op_i,
    output logic      pf_ready_o,
    input  logic      pf_force_i,

    // Tags
    output set_t                      tag_rd_set_o,
    input  tag_entry_t [NUM_WAYS-1:0] tag_rd_ways_i,
    input  tag_wr_t    [         1:0] tag_wr_i,
    input  set_t       [         1:0] tag_wr_next_set_i,

    // Banks
    output bank_rd_req_t                 rd_req_o,
    input  logic                         rd_gnt_i,
    output bank_acc_t                    rd_acc_o,
    input  code_t        [NUM_BANKS-1:0] bank_rdata_i,

    // Store forwarding
    input st_slot_t  [NUM_ST_PORTS-1:0] st_s4_i,
    input st_write_t [NUM_ST_PORTS-1:0] st_s5_i,

    // Misses
    input  line_event_t [    FB_ENTRIES-1:0] fill_busy_i,
    output line_event_t                      s2_line_o,
    output miss_cand_t                       miss_cand_o,
    input  logic                             miss_gnt_i,
    input  logic        [        PORT_W-1:0] miss_port_i,
    input  miss_rsp_t   [NUM_MISS_PORTS-1:0] miss_rsp_i,

    // Results
    output lane_hit_t     lane_hit_o,
    output logic          rq_hit_o,
    output logic          hit_evt_o,
    output logic          miss_evt_o,
    output pf_train_t     train_o,
    output ras_data_evt_t data_evt_o,
    output ras_par_evt_t  par_evt_o
);

  `include "mdl_assert.svh"

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);
  localparam logic [LANE_W-1:0] LANE = LANE_W'(PORT);

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic set_t set_of(paddr_t addr);
    return addr[LINE_OFF_W+:SET_W] & SET_MASK;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic row_t row_of(way_t way, set_t set);
    return row_t'(way) * row_t'(NUM_SETS) + row_t'(set);
  endfunction

  function automatic logic tag_write_hits(tag_wr_t [1:0] writes, set_t set);
    return (writes[0].valid && (writes[0].set == set)) || (writes[1].valid && (writes[1].set == set));
  endfunction

  function automatic logic tag_write_hits_way(tag_wr_t [1:0] writes, set_t set, way_t way);
    return (writes[0].valid && (writes[0].set == set) && (writes[0].way == way)) ||
        (writes[1].valid && (writes[1].set == set) && (writes[1].way == way));
  endfunction

  function automatic way_mask_t tag_write_ways(tag_wr_t [1:0] writes, set_t set);
    way_mask_t ways;
    ways = '0;
    for (int port = 0; port < 2; port++) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        if (writes[port].valid && (writes[port].set == set) && (writes[port].way == way_t'(way)))
        begin
          ways[way] = 1'b1;
        end
      end
    end
    return ways;
  endfunction

  // Tag writes of this cycle on the set, from the set compares registered a cycle ahead
  function automatic logic early_write_hits(tag_wr_t [1:0] writes, logic [1:0] on_set);
    return (writes[0].valid && on_set[0]) || (writes[1].valid && on_set[1]);
  endfunction

  function automatic logic early_write_hits_way(tag_wr_t [1:0] writes, logic [1:0] on_set,
                                                way_t way);
    return (writes[0].valid && on_set[0] && (writes[0].way == way)) ||
        (writes[1].valid && on_set[1] && (writes[1].way == way));
  endfunction

  function automatic logic fill_busy_hits(line_event_t [FB_ENTRIES-1:0] busy, line_t line);
    logic found;
    found = 1'b0;
    for (int slot = 0; slot < FB_ENTRIES; slot++) begin
      found = found || (busy[slot].valid && (busy[slot].line == line));
    end
    return found;
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic is_prefetch(lane_op_t op);
    return op.op.kind == OP_PREFETCH;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // A replayed op keeps the answer it already has, such as a TLB fault, because
  // it comes back translated and does not ask the TLB again. A merged-load return
  // keeps its fill-buffer slot, which counts its answer.
  typedef struct packed {
    lane_op_t op;
    status_e  status;
    fb_idx_t  fill_slot;
  } replay_t;

  typedef struct packed {
    logic     valid;
    lane_op_t op;
    status_e  status;
    fb_idx_t  fill_slot;
  } s1_t;

  typedef struct packed {
    logic                      valid;
    lane_op_t                  op;
    status_e                   status;
    fb_idx_t                   fill_slot;
    logic                      granted;
    logic                      tag_written;
    way_mask_t                 written_ways;
    tag_entry_t [NUM_WAYS-1:0] ways;
  } s2_t;

  typedef struct packed {
    logic       valid;
    lane_op_t   op;
    status_e    status;
    fb_idx_t    fill_slot;
    logic       read;
    logic       hit;
    way_t       hit_way;
    logic       hit_prefetch;
    logic       hit_dirty;
    row_t       row;
    logic       tag_written;
    logic [1:0] write_on_set;
    logic       fill_busy;
  } s3_t;

  typedef struct packed {
    logic                    valid;
    lane_op_t                op;
    status_e                 status;
    fb_idx_t                 fill_slot;
    way_t                    hit_way;
    logic                    hit_prefetch;
    logic                    hit_dirty;
    code_t                   code;
    logic [NUM_ST_PORTS-1:0] forward;
    logic                    miss_sent;
    logic [PORT_W-1:0]       miss_port;
  } s4_t;

  // A corrected word waiting in S5
  typedef struct packed {
    logic     valid;
    lane_op_t op;
    way_t     hit_way;
    code_t    code;
  } held_t;

  s1_t s1_q, s1_d;
  s2_t s2_q, s2_d;
  s3_t s3_q, s3_d;
  s4_t s4_q, s4_d;
  held_t held_q, held_d;
  logic resp_valid_q, resp_valid_d;
  ld_resp_t resp_q, resp_d;
  ret_done_t ret_done_d;
  ras_data_evt_t data_evt_q, data_evt_d;
  ras_par_evt_t par_evt_q, par_evt_d;
  logic                             active_q;
  logic                             rq_wait_q;

  // ---------------------------------------------------------------------------
  // Replay queue and occupancy
  // ---------------------------------------------------------------------------

  // Push ports: replays from S1 to S4
  logic     [REPLAY_PUSH_PORTS-1:0] push_valid;
  replay_t  [REPLAY_PUSH_PORTS-1:0] push_op;
  logic                             head_valid;
  logic                             head_pop;
  replay_t                          head_op;
  logic     [   REPLAY_COUNT_W-1:0] queue_count;
  logic     [   REPLAY_COUNT_W+1:0] occupancy;

  mdl_pipe_replay_q #(
      .WIDTH     ($bits(replay_t)),
      .DEPTH     (REPLAY_DEPTH),
      .PUSH_PORTS(REPLAY_PUSH_PORTS)
  ) u_replay_q (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(push_valid),
      .push_data_i (push_op),
      .pop_valid_o (head_valid),
      .pop_ready_i (head_pop),
      .pop_data_o  (head_op),
      .count_o     (queue_count)
  );

  // Every op that could still need a queue entry is counted. A prefetch is
  // dropped instead of replaying, so it needs none.
  logic [3:0] stage_needs_room;

  assign stage_needs_room[0] = s1_q.valid && !is_prefetch(s1_q.op);
  assign stage_needs_room[1] = s2_q.valid && !is_prefetch(s2_q.op);
  assign stage_needs_room[2] = s3_q.valid && !is_prefetch(s3_q.op);
  assign stage_needs_room[3] = s4_q.valid && !is_prefetch(s4_q.op);

  assign occupancy = (REPLAY_COUNT_W + 2)'(queue_count) +
      (REPLAY_COUNT_W + 2)'(stage_needs_room[0]) + (REPLAY_COUNT_W + 2)'(stage_needs_room[1]) +
      (REPLAY_COUNT_W + 2)'(stage_needs_room[2]) + (REPLAY_COUNT_W + 2)'(stage_needs_room[3]) +
      (REPLAY_COUNT_W + 2)'(held_q.valid);

  // The port is ready only when the core request will win S0. The merged-load
  // return comes straight from a flop in the fill unit, the forced prefetch
  // slot from a flop in the prefetcher, and the retry queue yields to a
  // request the port has taken and then gets the next cycle.
  assign req_ready_o = active_q && !head_valid && !fill_ret_i.valid && !rq_wait_q &&
      !pf_force_i && (occupancy <= (REPLAY_COUNT_W + 2)'(REPLAY_DEPTH - 2));

  // ---------------------------------------------------------------------------
  // S0: source select
  // ---------------------------------------------------------------------------

  lane_op_t fill_op;
  lane_op_t rq_op;
  lane_op_t core_op;
  lane_op_t pf_op;
  lane_op_t s0_op;
  status_e  s0_status;
  fb_idx_t  s0_fill_slot;
  logic     s0_valid;
  logic     core_take;
  logic     rq_take;
  logic     pf_take;

  always_comb begin
    fill_op            = '0;
    fill_op.op.kind    = OP_LOAD;
    fill_op.op.port    = fill_ret_i.ld.port;
    fill_op.op.tag     = fill_ret_i.ld.tag;
    fill_op.op.paddr   = paddr_t'({fill_ret_i.ld.word, fill_ret_i.ld.offset});
    fill_op.op.size    = fill_ret_i.ld.size;
    fill_op.op.sign    = fill_ret_i.ld.sign;
    fill_op.op.data    = fill_ret_i.data;
    fill_op.translated = 1'b1;
    fill_op.from_fill  = 1'b1;
    fill_op.fill_error = fill_ret_i.error;

    rq_op              = '0;
    rq_op.op           = rq_op_i;
    rq_op.op.retried   = 1'b1;
    rq_op.translated   = 1'b1;
    rq_op.entry_error  = rq_error_i;

    core_op            = '0;
    core_op.op.kind    = OP_LOAD;
    core_op.op.port    = PORT_W'(PORT);
    core_op.op.tag     = req_i.tag;
    core_op.op.paddr   = paddr_t'(req_i.vaddr);
    core_op.op.size    = req_i.size;
    core_op.op.sign    = req_i.sign;

    pf_op              = '0;
    pf_op.op           = pf_op_i;
    pf_op.op.port      = PORT_W'(PORT);
    pf_op.translated   = 1'b1;
  end

  assign core_take = req_valid_i && req_ready_o;
  assign rq_ready_o = active_q && !fill_ret_i.valid && !head_valid && !core_take &&
      !pf_force_i && (occupancy <= (REPLAY_COUNT_W + 2)'(REPLAY_DEPTH - 1));
  assign head_pop = head_valid && !fill_ret_i.valid && !pf_force_i;
  assign rq_take = rq_valid_i && rq_ready_o;

  // Unforced, a prefetch takes only a slot that every other source leaves
  // empty. A forced slot yields only to a merged-load return.
  assign pf_ready_o = pf_force_i ? (active_q && !fill_ret_i.valid) :
      (active_q && !fill_ret_i.valid && !head_valid && !req_valid_i && !rq_valid_i);
  assign pf_take = pf_valid_i && pf_ready_o;

  always_comb begin
    s0_valid     = 1'b1;
    s0_status    = STATUS_DONE;
    s0_fill_slot = '0;
    if (fill_ret_i.valid) begin
      s0_op        = fill_op;
      s0_fill_slot = fill_ret_i.slot;
    end else if (pf_force_i) begin
      s0_op    = pf_op;
      s0_valid = pf_take;
    end else if (head_valid) begin
      s0_op        = head_op.op;
      s0_status    = head_op.status;
      s0_fill_slot = head_op.fill_slot;
    end else if (core_take) begin
      s0_op = core_op;
    end else if (rq_take) begin
      s0_op = rq_op;
    end else begin
      s0_op    = pf_op;
      s0_valid = pf_take;
    end
  end

  assign tlb_req_valid_o = s0_valid && !s0_op.translated;
  assign tlb_req_o.vpn   = s0_op.op.paddr[PA_W-1:PAGE_OFF_W];

  always_comb begin
    s1_d.valid     = s0_valid;
    s1_d.op        = s0_op;
    s1_d.status    = s0_status;
    s1_d.fill_slot = s0_fill_slot;
  end

  // ---------------------------------------------------------------------------
  // S1: translation, tag read, bank request
  // ---------------------------------------------------------------------------

  paddr_t  s1_paddr;
  status_e s1_status;
  logic    s1_needs_bank;
  logic    s1_replay;

  // A bad retry-queue entry is answered ERROR like a TLB fault, without a lookup
  always_comb begin
    s1_paddr  = s1_q.op.op.paddr;
    s1_status = s1_q.op.entry_error ? STATUS_ERROR : s1_q.status;
    if (!s1_q.op.translated) begin
      s1_paddr = {tlb_resp_i.ppn, s1_q.op.op.paddr[PAGE_OFF_W-1:0]};
      if (tlb_resp_i.fault) begin
        s1_status = STATUS_TLB_FAULT;
      end else if (!tlb_resp_i.hit) begin
        s1_status = STATUS_TLB_MISS;
      end
    end
  end

  assign tag_rd_set_o = set_of(s1_q.op.op.paddr);

  assign s1_needs_bank = s1_q.valid && !s1_q.op.from_fill && !is_prefetch(s1_q.op);
  assign rd_req_o.valid = s1_needs_bank;
  assign rd_req_o.bank = bank_of(s1_q.op.op.paddr);
  assign rd_req_o.aged = (s1_q.op.replays >= AGED_REPLAYS);

  assign s1_replay = s1_needs_bank && (s1_status == STATUS_DONE) && !rd_gnt_i;

  // Training. Only a core load is still untranslated in S1, which is its first
  // pass, and loads reach S1 in the order the port took them. The copy offered
  // in S2 is registered here, so a load that loses its bank trains all the same.
  logic      [PC_W-1:0] s1_pc_q;
  pf_train_t            train_q;
  pf_train_t            train_d;

  always_comb begin
    train_d       = '0;
    train_d.valid = s1_q.valid && !s1_q.op.translated && (s1_status == STATUS_DONE);
    train_d.pc    = s1_pc_q;
    train_d.paddr = s1_paddr;
  end

  always_ff @(posedge clk_i) begin
    s1_pc_q <= req_i.pc;
  end

  assign train_o = train_q;

  always_comb begin
    s2_d.valid         = s1_q.valid && !s1_replay;
    s2_d.op            = s1_q.op;
    s2_d.op.op.paddr   = s1_paddr;
    s2_d.op.translated = 1'b1;
    s2_d.status        = s1_status;
    s2_d.fill_slot     = s1_q.fill_slot;
    s2_d.granted       = rd_gnt_i;
    s2_d.tag_written   = tag_write_hits(tag_wr_i, set_of(s1_q.op.op.paddr));
    s2_d.written_ways  = tag_write_ways(tag_wr_i, set_of(s1_q.op.op.paddr));
    s2_d.ways          = tag_rd_ways_i;
  end

  // ---------------------------------------------------------------------------
  // S2: tag compare, bank read
  // ---------------------------------------------------------------------------

  tag_cmp_t s2_cmp;
  logic     s2_lookup;
  logic     s2_replay;
  logic     s2_lost;
  set_t     s2_set;

  assign s2_set = set_of(s2_q.op.op.paddr);
  assign s2_cmp = compare_tags(s2_q.ways, tag_of(s2_q.op.op.paddr));
  assign s2_lookup = s2_q.valid && !s2_q.op.from_fill && (s2_q.status == STATUS_DONE);

  // A lost way near our tag may hold the only copy of the line, so the access is
  // answered ERROR ahead of any hit. The bank read is not gated, to keep the
  // near compare off the bank enable, and its word is ignored.
  way_mask_t s2_lost_ways;

  assign s2_lost_ways = lost_near(s2_q.ways, tag_of(s2_q.op.op.paddr));
  assign s2_lost = s2_lookup && !s2_cmp.parity_error && (s2_lost_ways != '0);

  // A parity error replays until the error unit repairs the way. A hit on a way
  // whose tag is written now, or was written while this op read the tags, also
  // replays. The line's release is given in the write's cycle, and a load
  // answered after it must not return the old copy.
  logic s2_hit_written;

  always_comb begin
    s2_hit_written = tag_write_hits_way(tag_wr_i, s2_set, s2_cmp.way);
    for (int way = 0; way < NUM_WAYS; way++) begin
      if (s2_q.written_ways[way] && (s2_cmp.way == way_t'(way))) begin
        s2_hit_written = 1'b1;
      end
    end
  end

  assign s2_replay = s2_lookup && (s2_cmp.parity_error || (s2_cmp.hit && s2_hit_written));

  always_comb begin
    rd_acc_o      = '0;
    rd_acc_o.en   = s2_lookup && s2_q.granted && s2_cmp.hit;
    rd_acc_o.bank = bank_of(s2_q.op.op.paddr);
    rd_acc_o.row  = row_of(s2_cmp.way, s2_set);
  end

  always_comb begin
    s3_d.valid        = s2_q.valid && !s2_replay;
    s3_d.op           = s2_q.op;
    s3_d.status       = s2_lost ? STATUS_ERROR : s2_q.status;
    s3_d.fill_slot    = s2_q.fill_slot;
    s3_d.read         = rd_acc_o.en;
    s3_d.hit          = s2_cmp.hit;
    s3_d.hit_way      = s2_cmp.way;
    s3_d.hit_prefetch = s2_cmp.state.prefetch;
    s3_d.hit_dirty    = s2_cmp.state.dirty;
    s3_d.row          = rd_acc_o.row;
    s3_d.tag_written  = s2_q.tag_written || tag_write_hits(tag_wr_i, s2_set);
    s3_d.write_on_set = {tag_wr_next_set_i[1] == s2_set, tag_wr_next_set_i[0] == s2_set};
    s3_d.fill_busy    = fill_busy_hits(fill_busy_i, line_of(s2_q.op.op.paddr));
  end

  // Parity events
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
  // S3: bank data, miss request
  // ---------------------------------------------------------------------------

  logic s3_miss;
  logic s3_offer;
  logic s3_cancel;
  logic s3_blocked;
  logic s3_replay;

  assign s3_miss = s3_q.valid && !s3_q.op.from_fill && (s3_q.status == STATUS_DONE) && !s3_q.hit;

  // A miss whose tag read may predate an install, or whose line is being
  // installed, must not reach the MSHR file, or the line could be asked twice.
  // The busy line is taken with the S2 search, so a miss that searched in the
  // fill's S0 cycle still allocates, and its writes land just before the
  // fill's S3 search. The miss ports are given out from registered state only,
  // so a tag write of this cycle on the set cancels the miss after it has its
  // port.
  assign s3_offer   = s3_miss && !s3_q.tag_written && !s3_q.fill_busy;
  assign s3_cancel  = early_write_hits(tag_wr_i, s3_q.write_on_set);
  assign s3_blocked = !s3_offer || s3_cancel;

  always_comb begin
    miss_cand_o           = '0;
    miss_cand_o.valid     = s3_offer;
    miss_cand_o.cancel    = s3_cancel;
    miss_cand_o.demand    = !is_prefetch(s3_q.op);
    miss_cand_o.req.valid = s3_offer;
    miss_cand_o.req.lane  = LANE;
    miss_cand_o.req.op    = s3_q.op.op;
  end

  assign s3_replay = (s3_miss && (s3_blocked || !miss_gnt_i)) || (s3_q.valid &&
      !s3_q.op.from_fill && (s3_q.status == STATUS_DONE) && s3_q.hit &&
      early_write_hits_way(
      tag_wr_i, s3_q.write_on_set, s3_q.hit_way
  ));
  assign miss_evt_o = s3_offer && !s3_cancel && miss_cand_o.demand && miss_gnt_i;

  always_comb begin
    s4_d.valid        = s3_q.valid && !s3_replay;
    s4_d.op           = s3_q.op;
    s4_d.status       = s3_q.status;
    s4_d.fill_slot    = s3_q.fill_slot;
    s4_d.hit_way      = s3_q.hit_way;
    s4_d.hit_prefetch = s3_q.hit_prefetch;
    s4_d.hit_dirty    = s3_q.hit_dirty;
    s4_d.code         = bank_rdata_i[bank_of(s3_q.op.op.paddr)];
    s4_d.miss_sent    = s3_miss && !s3_replay;
    s4_d.miss_port    = miss_port_i;
    for (int port = 0; port < NUM_ST_PORTS; port++) begin
      s4_d.forward[port] = s3_q.read && st_s4_i[port].valid &&
          (st_s4_i[port].bank == bank_of(s3_q.op.op.paddr)) && (st_s4_i[port].row == s3_q.row);
    end
  end

  // ---------------------------------------------------------------------------
  // S4: syndrome, alignment, response
  // ---------------------------------------------------------------------------

  code_t     s4_code;
  logic      s4_ce;
  logic      s4_ue;
  logic      s4_poison;
  logic      s4_prefetch;
  logic      s4_read;
  logic      s4_refetch;
  miss_act_e s4_act;
  logic      s4_respond;
  status_e   s4_status;
  word_t     s4_data;
  logic      s4_hold;
  logic      s4_stolen;
  logic      s4_released;
  logic      s4_replay;
  logic      s4_hit_done;

  // The younger store wins when both wrote the word
  always_comb begin
    s4_code = s4_q.code;
    if (s4_q.forward[0] && st_s5_i[0].valid) begin
      s4_code = st_s5_i[0].code;
    end
    if (s4_q.forward[1] && st_s5_i[1].valid) begin
      s4_code = st_s5_i[1].code;
    end
  end

  // Only the syndrome is used here. The word is corrected in S5.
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

  assign s4_act = pick_miss_act(miss_rsp_i, s4_q.miss_port);

  // A load hit that read its word from the bank
  assign s4_prefetch = is_prefetch(s4_q.op);
  assign s4_read = s4_q.valid && !s4_q.op.from_fill && !s4_prefetch &&
      (s4_q.status == STATUS_DONE) && !s4_q.miss_sent;

  assign s4_released = s4_read && tag_write_hits_way(
      tag_wr_i, set_of(s4_q.op.op.paddr), s4_q.hit_way
  );

  // A raw double-bit error in a clean line is not answered. The error unit
  // invalidates the line, and the load replays until it misses and refetches.
  assign s4_refetch = s4_read && !s4_released && s4_ue && !s4_poison && !s4_q.hit_dirty;

  always_comb begin
    s4_respond = 1'b0;
    s4_hold    = 1'b0;
    s4_status  = STATUS_DONE;
    s4_data    = '0;
    if (s4_q.valid) begin
      if (s4_prefetch) begin
        s4_respond = 1'b0;
      end else if (s4_q.status != STATUS_DONE) begin
        s4_respond = 1'b1;
        s4_status  = s4_q.status;
      end else if (s4_q.op.from_fill) begin
        s4_respond = 1'b1;
        s4_status = s4_q.op.fill_error ? STATUS_ERROR : STATUS_DONE;
        s4_data = align_load(s4_q.op.op.data, s4_q.op.op.paddr[WORD_OFF_W-1:0], s4_q.op.op.size,
                             s4_q.op.op.sign);
      end else if (s4_q.miss_sent) begin
        s4_respond = (s4_act == MISS_RETRY);
        s4_status  = STATUS_RETRY;
      end else if (s4_released || s4_refetch) begin
        s4_respond = 1'b0;
      end else if (s4_ue) begin
        s4_respond = 1'b1;
        s4_status  = STATUS_ERROR;
      end else if (s4_ce) begin
        s4_hold = 1'b1;
      end else begin
        s4_respond = 1'b1;
        s4_data = align_load(s4_code[WORD_W-1:0], s4_q.op.op.paddr[WORD_OFF_W-1:0], s4_q.op.op.size,
                             s4_q.op.op.sign);
      end
    end
  end

  // A corrected word in S5 takes this cycle's response slot
  assign s4_stolen = s4_respond && held_q.valid;
  assign s4_replay = s4_stolen || s4_released || s4_refetch ||
      (s4_q.valid && s4_q.miss_sent && (s4_act == MISS_REPLAY));
  assign s4_hit_done = s4_read && !s4_stolen && !s4_released && !s4_refetch;

  always_comb begin
    lane_hit_o = '0;
    lane_hit_o.valid = s4_hit_done;
    lane_hit_o.set = set_of(s4_q.op.op.paddr);
    lane_hit_o.way = s4_q.hit_way;
    // The prefetch bit is left alone under a tag write to the same way
    lane_hit_o.clear_prefetch = s4_q.hit_prefetch &&
        !tag_write_hits_way(tag_wr_i, set_of(s4_q.op.op.paddr), s4_q.hit_way);
  end

  logic held_released;

  assign held_released = held_q.valid && tag_write_hits_way(
      tag_wr_i, set_of(held_q.op.op.paddr), held_q.hit_way
  );

  // A corrected word reports its retried hit when it is answered
  // A retried load answered ERROR near a lost way also completes here
  logic s4_lost_done;

  assign s4_lost_done = s4_q.valid && !s4_prefetch && (s4_q.status == STATUS_ERROR) && !s4_stolen;
  assign rq_hit_o = (((s4_hit_done && !s4_hold) || s4_lost_done) && s4_q.op.op.retried) ||
      (held_q.valid && !held_released && held_q.op.op.retried);
  assign hit_evt_o = s4_hit_done;

  always_comb begin
    held_d         = '0;
    held_d.valid   = s4_hold;
    held_d.op      = s4_q.op;
    held_d.hit_way = s4_q.hit_way;
    held_d.code    = s4_code;
  end

  // A word read with an error goes to the error unit with the raw code word.
  // A stolen ERROR answer reads again on its replay and reports then.
  always_comb begin
    data_evt_d       = '0;
    data_evt_d.valid = s4_read && !s4_released && !s4_stolen && (s4_ce || s4_ue);
    data_evt_d.paddr = s4_q.op.op.paddr;
    data_evt_d.way   = s4_q.hit_way;
    data_evt_d.dirty = s4_q.hit_dirty;
    data_evt_d.code  = s4_code;
  end

  assign data_evt_o = data_evt_q;

  // ---------------------------------------------------------------------------
  // S5: response and late correction
  // ---------------------------------------------------------------------------

  word_t held_word;

  /* verilator lint_off PINCONNECTEMPTY */
  mdl_secded_dec u_held_dec (
      .code_i    (held_q.code),
      .data_o    (held_word),
      .syndrome_o(),
      .ce_o      (),
      .ue_o      (),
      .poison_o  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_comb begin
    resp_valid_d = 1'b0;
    resp_d       = '0;
    ret_done_d   = '0;
    if (held_q.valid) begin
      resp_valid_d = !held_released;
      resp_d.tag = held_q.op.op.tag;
      resp_d.status = STATUS_DONE;
      resp_d.data = align_load(held_word, held_q.op.op.paddr[WORD_OFF_W-1:0], held_q.op.op.size,
                               held_q.op.op.sign);
    end else if (s4_respond) begin
      resp_valid_d     = 1'b1;
      resp_d.tag       = s4_q.op.op.tag;
      resp_d.status    = s4_status;
      resp_d.data      = s4_data;
      ret_done_d.valid = s4_q.op.from_fill;
      ret_done_d.slot  = s4_q.fill_slot;
    end
  end

  // A fill return is reported to its slot from S4, because its answer in the next cycle is
  // then certain. This lets the CompAck leave one cycle sooner and still follow the answer.
  assign resp_valid_o = resp_valid_q;
  assign resp_o       = resp_q;
  assign ret_done_o   = ret_done_d;

  // ---------------------------------------------------------------------------
  // Replays
  // ---------------------------------------------------------------------------

  // Only lost banks age a load. A load held back for another reason, such as a
  // fill in progress for its line, starts again from zero, so it never takes
  // bank slots from the line mover that would end its wait.
  function automatic replay_t replayed(lane_op_t op, status_e status, fb_idx_t fill_slot,
                                       logic lost_bank);
    replay_t result;
    result.op         = op;
    result.status     = status;
    result.fill_slot  = fill_slot;
    result.op.replays = '0;
    if (lost_bank) begin
      result.op.replays = (op.replays == '1) ? op.replays : op.replays + REPLAYS_W'(1);
    end
    return result;
  endfunction

  // A prefetch that would replay is dropped instead, because the replay queue
  // goes ahead of the core port
  always_comb begin
    push_valid = {
      held_released,
      s4_replay && !s4_prefetch,
      s3_replay && !is_prefetch(s3_q.op),
      s2_replay && !is_prefetch(s2_q.op),
      s1_replay
    };
    push_op[0] = replayed(s2_d.op, s2_d.status, s2_d.fill_slot, 1'b1);
    push_op[1] = replayed(s2_q.op, s2_q.status, s2_q.fill_slot, 1'b0);
    push_op[2] = replayed(s3_q.op, s3_q.status, s3_q.fill_slot, 1'b0);
    push_op[3] = replayed(s4_q.op, s4_q.status, s4_q.fill_slot, 1'b0);
    push_op[4] = replayed(held_q.op, STATUS_DONE, '0, 1'b0);
  end

  // ---------------------------------------------------------------------------
  // Flops
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q     <= 1'b0;
      rq_wait_q    <= 1'b0;
      s1_q         <= '0;
      s2_q         <= '0;
      s3_q         <= '0;
      s4_q         <= '0;
      held_q       <= '0;
      resp_valid_q <= 1'b0;
      resp_q       <= '0;
      data_evt_q   <= '0;
      par_evt_q    <= '0;
      train_q      <= '0;
    end else begin
      active_q     <= 1'b1;
      rq_wait_q    <= rq_valid_i && !rq_ready_o;
      s1_q         <= s1_d;
      s2_q         <= s2_d;
      s3_q         <= s3_d;
      s4_q         <= s4_d;
      held_q       <= held_d;
      resp_valid_q <= resp_valid_d;
      resp_q       <= resp_d;
      data_evt_q   <= data_evt_d;
      par_evt_q    <= par_evt_d;
      train_q      <= train_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------

`ifndef SYNTHESIS
  `MDL_ASSERT(fill_ret_own_port, fill_ret_i.valid |-> fill_ret_i.ld.port == PORT_W'(PORT))
  `MDL_ASSERT(rq_op_is_load, rq_valid_i |-> rq_op_i.kind == OP_LOAD)
  `MDL_ASSERT(no_accept_in_reset_exit, req_ready_o |-> active_q)
  `MDL_ASSERT(miss_rsp_valid, s4_q.valid && s4_q.miss_sent |-> miss_rsp_i[s4_q.miss_port].valid)
  for (genvar port = 0; port < 2; port++) begin : g_early_write
    `MDL_ASSERT(early_write_set,
                s3_q.valid && tag_wr_i[port].valid |->
                    s3_q.write_on_set[port] == (tag_wr_i[port].set == set_of(s3_q.op.op.paddr)))
  end
  `MDL_ASSERT(
      load_never_dropped,
      s4_q.valid && s4_q.miss_sent && !s4_prefetch |-> miss_rsp_i[s4_q.miss_port].act != MISS_DROPPED)
  `MDL_ASSERT(
      prefetch_never_queued,
      s4_q.valid && s4_q.miss_sent && s4_prefetch |-> !(miss_rsp_i[s4_q.miss_port].act inside {MISS_QUEUED, MISS_RETRY}))
  `MDL_ASSERT(one_s0_source, $onehot0({fill_ret_i.valid, head_pop, core_take, rq_take, pf_take}))
  `MDL_ASSERT(pf_op_is_prefetch, pf_valid_i |-> pf_op_i.kind == OP_PREFETCH)
  `MDL_ASSERT(forced_slot_not_ready, pf_force_i |-> !req_ready_o && !rq_ready_o && !head_pop)
  `MDL_ASSERT_HANDSHAKE(rq_hs, rq_valid_i, rq_ready_o, rq_op_i)
  `MDL_ASSERT(forward_single, $onehot0(s4_q.forward & {st_s5_i[1].valid, st_s5_i[0].valid}))
  `MDL_ASSERT_KNOWN(resp_valid_known, resp_valid_o)
  `MDL_ASSERT(ret_done_before_answer, ret_done_o.valid |=> resp_valid_o)
  `MDL_ASSERT(fill_ret_never_lost,
              s4_q.valid && s4_q.op.from_fill |-> (resp_valid_d && ret_done_d.valid) || s4_replay)
`endif

endmodule
