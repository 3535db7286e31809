// MSHR file: the entries of outstanding line misses, their merged loads and the pending store.
// Every core lane's S2 line is searched here and in the link and the write-back buffer, and the
// misses of a cycle are decided in their S3 by mdl_mshr_decide from the registered results,
// corrected by records of the previous cycle's decisions. An entry's valid, line and class are
// written at the S3/S4 edge, and its merged loads and the pending store one cycle later.
// Requests leave through mdl_mshr_issue. A freed entry is held for the oldest demand in the
// retry queue until a retried miss takes it or the hold times out.
module mdl_mshr
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter int unsigned NUM_SETS     = NUM_SETS_DEF,
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF,
    parameter int unsigned RQ_ENTRIES   = RQ_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Misses follow only the mode and the watermark
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Misses from the lanes
    input  miss_req_t [NUM_MISS_PORTS-1:0] miss_req_i,
    output miss_rsp_t [NUM_MISS_PORTS-1:0] miss_rsp_o,
    input  logic      [NUM_CORE_LANES-1:0] rq_hit_i,

    // S2 line of every core lane, its searches in the ID table and the write-back buffer, and
    // the CompAck queued in the link
    input line_event_t [NUM_CORE_LANES-1:0] lane_line_i,
    input id_search_t  [NUM_CORE_LANES-1:0] lane_id_search_i,
    input logic        [NUM_CORE_LANES-1:0] lane_wb_hit_i,
    input id_event_t                        ack_queued_i,

    // Retry queue
    output rq_push_t  [NUM_MISS_PORTS-1:0] rq_push_o,
    input  logic      [        RQ_IDX_W:0] rq_free_cnt_i,
    input  logic                           rq_waiters_i,
    output mshr_cmd_t                      entry_freed_o,

    // Maintenance lane and fill unit
    // Only the kind, line and set of the maintenance-lane operation are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  m_s3_t      m_s3_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic       m_hit_o,
    output mshr_idx_t  m_entry_o,
    output way_mask_t  busy_ways_o,
    input  mshr_idx_t  view_idx_i,
    output mshr_view_t view_o,
    output logic       view_error_o,
    input  mshr_cmd_t  fill_claim_i,
    input  mshr_cmd_t  fill_reissue_i,
    input  mshr_cmd_t  fill_retire_i,
    input  req_sent_t  beat_arrive_i,
    output pend_st_t   pend_st_o,

    // Link
    output mshr_req_t                       mshr_req_o,
    input  logic                            mshr_req_ready_i,
    input  req_sent_t                       req_sent_i,
    output id_update_t [NUM_MISS_PORTS-1:0] id_update_o,
    input  logic       [            ID_W:0] untracked_cnt_i,
    input  logic       [            ID_W:0] free_ids_i,

    // Room for a prefetch-class miss, for the prefetcher's forced slots
    output logic pf_room_o,

    output perf_evt_t      perf_o,
    output ras_entry_evt_t ras_par_o,

    // Error injection into the check of the lowest busy entry
    // The check bit is inverted once, whatever the bank and DOUBLE fields say
    /* verilator lint_off UNUSEDSIGNAL */
    input  inj_t inj_i = '0,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic inj_done_o
);

  `include "mdl_assert.svh"

  localparam int unsigned ONESHOT_ENTRIES = 4;
  localparam int unsigned ONESHOT_CNT_W = $clog2(ONESHOT_ENTRIES + 1);
  localparam int unsigned BUSY_W = $clog2(MSHR_ENTRIES + 1);

  // A reserved entry whose retried demand has not come back after this many cycles is passed
  // on to the next waiter. The injection path of the retry queue is far shorter.
  localparam int unsigned HOLD_CYCLES = 64;
  localparam int unsigned HOLD_W = $clog2(HOLD_CYCLES);

  // Entries
  mshr_view_t     [  MSHR_ENTRIES-1:0]             entry_q;
  mshr_view_t     [  MSHR_ENTRIES-1:0]             entry_d;
  logic           [  MSHR_ENTRIES-1:0]             parity_q;
  logic           [  MSHR_ENTRIES-1:0]             parity_d;
  logic           [  MSHR_ENTRIES-1:0]             reserved_q;
  logic           [  MSHR_ENTRIES-1:0]             reserved_d;
  logic           [  MSHR_ENTRIES-1:0]             notify_q;
  logic           [  MSHR_ENTRIES-1:0]             notify_d;
  logic           [  MSHR_ENTRIES-1:0][HOLD_W-1:0] hold_q;
  logic           [  MSHR_ENTRIES-1:0][HOLD_W-1:0] hold_d;
  logic           [  MSHR_ENTRIES-1:0]             errored_q;
  logic           [  MSHR_ENTRIES-1:0]             errored_d;
  logic           [  MSHR_ENTRIES-1:0]             report_q;
  logic           [  MSHR_ENTRIES-1:0]             report_d;
  line_t          [  MSHR_ENTRIES-1:0]             report_line_q;
  logic           [  MSHR_ENTRIES-1:0]             flip_q;
  logic           [  MSHR_ENTRIES-1:0]             flip_d;
  logic           [  MSHR_ENTRIES-1:0]             written_q;
  logic           [  MSHR_ENTRIES-1:0]             written_d;

  // Registered outputs
  miss_rsp_t      [NUM_MISS_PORTS-1:0]             rsp_q;
  rq_push_t       [NUM_MISS_PORTS-1:0]             push_q;
  pend_st_t                                        pend_q;
  pend_st_t                                        pend_d;
  perf_evt_t                                       perf_q;
  perf_evt_t                                       perf_d;
  ras_entry_evt_t                                  ras_par_q;
  ras_entry_evt_t                                  ras_par_d;

  localparam set_t SET_MASK = set_t'(NUM_SETS - 1);

  function automatic logic [MSHR_ENTRIES-1:0] onehot_of(logic enable, mshr_idx_t idx);
    logic [MSHR_ENTRIES-1:0] mask;
    mask = '0;
    if (enable && (32'(idx) < MSHR_ENTRIES)) begin
      mask[int'(idx)] = 1'b1;
    end
    return mask;
  endfunction

  // Only the fields of a merged load are read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic merged_ld_t merged_load(mem_op_t op);
    merged_ld_t load;
    load.port   = op.port;
    load.tag    = op.tag;
    load.word   = op.paddr[LINE_OFF_W-1:WORD_OFF_W];
    load.offset = op.paddr[WORD_OFF_W-1:0];
    load.size   = op.size;
    load.sign   = op.sign;
    return load;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry summaries
  logic  [MSHR_ENTRIES-1:0] valid;
  logic  [MSHR_ENTRIES-1:0] demand;
  logic  [MSHR_ENTRIES-1:0] unsent;
  logic  [MSHR_ENTRIES-1:0] write;
  line_t [MSHR_ENTRIES-1:0] line;
  logic  [MSHR_ENTRIES-1:0] claim_now;
  logic  [MSHR_ENTRIES-1:0] fill_pass;
  logic  [MSHR_ENTRIES-1:0] reissue_now;
  logic  [MSHR_ENTRIES-1:0] retire_now;
  logic  [MSHR_ENTRIES-1:0] arrive_now;
  logic  [MSHR_ENTRIES-1:0] issue_busy;
  logic  [MSHR_ENTRIES-1:0] no_merge;
  logic  [MSHR_ENTRIES-1:0] reclaimable;
  logic  [MSHR_ENTRIES-1:0] free_open;
  logic  [MSHR_ENTRIES-1:0] free_reserved;
  logic  [MSHR_ENTRIES-1:0] parity_calc;
  logic  [MSHR_ENTRIES-1:0] parity_bad;
  logic  [      BUSY_W-1:0] busy;
  logic  [          ID_W:0] prefetch_entries;

  always_comb begin
    claim_now        = onehot_of(fill_claim_i.valid, fill_claim_i.idx);
    reissue_now      = onehot_of(fill_reissue_i.valid, fill_reissue_i.idx);
    retire_now       = onehot_of(fill_retire_i.valid, fill_retire_i.idx);
    arrive_now       = onehot_of(beat_arrive_i.valid, beat_arrive_i.entry);
    busy             = '0;
    prefetch_entries = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      valid[idx] = entry_q[idx].valid;
      demand[idx] = entry_q[idx].demand;
      unsent[idx] = entry_q[idx].valid && (entry_q[idx].phase == PHASE_UNSENT);
      write[idx] = entry_q[idx].write;
      line[idx] = entry_q[idx].line;
      parity_calc[idx] = ^entry_q[idx];
      parity_bad[idx] = !written_q[idx] && (parity_calc[idx] != (parity_q[idx] ^ flip_q[idx]));
      no_merge[idx] = (entry_q[idx].phase == PHASE_FILL) || reissue_now[idx]
                   || retire_now[idx] || errored_q[idx];
      free_open[idx] = !valid[idx] && !reserved_q[idx] && !notify_q[idx];
      free_reserved[idx] = !valid[idx] && reserved_q[idx] && !notify_q[idx];
      busy = busy + BUSY_W'(valid[idx]);
      prefetch_entries = prefetch_entries + (ID_W + 1)'(valid[idx] && !demand[idx]);
    end
  end

  // The fill pass in S3 may claim the entry it views, so that entry stops merging now. The
  // view index comes back from the fill unit, which forms it from the search below.
  always_comb begin
    fill_pass = onehot_of(m_s3_i.valid && (m_s3_i.kind == MOP_FILL), view_idx_i);
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      fill_pass[idx] = fill_pass[idx] && (entry_q[idx].line == m_s3_i.line);
    end
  end

  // Merges of the previous cycle, written into the entries and the pending store at this edge
  logic      [NUM_MISS_PORTS-1:0]      merge_load_q;
  logic      [NUM_MISS_PORTS-1:0]      merge_store_q;
  mshr_idx_t [NUM_MISS_PORTS-1:0]      merge_entry_q;
  logic      [NUM_MISS_PORTS-1:0][2:0] merge_slot_q;
  mem_op_t   [NUM_MISS_PORTS-1:0]      merge_op_q;
  logic      [  MSHR_ENTRIES-1:0]      merge_pending;

  // Fields the decision reads, with the loads still to be written
  logic [MSHR_ENTRIES-1:0]                   entry_sent;
  logic [MSHR_ENTRIES-1:0]                   entry_waiting;
  id_t  [MSHR_ENTRIES-1:0]                   entry_id;
  logic [MSHR_ENTRIES-1:0][MERGED_CNT_W-1:0] entry_loads;

  always_comb begin
    merge_pending = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      merge_pending = merge_pending |
          onehot_of(merge_load_q[port] || merge_store_q[port], merge_entry_q[port]);
    end
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      entry_sent[idx]    = entry_q[idx].phase == PHASE_SENT;
      entry_waiting[idx] = entry_q[idx].phase inside {PHASE_SENT, PHASE_ARRIVE};
      entry_id[idx]      = entry_q[idx].id;
      entry_loads[idx]   = entry_q[idx].num_loads;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (merge_load_q[port] && (32'(merge_entry_q[port]) == idx)) begin
          entry_loads[idx] = entry_loads[idx] + 1'b1;
        end
      end
    end
  end

  // A prefetch entry can be reclaimed until its first beat arrives, but not while its header
  // is in the issue register or its entry failed its parity check. The decision leaves out the
  // entry whose first beat arrives in this cycle, and those that a demand hits, after its pick.
  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      reclaimable[idx] = valid[idx] && !demand[idx]
                      && (entry_q[idx].phase inside {PHASE_UNSENT, PHASE_SENT})
                      && !fill_pass[idx] && !issue_busy[idx] && !errored_q[idx];
    end
  end

  // Request issue
  mshr_req_t [ NUM_MISS_PORTS-1:0] oneshot_push;
  logic      [ONESHOT_ENTRIES-1:0] oneshot_cancel;
  logic      [ONESHOT_ENTRIES-1:0] oneshot_valid;
  logic      [ONESHOT_ENTRIES-1:0] oneshot_busy;
  line_t     [ONESHOT_ENTRIES-1:0] oneshot_line;
  logic      [  ONESHOT_CNT_W-1:0] oneshot_free;
  logic      [ONESHOT_ENTRIES-1:0] oneshot_pushed;
  req_sent_t                       sent;
  logic                            untracked_sent;
  logic                            l2_sent;
  logic                            d2p_sent;

  // Miss lines and the decision outputs that the records keep
  line_t     [NUM_MISS_PORTS-1:0] miss_line;
  miss_rsp_t [NUM_MISS_PORTS-1:0] decide_rsp;
  logic      [NUM_MISS_PORTS-1:0] take;
  logic      [NUM_MISS_PORTS-1:0] adopt;
  logic      [NUM_MISS_PORTS-1:0] reclaim;

  mdl_mshr_issue #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_issue (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .unsent_i           (unsent),
      .demand_i           (demand),
      .write_i            (write),
      .line_i             (line),
      .entry_busy_o       (issue_busy),
      .sent_o             (sent),
      .oneshot_push_i     (oneshot_push),
      .oneshot_cancel_i   (oneshot_cancel),
      .oneshot_valid_o    (oneshot_valid),
      .oneshot_busy_o     (oneshot_busy),
      .oneshot_line_o     (oneshot_line),
      .oneshot_free_o     (oneshot_free),
      .oneshot_pushed_o   (oneshot_pushed),
      .mshr_req_o         (mshr_req_o),
      .mshr_req_ready_i   (mshr_req_ready_i),
      .req_sent_i         (req_sent_i),
      .free_ids_i         (free_ids_i),
      .untracked_sent_o   (untracked_sent),
      .l2_sent_o          (l2_sent),
      .d2p_sent_o         (d2p_sent)
  );

  // S2 searches. Every core lane's S2 line is compared with the file, the one-shot queue, the
  // ID table and the write-back buffer, and the results are registered for the lane's S3.
  // Events that a registered input already shows are folded in here: an ID whose CompAck is
  // queued is no longer found, and a one-shot header sent now is found by its new ID.
  line_event_t [NUM_CORE_LANES-1:0]                      lane_line_q;
  logic        [NUM_CORE_LANES-1:0][   MSHR_ENTRIES-1:0] lane_entry_q;
  logic        [NUM_CORE_LANES-1:0][   MSHR_ENTRIES-1:0] lane_entry_d;
  logic        [NUM_CORE_LANES-1:0][ONESHOT_ENTRIES-1:0] lane_oneshot_q;
  logic        [NUM_CORE_LANES-1:0][ONESHOT_ENTRIES-1:0] lane_oneshot_d;
  id_search_t  [NUM_CORE_LANES-1:0]                      lane_id_q;
  id_search_t  [NUM_CORE_LANES-1:0]                      lane_id_d;
  logic        [NUM_CORE_LANES-1:0]                      lane_wb_q;
  logic        [NUM_CORE_LANES-1:0]                      lane_wb_d;

  always_comb begin
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      logic lane_valid;
      lane_valid = lane_line_i[lane].valid;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        lane_entry_d[lane][idx] = lane_valid && valid[idx] && (line[idx] == lane_line_i[lane].line);
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        lane_oneshot_d[lane][slot] = lane_valid && oneshot_valid[slot]
                                  && (oneshot_line[slot] == lane_line_i[lane].line);
      end

      lane_id_d[lane] = lane_id_search_i[lane];
      if (ack_queued_i.valid && (ack_queued_i.id == lane_id_search_i[lane].id)) begin
        lane_id_d[lane].hit = 1'b0;
      end
      if (req_sent_i.valid && (mshr_req_o.owner != OWNER_MSHR)
          && (mshr_req_o.line == lane_line_i[lane].line)) begin
        lane_id_d[lane]              = '0;
        lane_id_d[lane].hit          = 1'b1;
        lane_id_d[lane].id           = req_sent_i.id;
        lane_id_d[lane].owner        = mshr_req_o.owner;
        lane_id_d[lane].grant_unique = mshr_req_o.op == REQ_READ_UNIQUE;
      end
      lane_id_d[lane].hit = lane_id_d[lane].hit && lane_valid;
      lane_wb_d[lane]     = lane_valid && lane_wb_hit_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_line_q    <= '0;
      lane_entry_q   <= '0;
      lane_oneshot_q <= '0;
      lane_id_q      <= '0;
      lane_wb_q      <= '0;
    end else begin
      lane_line_q    <= lane_line_i;
      lane_entry_q   <= lane_entry_d;
      lane_oneshot_q <= lane_oneshot_d;
      lane_id_q      <= lane_id_d;
      lane_wb_q      <= lane_wb_d;
    end
  end

  // Records of the previous cycle's decisions. The S2 search ran before these were written,
  // so the S3 decision corrects its results with them instead of searching again: an entry
  // taken then is found by the line of the miss that took it, a hit on a reclaimed prefetch
  // becomes a hit on its now untracked ID, and a one-shot pushed then is found by its line.
  logic      [NUM_MISS_PORTS-1:0] rec_take_q;
  logic      [NUM_MISS_PORTS-1:0] rec_adopt_q;
  logic      [NUM_MISS_PORTS-1:0] rec_reclaim_q;
  mshr_idx_t [NUM_MISS_PORTS-1:0] rec_entry_q;
  line_t     [NUM_MISS_PORTS-1:0] rec_line_q;
  logic      [NUM_MISS_PORTS-1:0] rec_victim_sent_q;
  id_t       [NUM_MISS_PORTS-1:0] rec_victim_id_q;
  logic      [NUM_MISS_PORTS-1:0] rec_victim_write_q;
  logic      [NUM_MISS_PORTS-1:0] rec_take_d;
  logic      [NUM_MISS_PORTS-1:0] rec_adopt_d;
  logic      [NUM_MISS_PORTS-1:0] rec_reclaim_d;
  logic      [NUM_MISS_PORTS-1:0] rec_victim_sent_d;
  id_t       [NUM_MISS_PORTS-1:0] rec_victim_id_d;
  logic      [NUM_MISS_PORTS-1:0] rec_victim_write_d;
  logic      [ONESHOT_ENTRIES-1:0] rec_pushed_q;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rec_take_d[port]         = take[port];
      rec_adopt_d[port]        = take[port] && adopt[port];
      rec_reclaim_d[port]      = take[port] && reclaim[port];
      rec_victim_sent_d[port]  = take[port] && reclaim[port] && id_update_o[port].valid;
      rec_victim_id_d[port]    = id_update_o[port].id;
      rec_victim_write_d[port] = write[int'(decide_rsp[port].entry)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_take_q         <= '0;
      rec_adopt_q        <= '0;
      rec_reclaim_q      <= '0;
      rec_entry_q        <= '0;
      rec_line_q         <= '0;
      rec_victim_sent_q  <= '0;
      rec_victim_id_q    <= '0;
      rec_victim_write_q <= '0;
      rec_pushed_q       <= '0;
    end else begin
      rec_take_q         <= rec_take_d;
      rec_adopt_q        <= rec_adopt_d;
      rec_reclaim_q      <= rec_reclaim_d;
      rec_victim_sent_q  <= rec_victim_sent_d;
      rec_victim_id_q    <= rec_victim_id_d;
      rec_victim_write_q <= rec_victim_write_d;
      rec_pushed_q       <= oneshot_pushed;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        rec_entry_q[port] <= decide_rsp[port].entry;
        rec_line_q[port]  <= miss_line[port];
      end
    end
  end

  // IDs held outside demand entries, counting one-shots still in the queue. The link counts an
  // owner change a cycle after the decision, so last cycle's reclaims are added here and its
  // adoptions taken off.
  logic [    ID_W:0] oneshot_count;
  logic [    ID_W:0] prefetch_ids;
  logic [    ID_W:0] untracked_ids;
  logic [RQ_IDX_W:0] rq_room;

  always_comb begin
    oneshot_count = '0;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      oneshot_count = oneshot_count + (ID_W + 1)'(oneshot_valid[slot]);
    end
    untracked_ids = untracked_cnt_i + oneshot_count;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      untracked_ids = untracked_ids + (ID_W + 1)'(rec_victim_sent_q[port])
                    - (ID_W + 1)'(rec_adopt_q[port]);
    end
    prefetch_ids = untracked_ids + prefetch_entries;

    // The retry queue's count does not yet hold the pushes of the previous decision
    rq_room = rq_free_cnt_i;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rq_room = rq_room - (RQ_IDX_W + 1)'(push_q[port].valid);
    end
  end

  // S3 results of each lane, corrected by the records
  logic       [  MSHR_ENTRIES-1:0]                      rewritten;
  logic       [NUM_CORE_LANES-1:0][   MSHR_ENTRIES-1:0] lane_entry_hit;
  logic       [NUM_CORE_LANES-1:0][ONESHOT_ENTRIES-1:0] lane_oneshot_hit;
  id_search_t [NUM_CORE_LANES-1:0]                      lane_id_hit;
  logic       [NUM_CORE_LANES-1:0][ NUM_CORE_LANES-1:0] lane_same_line;
  logic       [NUM_CORE_LANES-1:0]                      lane_fill_race;
  logic                                                 fill_in_s3;

  assign fill_in_s3 = m_s3_i.valid && (m_s3_i.kind == MOP_FILL);

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_miss_line
    assign miss_line[port] = line_of(miss_req_i[port].op.paddr);
  end

  always_comb begin
    rewritten = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rewritten = rewritten | onehot_of(rec_take_q[port], rec_entry_q[port]);
    end

    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      lane_entry_hit[lane] = lane_entry_q[lane] & valid & ~rewritten;
      lane_id_hit[lane]    = lane_id_q[lane];
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (rec_take_q[port] && (rec_line_q[port] == lane_line_q[lane].line)) begin
          lane_entry_hit[lane] = lane_entry_hit[lane] | onehot_of(1'b1, rec_entry_q[port]);
        end
        if (rec_reclaim_q[port] && lane_entry_q[lane][int'(rec_entry_q[port])]) begin
          lane_id_hit[lane] = '0;
          if (rec_victim_sent_q[port]) begin
            lane_id_hit[lane].hit          = 1'b1;
            lane_id_hit[lane].id           = rec_victim_id_q[port];
            lane_id_hit[lane].owner        = OWNER_UNTRACKED;
            lane_id_hit[lane].grant_unique = rec_victim_write_q[port];
          end
        end
      end

      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        lane_oneshot_hit[lane][slot] = oneshot_valid[slot] && (rec_pushed_q[slot]
            ? (lane_line_q[lane].valid && (oneshot_line[slot] == lane_line_q[lane].line))
            : lane_oneshot_q[lane][slot]);
      end

      lane_fill_race[lane] = fill_in_s3 && (m_s3_i.line == lane_line_q[lane].line);
      for (int other = 0; other < NUM_CORE_LANES; other++) begin
        lane_same_line[lane][other] = lane_line_q[lane].line == lane_line_q[other].line;
      end
    end
  end

  // Each port takes its lane's results
  logic       [NUM_MISS_PORTS-1:0][   MSHR_ENTRIES-1:0] port_entry_hit;
  logic       [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] port_oneshot_hit;
  logic       [NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] port_same_line;
  logic       [NUM_MISS_PORTS-1:0]                      port_fill_race;
  id_search_t [NUM_MISS_PORTS-1:0]                      port_id_search;
  logic       [NUM_MISS_PORTS-1:0]                      port_wb_hit;
  logic       [NUM_MISS_PORTS-1:0][ NUM_CORE_LANES-1:0] port_lane;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        port_lane[port][lane] = miss_req_i[port].lane == LANE_W'(lane);
      end
      port_entry_hit[port]   = '0;
      port_oneshot_hit[port] = '0;
      port_fill_race[port]   = 1'b0;
      port_id_search[port]   = '0;
      port_wb_hit[port]      = 1'b0;
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (port_lane[port][lane]) begin
          port_entry_hit[port]   = port_entry_hit[port] | lane_entry_hit[lane];
          port_oneshot_hit[port] = port_oneshot_hit[port] | lane_oneshot_hit[lane];
          port_fill_race[port]   = port_fill_race[port] | lane_fill_race[lane];
          port_id_search[port]   = port_id_search[port] | lane_id_hit[lane];
          port_wb_hit[port]      = port_wb_hit[port] | lane_wb_q[lane];
        end
      end
      for (int other = 0; other < NUM_MISS_PORTS; other++) begin
        port_same_line[port][other] = 1'b0;
        for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
          for (int other_lane = 0; other_lane < NUM_CORE_LANES; other_lane++) begin
            if (port_lane[port][lane] && port_lane[other][other_lane]
                && lane_same_line[lane][other_lane]) begin
              port_same_line[port][other] = 1'b1;
            end
          end
        end
      end
    end
  end

`ifndef SYNTHESIS
  // The corrected results equal a search of the file as it is now
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_search_check
    logic [   MSHR_ENTRIES-1:0] direct_entry;
    logic [ONESHOT_ENTRIES-1:0] direct_oneshot;
    logic [         LANE_W-1:0] lane_of_port;

    assign lane_of_port = miss_req_i[port].lane;

    always_comb begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        direct_entry[idx] = valid[idx] && (line[idx] == miss_line[port]);
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        direct_oneshot[slot] = oneshot_valid[slot] && (oneshot_line[slot] == miss_line[port]);
      end
    end

    `MDL_ASSERT(lane_line_known,
                miss_req_i[port].valid |-> lane_line_q[lane_of_port].valid
                                           && (lane_line_q[lane_of_port].line == miss_line[port]))
    `MDL_ASSERT(corrected_entry_search,
                miss_req_i[port].valid |-> (port_entry_hit[port] == direct_entry))
    `MDL_ASSERT(corrected_oneshot_search,
                miss_req_i[port].valid |-> (port_oneshot_hit[port] == direct_oneshot))
  end
`endif
  // What each port's line holds in the file
  logic      [NUM_MISS_PORTS-1:0]                   hit;
  mshr_idx_t [NUM_MISS_PORTS-1:0]                   hit_idx;
  logic      [NUM_MISS_PORTS-1:0][MERGED_CNT_W-1:0] hit_loads;
  logic      [NUM_MISS_PORTS-1:0]                   hit_waiting;
  id_t       [NUM_MISS_PORTS-1:0]                   hit_id;
  logic      [NUM_MISS_PORTS-1:0]                   hit_no_merge;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      hit[port]          = port_entry_hit[port] != '0;
      hit_idx[port]      = '0;
      hit_loads[port]    = '0;
      hit_waiting[port]  = 1'b0;
      hit_id[port]       = '0;
      hit_no_merge[port] = (port_entry_hit[port] & (no_merge | fill_pass)) != '0;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (port_entry_hit[port][idx]) begin
          hit_idx[port]     = hit_idx[port] | mshr_idx_t'(idx);
          hit_loads[port]   = hit_loads[port] | entry_loads[idx];
          hit_waiting[port] = hit_waiting[port] | entry_waiting[idx];
          hit_id[port]      = hit_id[port] | entry_id[idx];
        end
      end
    end
  end

  // Only an entry that a demand of this cycle hits is kept from reclaim. Prefetch-class misses
  // that hit an entry are dropped, and the other lanes do not touch the file.
  logic [MSHR_ENTRIES-1:0] demand_hit;
  logic [MSHR_ENTRIES-1:0] victims_out;

  always_comb begin
    demand_hit = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_req_i[port].valid && (miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE})) begin
        demand_hit = demand_hit | port_entry_hit[port];
      end
    end
    victims_out = demand_hit | arrive_now;
  end

  // Decision
  logic     [NUM_MISS_PORTS-1:0]      add_load;
  logic     [NUM_MISS_PORTS-1:0][2:0] load_slot;
  logic     [NUM_MISS_PORTS-1:0]      add_store;
  rq_push_t [NUM_MISS_PORTS-1:0]      decide_push;
  logic                               release_request;
  logic     [               1:0]      reclaim_cnt;
  logic     [               1:0]      pf_drop_cnt;
  logic     [               1:0]      rq_retry_cnt;

  mdl_mshr_decide #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_decide (
      .mode_i          (cfg_i.mode),
      .watermark_i     (cfg_i.watermark),
      .miss_req_i      (miss_req_i),
      .hit_i           (hit),
      .hit_idx_i       (hit_idx),
      .hit_loads_i     (hit_loads),
      .hit_waiting_i   (hit_waiting),
      .hit_id_i        (hit_id),
      .hit_no_merge_i  (hit_no_merge),
      .fill_race_i     (port_fill_race),
      .same_line_i     (port_same_line),
      .oneshot_hit_i   (port_oneshot_hit),
      .id_search_i     (port_id_search),
      .wb_hit_i        (port_wb_hit),
      .free_open_i     (free_open),
      .free_reserved_i (free_reserved),
      .victims_i       (reclaimable),
      .victims_out_i   (victims_out),
      .entry_sent_i    (entry_sent),
      .entry_id_i      (entry_id),
      .busy_i          (busy),
      .prefetch_ids_i  (prefetch_ids),
      .untracked_ids_i (untracked_ids),
      .oneshot_busy_i  (oneshot_busy),
      .oneshot_free_i  (oneshot_free),
      .rq_room_i       (rq_room),
      .rsp_o           (decide_rsp),
      .take_o          (take),
      .adopt_o         (adopt),
      .reclaim_o       (reclaim),
      .add_load_o      (add_load),
      .load_slot_o     (load_slot),
      .add_store_o     (add_store),
      .id_update_o     (id_update_o),
      .rq_push_o       (decide_push),
      .oneshot_push_o  (oneshot_push),
      .oneshot_cancel_o(oneshot_cancel),
      .release_o       (release_request),
      .reclaim_cnt_o   (reclaim_cnt),
      .pf_drop_cnt_o   (pf_drop_cnt),
      .rq_retry_cnt_o  (rq_retry_cnt)
  );

  // Entry updates: link and fill events first, then the misses of this cycle
  logic [MSHR_ENTRIES-1:0] taken;

  always_comb begin
    taken = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      taken = taken | onehot_of(take[port], decide_rsp[port].entry);
    end
  end

  // Entry updates: link and fill events, the merges of the previous cycle, then the takes and
  // class changes of this cycle's misses
  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      logic [MERGED_CNT_W-1:0] added;
      entry_d[idx] = entry_q[idx];
      added        = '0;

      if (sent.valid && (32'(sent.entry) == idx)) begin
        entry_d[idx].phase = PHASE_SENT;
        entry_d[idx].id    = sent.id;
      end
      if (arrive_now[idx] && entry_q[idx].valid) begin
        entry_d[idx].phase = PHASE_ARRIVE;
      end
      if (claim_now[idx]) begin
        entry_d[idx].phase = PHASE_FILL;
      end
      if (reissue_now[idx]) begin
        entry_d[idx].phase     = PHASE_UNSENT;
        entry_d[idx].num_loads = '0;
        entry_d[idx].loads     = '0;
      end
      if (retire_now[idx]) begin
        entry_d[idx] = '0;
      end

      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (merge_load_q[port] && (32'(merge_entry_q[port]) == idx)) begin
          entry_d[idx].loads[merge_slot_q[port]] = merged_load(merge_op_q[port]);
          added = added + 1'b1;
        end
        if (merge_store_q[port] && (32'(merge_entry_q[port]) == idx)) begin
          entry_d[idx].has_store = 1'b1;
        end
      end
      entry_d[idx].num_loads = entry_d[idx].num_loads + added;

      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (take[port] && (32'(decide_rsp[port].entry) == idx)) begin
          entry_d[idx]             = '0;
          entry_d[idx].valid       = 1'b1;
          entry_d[idx].line        = miss_line[port];
          entry_d[idx].demand      = miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE};
          entry_d[idx].write       = miss_req_i[port].write;
          entry_d[idx].upgrade     = miss_req_i[port].upgrade;
          entry_d[idx].upgrade_way = miss_req_i[port].upgrade_way;
          entry_d[idx].phase       = PHASE_UNSENT;
          if (adopt[port]) begin
            entry_d[idx].id = port_id_search[port].id;
            entry_d[idx].phase = (beat_arrive_i.valid
                                  && (beat_arrive_i.id == port_id_search[port].id))
                               ? PHASE_ARRIVE : PHASE_SENT;
          end
        end
      end

      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if ((add_load[port] || add_store[port]) && (32'(decide_rsp[port].entry) == idx)) begin
          entry_d[idx].demand = 1'b1;
          if (add_store[port]) begin
            entry_d[idx].write = 1'b1;
          end
          if (miss_req_i[port].upgrade && !entry_d[idx].upgrade) begin
            entry_d[idx].upgrade     = 1'b1;
            entry_d[idx].upgrade_way = miss_req_i[port].upgrade_way;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      merge_load_q  <= '0;
      merge_store_q <= '0;
      merge_entry_q <= '0;
      merge_slot_q  <= '0;
      merge_op_q    <= '0;
    end else begin
      merge_load_q  <= add_load;
      merge_store_q <= add_store;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        merge_entry_q[port] <= decide_rsp[port].entry;
        merge_slot_q[port]  <= load_slot[port];
        merge_op_q[port]    <= miss_req_i[port].op;
      end
    end
  end

  // The check bit of an entry is computed from the entry in the cycle after it was written,
  // which keeps the parity tree off the decision path. The entry goes unchecked in that cycle.
  always_comb begin
    written_d = taken | claim_now | reissue_now | retire_now | arrive_now | merge_pending |
        onehot_of(sent.valid, sent.entry);
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      written_d = written_d | onehot_of(add_load[port] || add_store[port], decide_rsp[port].entry);
    end
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      parity_d[idx] = written_q[idx] ? parity_calc[idx] : parity_q[idx];
    end
  end

  // Reservation of freed entries for the retry queue. A freed or released entry first
  // raises entry_freed, one a cycle, and is held for the oldest waiter if there is one.
  logic                         waiters;
  logic                         notify_found;
  mshr_idx_t                    notify_idx;
  logic                         release_found;
  mshr_idx_t                    release_idx;
  logic      [MSHR_ENTRIES-1:0] notify_now;
  logic      [MSHR_ENTRIES-1:0] release_now;

  always_comb begin
    waiters = rq_waiters_i;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      waiters = waiters || (push_q[port].valid && (push_q[port].entry.wait_kind == WAIT_ENTRY));
    end

    notify_found  = 1'b0;
    notify_idx    = '0;
    release_found = 1'b0;
    release_idx   = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (notify_q[idx]) begin
        notify_found = 1'b1;
        notify_idx   = mshr_idx_t'(idx);
      end
      if (free_reserved[idx] && !taken[idx]) begin
        release_found = 1'b1;
        release_idx   = mshr_idx_t'(idx);
      end
    end
    notify_now  = onehot_of(notify_found, notify_idx);
    release_now = onehot_of(release_found && (release_request || (rq_hit_i != '0)), release_idx);

    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      reserved_d[idx] = reserved_q[idx];
      notify_d[idx]   = notify_q[idx];
      hold_d[idx]     = hold_q[idx];
      if (reserved_q[idx]) begin
        hold_d[idx] = hold_q[idx] + 1'b1;
      end
      if (notify_now[idx]) begin
        notify_d[idx]   = 1'b0;
        reserved_d[idx] = waiters;
        hold_d[idx]     = '0;
      end
      if (free_reserved[idx] && !taken[idx]
          && (release_now[idx] || (hold_q[idx] == HOLD_W'(HOLD_CYCLES - 1)))) begin
        reserved_d[idx] = 1'b0;
        notify_d[idx]   = 1'b1;
      end
      if (taken[idx]) begin
        reserved_d[idx] = 1'b0;
      end
      if (retire_now[idx]) begin
        notify_d[idx] = 1'b1;
      end
    end
  end

  always_comb begin
    entry_freed_o       = '0;
    entry_freed_o.valid = notify_found;
    entry_freed_o.idx   = notify_idx;
  end

  // Parity. An entry whose check fails stays marked until it is freed. It takes no more
  // merges and is never reclaimed, and the fill unit, told through the view, answers its loads
  // and its store ERROR, installs nothing and retires it. One record a cycle goes to the error
  // unit, lowest entry first.
  logic                         report_found;
  mshr_idx_t                    report_idx;
  logic      [MSHR_ENTRIES-1:0] report_now;

  always_comb begin
    report_found = 1'b0;
    report_idx   = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (report_q[idx]) begin
        report_found = 1'b1;
        report_idx   = mshr_idx_t'(idx);
      end
    end
    report_now = onehot_of(report_found, report_idx);

    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      errored_d[idx] = (errored_q[idx] || parity_bad[idx]) && !retire_now[idx] && !taken[idx];
      report_d[idx]  = (report_q[idx] || (parity_bad[idx] && !errored_q[idx])) && !report_now[idx];
    end

    ras_par_d       = '0;
    ras_par_d.valid = report_found;
    ras_par_d.index = INFO_W'(report_idx);
    ras_par_d.line  = report_line_q[int'(report_idx)];
  end

  // The record keeps the line of the failing entry, which may be freed and reused before the
  // record port reaches it
  always_ff @(posedge clk_i) begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (parity_bad[idx] && !errored_q[idx] && !report_q[idx]) begin
        report_line_q[idx] <= entry_q[idx].line;
      end
    end
  end

  // Injection marks the lowest busy entry whose Data has not begun to arrive, so the failure
  // is seen by its fill pass. The check then fails until the entry is freed, and the mark stays
  // through later writes of the entry, which recompute its check bit.
  logic                    inj_armed;
  logic [MSHR_ENTRIES-1:0] inj_pick;

  assign inj_armed = inj_i.arm && (inj_i.target == INJ_QUEUE) && (inj_i.target_queue == INJ_MSHR);

  always_comb begin
    inj_pick = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (valid[idx] && (entry_q[idx].phase inside {PHASE_UNSENT, PHASE_SENT})) begin
        inj_pick = '0;
        inj_pick[idx] = inj_armed;
      end
    end
    // A mark from this cycle stays on an entry taken in it, which then holds the new miss
    flip_d = ((flip_q & ~taken) | inj_pick) & ~retire_now;
  end

  assign inj_done_o = |inj_pick;

  logic [MSHR_ENTRIES-1:0] entry_bad;

  assign entry_bad    = errored_q | parity_bad;
  assign view_error_o = entry_bad[int'(view_idx_i)];

  // Pending store miss, written with the merge a cycle after the decision
  always_comb begin
    pend_d = pend_q;
    if (fill_retire_i.valid && (fill_retire_i.idx == pend_q.entry)) begin
      pend_d.valid = 1'b0;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (merge_store_q[port]) begin
        pend_d.valid = 1'b1;
        pend_d.entry = merge_entry_q[port];
        pend_d.port  = merge_op_q[port].port;
        pend_d.tag   = merge_op_q[port].tag;
        pend_d.paddr = merge_op_q[port].paddr;
        pend_d.data  = merge_op_q[port].data;
        pend_d.mask  = merge_op_q[port].mask;
      end
    end
  end

  // A prefetch-class miss decided now would be allocated or bypass the file
  localparam int unsigned ROOM_W = ID_W + 2;

  assign pf_room_o = (ROOM_W'(prefetch_ids) < ROOM_W'(WB_ID_BASE - MSHR_ENTRIES)) &&
      ((ROOM_W'(busy) < ROOM_W'(cfg_i.watermark)) ||
       ((cfg_i.mode != MODE_STANDARD) && (ROOM_W'(untracked_ids) < ROOM_W'(UNTRACKED_MAX))));

  // Events
  always_comb begin
    perf_d                 = '0;
    perf_d.mshr_full       = busy == BUSY_W'(MSHR_ENTRIES);
    perf_d.untracked_issue = 2'(untracked_sent);
    perf_d.l2_issue        = 2'(l2_sent);
    perf_d.d2p_issue       = 2'(d2p_sent);
    perf_d.reclaim         = reclaim_cnt;
    perf_d.rq_retry        = rq_retry_cnt;
    perf_d.pf_drop         = pf_drop_cnt;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        entry_q[idx] <= '0;
      end
      parity_q   <= '0;
      reserved_q <= '0;
      notify_q   <= '0;
      hold_q     <= '0;
      rsp_q      <= '0;
      push_q     <= '0;
      pend_q     <= '0;
      perf_q     <= '0;
      errored_q  <= '0;
      report_q   <= '0;
      flip_q     <= '0;
      written_q  <= '0;
      ras_par_q  <= '0;
    end else begin
      entry_q    <= entry_d;
      parity_q   <= parity_d;
      reserved_q <= reserved_d;
      notify_q   <= notify_d;
      hold_q     <= hold_d;
      rsp_q      <= decide_rsp;
      push_q     <= decide_push;
      pend_q     <= pend_d;
      perf_q     <= perf_d;
      errored_q  <= errored_d;
      report_q   <= report_d;
      flip_q     <= flip_d;
      written_q  <= written_d;
      ras_par_q  <= ras_par_d;
    end
  end

  assign miss_rsp_o = rsp_q;
  assign rq_push_o  = push_q;
  assign perf_o     = perf_q;
  assign ras_par_o  = ras_par_q;

  // Maintenance-lane search and the fill unit's view
  always_comb begin
    m_hit_o     = 1'b0;
    m_entry_o   = '0;
    busy_ways_o = '0;
    for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
      if (m_s3_i.valid && valid[idx] && (line[idx] == m_s3_i.line)) begin
        m_hit_o   = 1'b1;
        m_entry_o = mshr_idx_t'(idx);
      end
      if (valid[idx] && entry_q[idx].upgrade && ((line[idx][SET_W-1:0] & SET_MASK) == m_s3_i.set)) begin
        busy_ways_o[entry_q[idx].upgrade_way] = 1'b1;
      end
    end
  end

  // The fill unit may view and claim an entry while last cycle's merge into it is still on its
  // way, so the view and the pending store show the merges that land at this edge
  always_comb begin
    logic [MERGED_CNT_W-1:0] added;
    view_o    = entry_q[int'(view_idx_i)];
    pend_st_o = pend_q;
    added     = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (merge_load_q[port] && (merge_entry_q[port] == view_idx_i)) begin
        view_o.loads[merge_slot_q[port]] = merged_load(merge_op_q[port]);
        added = added + 1'b1;
      end
      if (merge_store_q[port] && (merge_entry_q[port] == view_idx_i)) begin
        view_o.has_store = 1'b1;
      end
      if (merge_store_q[port]) begin
        pend_st_o = pend_d;
      end
    end
    view_o.num_loads = view_o.num_loads + added;
  end

  // Assertions
`ifndef SYNTHESIS
  logic duplicate_line;
  logic duplicate_oneshot;

  always_comb begin
    duplicate_line    = 1'b0;
    duplicate_oneshot = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      for (int other = idx + 1; other < MSHR_ENTRIES; other++) begin
        if (valid[idx] && valid[other] && (line[idx] == line[other])) begin
          duplicate_line = 1'b1;
        end
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        if (valid[idx] && oneshot_valid[slot] && (line[idx] == oneshot_line[slot])) begin
          duplicate_oneshot = 1'b1;
        end
      end
    end
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      for (int other = slot + 1; other < ONESHOT_ENTRIES; other++) begin
        if (oneshot_valid[slot] && oneshot_valid[other] && (oneshot_line[slot] == oneshot_line[other])) begin
          duplicate_oneshot = 1'b1;
        end
      end
    end
  end

  `MDL_ASSERT(one_entry_per_line, !duplicate_line)
  `MDL_ASSERT(one_request_per_line, !duplicate_oneshot)
  `MDL_ASSERT(one_record_a_cycle, ras_par_o.valid |-> $past(report_found))
  `MDL_ASSERT(claim_of_viewed_entry,
              fill_claim_i.valid |-> ((claim_now & (fill_pass | errored_q)) != '0))
  `MDL_COVER(bad_entry_viewed, view_o.valid && view_error_o)
  `MDL_COVER(bad_entry_sent, sent.valid && entry_bad[int'(sent.entry)])
  `MDL_ASSERT(view_in_range, 32'(view_idx_i) < MSHR_ENTRIES)
  `MDL_ASSERT(rq_count_in_range, 32'(rq_free_cnt_i) <= RQ_ENTRIES)
  `MDL_ASSERT(
      claim_of_live_entry,
      fill_claim_i.valid |-> ((claim_now & valid) != '0) && (entry_q[int'(fill_claim_i.idx)].phase != PHASE_UNSENT))
  `MDL_ASSERT(
      reissue_of_filling_entry,
      fill_reissue_i.valid |-> ((reissue_now & valid) != '0) && entry_q[int'(fill_reissue_i.idx)].has_store)
  `MDL_ASSERT(retire_of_live_entry, fill_retire_i.valid |-> ((retire_now & valid) != '0))
  `MDL_ASSERT(
      arrival_matches_entry,
      beat_arrive_i.valid && ((arrive_now & valid & ~entry_bad) != '0) |-> (entry_q[int'(beat_arrive_i.entry)].id == beat_arrive_i.id) && (entry_q[int'(beat_arrive_i.entry)].phase == PHASE_SENT))
  `MDL_ASSERT(sent_entry_unsent, sent.valid |-> ((unsent & onehot_of(1'b1, sent.entry)) != '0))
  `MDL_ASSERT(taken_not_busy_elsewhere, (taken & (claim_now | arrive_now | retire_now)) == '0)
  `MDL_ASSERT(single_store_miss, (add_store != '0) |-> !pend_q.valid && (merge_store_q == '0))
  // No allocation or merge for a line lands after the S3 search of that line's fill
  logic  [1:0] fill_seen_q;
  line_t [1:0] fill_seen_line_q;
  logic        merge_on_fill_line;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_seen_q      <= '0;
      fill_seen_line_q <= '0;
    end else begin
      fill_seen_q      <= {fill_seen_q[0], fill_in_s3};
      fill_seen_line_q <= {fill_seen_line_q[0], m_s3_i.line};
    end
  end

  always_comb begin
    merge_on_fill_line = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (merge_pending[idx] && (line[idx] == m_s3_i.line)) begin
        merge_on_fill_line = 1'b1;
      end
    end
  end

  `MDL_ASSERT(merge_lands_before_fill_search, fill_in_s3 |-> !merge_on_fill_line)
  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_fill_order
    for (genvar back = 0; back < 2; back++) begin : g_back
      `MDL_ASSERT(allocation_lands_before_fill_search,
                  take[port] |-> !(fill_seen_q[back] && (fill_seen_line_q[back] == miss_line[port])))
    end
  end
  `MDL_ASSERT(merge_lands_before_take, (merge_pending & taken) == '0)
  `MDL_ASSERT(merge_lands_before_reissue, (merge_pending & reissue_now) == '0)
  `MDL_ASSERT(merge_lands_before_retire, (merge_pending & retire_now) == '0)
  `MDL_ASSERT(one_store_a_cycle, $onehot0(add_store))

  // The link still counts an ID adopted in the previous cycle as untracked
  logic [ID_W:0] adopted_last;

  always_comb begin
    adopted_last = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      adopted_last = adopted_last + (ID_W + 1)'(rec_adopt_q[port]);
    end
  end

  `MDL_ASSERT(adoption_still_counted, adopted_last <= untracked_cnt_i)

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_port_checks
    `MDL_ASSERT(one_response_per_miss, miss_rsp_o[port].valid == $past(miss_req_i[port].valid))
    `MDL_ASSERT(take_free_or_victim,
                take[port] |-> (reclaim[port]
                                ? (valid[int'(decide_rsp[port].entry)] && !demand[int'(decide_rsp[port].entry)]
                                   && (entry_q[int'(decide_rsp[port].entry)].phase
                                       inside {PHASE_UNSENT, PHASE_SENT}))
                                : !valid[int'(decide_rsp[port].entry)]))
    `MDL_ASSERT(reclaim_not_arriving,
                reclaim[port] |-> !arrive_now[int'(decide_rsp[port].entry)] && !issue_busy[int'(decide_rsp[port].entry)])
    `MDL_ASSERT(merge_before_fill,
                (add_load[port] || add_store[port]) && !take[port]
                |-> !no_merge[int'(decide_rsp[port].entry)] && !fill_pass[int'(decide_rsp[port].entry)])
    `MDL_ASSERT(merged_loads_bounded, add_load[port] |-> (32'(load_slot[port]) < MAX_MERGED))
    for (genvar other = port + 1; other < NUM_MISS_PORTS; other++) begin : g_pairs
      `MDL_ASSERT(distinct_id_updates,
                  id_update_o[port].valid && id_update_o[other].valid
                  |-> (id_update_o[port].id != id_update_o[other].id))
      `MDL_ASSERT(distinct_takes,
                  take[port] && take[other] |-> (decide_rsp[port].entry != decide_rsp[other].entry))
    end
  end
`endif

endmodule
