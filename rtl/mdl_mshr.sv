// MSHR file: the entries of outstanding line misses, with their merged loads and pending store.
// The misses of a cycle are decided in their S3 by mdl_mshr_decide from the classes of
// mdl_mshr_class, the searches of mdl_mshr_search, the counts of mdl_mshr_count and the
// victims of mdl_mshr_victim, and mdl_mshr_write turns the decisions into entry writes.
// Requests leave through mdl_mshr_issue, and mdl_mshr_reserve holds freed entries for the
// retry queue. Entry parity, its error records and injection stay here.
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

    // Misses from the lanes, offered from registered state, and their late cancels
    input  miss_req_t [NUM_MISS_PORTS-1:0] miss_req_i,
    input  logic      [NUM_MISS_PORTS-1:0] miss_cancel_i,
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
    input  id_event_t  beat_taken_i = '0,
    input  id_event_t  beat_held_i = '0,
    output pend_st_t   pend_st_o,

    // Line held by the AMO sequencer's CBO
    input line_event_t cmo_hold_i = '0,

    // Repair: a read of the line not sent yet, in an entry or the one-shot queue
    input  line_t repair_line_i = '0,
    output logic  repair_unsent_o,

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

  // Entries
  mshr_view_t     [  MSHR_ENTRIES-1:0]             entry_q;
  mshr_view_t     [  MSHR_ENTRIES-1:0]             entry_d;
  logic           [  MSHR_ENTRIES-1:0]             parity_q;
  logic           [  MSHR_ENTRIES-1:0]             parity_d;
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
  logic  [MSHR_ENTRIES-1:0] issue_held;
  logic  [MSHR_ENTRIES-1:0] no_merge;
  logic  [MSHR_ENTRIES-1:0] parity_calc;
  logic  [MSHR_ENTRIES-1:0] parity_bad;

  always_comb begin
    claim_now   = onehot_of(fill_claim_i.valid, fill_claim_i.idx);
    reissue_now = onehot_of(fill_reissue_i.valid, fill_reissue_i.idx);
    retire_now  = onehot_of(fill_retire_i.valid, fill_retire_i.idx);
    arrive_now  = onehot_of(beat_arrive_i.valid, beat_arrive_i.entry);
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

  // Fields the decision reads. The load counts include the merges that land at this edge.
  logic [MSHR_ENTRIES-1:0]                   entry_sent;
  logic [MSHR_ENTRIES-1:0]                   entry_waiting;
  id_t  [MSHR_ENTRIES-1:0]                   entry_id;
  logic [MSHR_ENTRIES-1:0][MERGED_CNT_W-1:0] entry_loads;
  logic [MSHR_ENTRIES-1:0]                   merge_pending;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      entry_sent[idx]    = entry_q[idx].phase == PHASE_SENT;
      entry_waiting[idx] = entry_q[idx].phase inside {PHASE_SENT, PHASE_ARRIVE};
      entry_id[idx]      = entry_q[idx].id;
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
  logic      [  MSHR_ENTRIES-1:0] taken;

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
      .entry_held_o       (issue_held),
      .entry_taken_i      (taken),
      .sent_o             (sent),
      .oneshot_push_i     (oneshot_push),
      .oneshot_cancel_i   (oneshot_cancel),
      .oneshot_valid_o    (oneshot_valid),
      .oneshot_busy_o     (oneshot_busy),
      .oneshot_line_o     (oneshot_line),
      .oneshot_free_o     (oneshot_free),
      .oneshot_pushed_o   (oneshot_pushed),
      .cmo_hold_i         (cmo_hold_i),
      .mshr_req_o         (mshr_req_o),
      .mshr_req_ready_i   (mshr_req_ready_i),
      .req_sent_i         (req_sent_i),
      .free_ids_i         (free_ids_i),
      .untracked_sent_o   (untracked_sent),
      .l2_sent_o          (l2_sent),
      .d2p_sent_o         (d2p_sent)
  );


  // A read stays here up to the cycle the link takes its header, and the ID table has it
  // from the next cycle on
  always_comb begin
    repair_unsent_o = 1'b0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      repair_unsent_o = repair_unsent_o || (unsent[idx] && (line[idx] == repair_line_i));
    end
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      repair_unsent_o = repair_unsent_o ||
          (oneshot_valid[slot] && (oneshot_line[slot] == repair_line_i));
    end
  end

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_miss_line
    assign miss_line[port] = line_of(miss_req_i[port].op.paddr);
  end

  // S2 lines of the lanes, for their S3
  line_event_t [NUM_CORE_LANES-1:0] lane_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_line_q <= '0;
    end else begin
      lane_line_q <= lane_line_i;
    end
  end

  // Searches and their corrections
  logic                                                 fill_in_s3;
  logic       [NUM_MISS_PORTS-1:0][   MSHR_ENTRIES-1:0] port_entry_hit;
  logic       [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] port_oneshot_hit;
  logic       [NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] port_same_line;
  logic       [NUM_MISS_PORTS-1:0]                      port_fill_race;
  id_search_t [NUM_MISS_PORTS-1:0]                      port_id_search;
  logic       [NUM_MISS_PORTS-1:0]                      port_wb_hit;
  logic       [NUM_MISS_PORTS-1:0]                      hit;
  mshr_idx_t  [NUM_MISS_PORTS-1:0]                      hit_idx;
  logic       [NUM_MISS_PORTS-1:0][   MERGED_CNT_W-1:0] hit_loads;
  logic       [NUM_MISS_PORTS-1:0]                      hit_waiting;
  id_t        [NUM_MISS_PORTS-1:0]                      hit_id;
  logic       [NUM_MISS_PORTS-1:0]                      hit_no_merge;
  logic       [NUM_MISS_PORTS-1:0]                      reclaimed_sent;
  logic       [NUM_MISS_PORTS-1:0]                      adopted;
  mshr_idx_t  [NUM_MISS_PORTS-1:0]                      decide_entry;

  assign fill_in_s3 = m_s3_i.valid && (m_s3_i.kind == MOP_FILL);

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_decide_entry
    assign decide_entry[port] = decide_rsp[port].entry;
  end

  mdl_mshr_search #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_search (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .lane_line_i       (lane_line_i),
      .lane_id_search_i  (lane_id_search_i),
      .lane_wb_hit_i     (lane_wb_hit_i),
      .ack_queued_i      (ack_queued_i),
      .lane_line_q_i     (lane_line_q),
      .req_sent_i        (req_sent_i),
      .header_i          (mshr_req_o),
      .valid_i           (valid),
      .line_i            (line),
      .write_i           (write),
      .no_merge_i        (no_merge | fill_pass),
      .loads_i           (entry_loads),
      .waiting_i         (entry_waiting),
      .id_i              (entry_id),
      .oneshot_valid_i   (oneshot_valid),
      .oneshot_line_i    (oneshot_line),
      .oneshot_pushed_i  (oneshot_pushed),
      .fill_in_s3_i      (fill_in_s3),
      .fill_line_i       (m_s3_i.line),
      .miss_req_i        (miss_req_i),
      .take_i            (take),
      .adopt_i           (adopt),
      .reclaim_i         (reclaim),
      .entry_i           (decide_entry),
      .id_update_i       (id_update_o),
      .port_entry_hit_o  (port_entry_hit),
      .port_oneshot_hit_o(port_oneshot_hit),
      .port_same_line_o  (port_same_line),
      .port_fill_race_o  (port_fill_race),
      .port_id_search_o  (port_id_search),
      .port_wb_hit_o     (port_wb_hit),
      .hit_o             (hit),
      .hit_idx_o         (hit_idx),
      .hit_loads_o       (hit_loads),
      .hit_waiting_o     (hit_waiting),
      .hit_id_o          (hit_id),
      .hit_no_merge_o    (hit_no_merge),
      .reclaimed_sent_o  (reclaimed_sent),
      .adopted_o         (adopted)
  );

  // Counts
  logic [NUM_MISS_PORTS-1:0] rq_pushed;
  logic [      BUSY_W-1:0] busy;
  logic [          ID_W:0] prefetch_ids;
  logic [          ID_W:0] untracked_ids;
  logic [      RQ_IDX_W:0] rq_room;

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_rq_pushed
    assign rq_pushed[port] = push_q[port].valid;
  end

  mdl_mshr_count #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_count (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cfg_i           (cfg_i),
      .valid_i         (valid),
      .demand_i        (demand),
      .oneshot_valid_i (oneshot_valid),
      .untracked_cnt_i (untracked_cnt_i),
      .reclaimed_sent_i(reclaimed_sent),
      .adopted_i       (adopted),
      .rq_free_cnt_i   (rq_free_cnt_i),
      .rq_pushed_i     (rq_pushed),
      .busy_o          (busy),
      .prefetch_ids_o  (prefetch_ids),
      .untracked_ids_o (untracked_ids),
      .rq_room_o       (rq_room),
      .pf_room_o       (pf_room_o)
  );

  // Classes of the ports, and the ports that the lanes' cancels leave
  miss_class_e [NUM_MISS_PORTS-1:0]                     miss_class;
  logic        [NUM_MISS_PORTS-1:0]                     alive;
  logic        [NUM_MISS_PORTS-1:0][NUM_MISS_PORTS-1:0] leader;
  logic        [NUM_MISS_PORTS-1:0][  MERGED_CNT_W-1:0] class_slot;
  logic        [NUM_MISS_PORTS-1:0]                     oneshot_waiting;

  mdl_mshr_class #(
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_class (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .miss_req_i       (miss_req_i),
      .hit_i            (hit),
      .hit_loads_i      (hit_loads),
      .hit_waiting_i    (hit_waiting),
      .hit_no_merge_i   (hit_no_merge),
      .fill_race_i      (port_fill_race),
      .same_line_i      (port_same_line),
      .oneshot_hit_i    (port_oneshot_hit),
      .oneshot_busy_i   (oneshot_busy),
      .id_search_i      (port_id_search),
      .wb_hit_i         (port_wb_hit),
      .cancel_i         (miss_cancel_i),
      .class_o          (miss_class),
      .alive_o          (alive),
      .leader_o         (leader),
      .load_slot_o      (class_slot),
      .oneshot_waiting_o(oneshot_waiting)
  );

  // Reclaim victims. The entry on a fill's line is found by its own compare, which is the
  // entry that the fill views, because the view index comes back too late from the fill unit.
  logic [MSHR_ENTRIES-1:0] fill_hit;
  logic [MSHR_ENTRIES-1:0] beat_seen;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      fill_hit[idx]  = fill_in_s3 && valid[idx] && (line[idx] == m_s3_i.line);
      beat_seen[idx] = valid[idx] && entry_sent[idx]
                    && ((beat_taken_i.valid && (beat_taken_i.id == entry_id[idx]))
                        || (beat_held_i.valid && (beat_held_i.id == entry_id[idx])));
    end
  end

  logic      [NUM_MISS_PORTS-1:0] victim_early;
  logic      [NUM_MISS_PORTS-1:0] victim_found;
  mshr_idx_t [NUM_MISS_PORTS-1:0] victim_idx;
  logic      [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] victim_mask;
  logic      [NUM_MISS_PORTS-1:0] victim_sent;
  id_t       [NUM_MISS_PORTS-1:0] victim_id;

  mdl_mshr_victim #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_victim (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .valid_i         (valid),
      .demand_i        (demand),
      .unsent_i        (unsent),
      .sent_i          (entry_sent),
      .id_i            (entry_id),
      .issue_held_i    (issue_held),
      .errored_i       (errored_q),
      .arriving_i      (arrive_now),
      .beat_seen_i     (beat_seen),
      .fill_hit_i      (fill_hit),
      .miss_req_i      (miss_req_i),
      .port_entry_hit_i(port_entry_hit),
      .alive_i         (alive),
      .early_o         (victim_early),
      .found_o         (victim_found),
      .idx_o           (victim_idx),
      .mask_o          (victim_mask),
      .sent_o          (victim_sent),
      .id_o            (victim_id)
  );

  // Free entries, open and reserved
  logic [MSHR_ENTRIES-1:0] free_open;
  logic [MSHR_ENTRIES-1:0] free_reserved;

  // Decision
  logic     [NUM_MISS_PORTS-1:0]      add_load;
  logic     [NUM_MISS_PORTS-1:0][2:0] load_slot;
  logic     [NUM_MISS_PORTS-1:0]      add_store;
  rq_push_t [NUM_MISS_PORTS-1:0]      decide_push;
  logic                               release_request;
  logic     [               1:0]      reclaim_cnt;
  logic     [               1:0]      pf_drop_cnt;
  logic     [               1:0]      rq_retry_cnt;
  logic     [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] take_mask;
  logic     [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] merge_mask;
  logic     [NUM_MISS_PORTS-1:0]                   adopt_plan;

  mdl_mshr_decide #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_decide (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mode_i           (cfg_i.mode),
      .watermark_i      (cfg_i.watermark),
      .miss_req_i       (miss_req_i),
      .alive_i          (alive),
      .class_i          (miss_class),
      .leader_i         (leader),
      .load_slot_i      (class_slot),
      .oneshot_waiting_i(oneshot_waiting),
      .hit_idx_i        (hit_idx),
      .hit_id_i         (hit_id),
      .oneshot_hit_i    (port_oneshot_hit),
      .id_search_i      (port_id_search),
      .free_open_i      (free_open),
      .free_reserved_i  (free_reserved),
      .victim_early_i   (victim_early),
      .victim_found_i   (victim_found),
      .victim_idx_i     (victim_idx),
      .victim_mask_i    (victim_mask),
      .victim_sent_i    (victim_sent),
      .victim_id_i      (victim_id),
      .busy_i           (busy),
      .prefetch_ids_i   (prefetch_ids),
      .untracked_ids_i  (untracked_ids),
      .oneshot_free_i   (oneshot_free),
      .rq_room_i        (rq_room),
      .rsp_o            (decide_rsp),
      .take_o           (take),
      .adopt_o          (adopt),
      .reclaim_o        (reclaim),
      .add_load_o       (add_load),
      .load_slot_o      (load_slot),
      .add_store_o      (add_store),
      .id_update_o      (id_update_o),
      .rq_push_o        (decide_push),
      .oneshot_push_o   (oneshot_push),
      .oneshot_cancel_o (oneshot_cancel),
      .release_o        (release_request),
      .take_mask_o      (take_mask),
      .merge_mask_o     (merge_mask),
      .adopt_plan_o     (adopt_plan),
      .reclaim_cnt_o    (reclaim_cnt),
      .pf_drop_cnt_o    (pf_drop_cnt),
      .rq_retry_cnt_o   (rq_retry_cnt)
  );

  // Entries taken by this cycle's misses
  always_comb begin
    taken = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (take[port]) begin
        taken = taken | take_mask[port];
      end
    end
  end

  // Entry writes, the fill unit's view and the pending store
  mdl_mshr_write #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .entry_q_i      (entry_q),
      .entry_d_o      (entry_d),
      .sent_i         (sent),
      .beat_arrive_i  (beat_arrive_i),
      .arrive_i       (arrive_now),
      .claim_i        (claim_now),
      .reissue_i      (reissue_now),
      .retire_i       (retire_now),
      .fill_retire_i  (fill_retire_i),
      .miss_req_i     (miss_req_i),
      .entry_i        (decide_entry),
      .take_i         (take),
      .id_search_i    (port_id_search),
      .add_load_i     (add_load),
      .load_slot_i    (load_slot),
      .add_store_i    (add_store),
      .take_mask_i    (take_mask),
      .merge_mask_i   (merge_mask),
      .adopt_plan_i   (adopt_plan),
      .merge_pending_o(merge_pending),
      .loads_o        (entry_loads),
      .view_idx_i     (view_idx_i),
      .view_o         (view_o),
      .pend_st_o      (pend_st_o)
  );

  // The check bit of an entry is computed from the entry in the cycle after it was written,
  // which keeps the parity tree off the decision path. The entry goes unchecked in that cycle.
  always_comb begin
    written_d = taken | claim_now | reissue_now | retire_now | arrive_now | merge_pending |
        onehot_of(sent.valid, sent.entry);
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (add_load[port] || add_store[port]) begin
        written_d = written_d | merge_mask[port];
      end
    end
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      parity_d[idx] = written_q[idx] ? parity_calc[idx] : parity_q[idx];
    end
  end

  // Reservation of freed entries for the retry queue
  logic [NUM_MISS_PORTS-1:0] waiter_pushed;

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_waiter_pushed
    assign waiter_pushed[port] = push_q[port].valid && (push_q[port].entry.wait_kind == WAIT_ENTRY);
  end

  mdl_mshr_reserve #(
      .MSHR_ENTRIES(MSHR_ENTRIES)
  ) u_reserve (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .valid_i          (valid),
      .taken_i          (taken),
      .retire_i         (retire_now),
      .rq_waiters_i     (rq_waiters_i),
      .waiter_pushed_i  (waiter_pushed),
      .release_request_i(release_request),
      .rq_hit_i         (rq_hit_i),
      .free_open_o      (free_open),
      .free_reserved_o  (free_reserved),
      .entry_freed_o    (entry_freed_o)
  );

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
  // Read as the write stage reads the view, from the index bits that an entry needs
  localparam int unsigned VIEW_W = $clog2(MSHR_ENTRIES);

  logic [VIEW_W-1:0] view_at;

  assign view_at      = view_idx_i[VIEW_W-1:0];
  assign view_error_o = ((MSHR_ENTRIES == (1 << VIEW_W)) || (32'(view_at) < MSHR_ENTRIES))
                        && entry_bad[int'(view_at)];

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
      rsp_q      <= '0;
      push_q     <= '0;
      perf_q     <= '0;
      errored_q  <= '0;
      report_q   <= '0;
      flip_q     <= '0;
      written_q  <= '0;
      ras_par_q  <= '0;
    end else begin
      entry_q    <= entry_d;
      parity_q   <= parity_d;
      rsp_q      <= decide_rsp;
      push_q     <= decide_push;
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

  // Maintenance-lane search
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

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_port_checks
    `MDL_ASSERT(one_response_per_miss, miss_rsp_o[port].valid == $past(miss_req_i[port].valid))
    `MDL_ASSERT(take_free_or_victim,
                take[port] |-> (reclaim[port]
                                ? (valid[int'(decide_rsp[port].entry)] && !demand[int'(decide_rsp[port].entry)]
                                   && (entry_q[int'(decide_rsp[port].entry)].phase
                                       inside {PHASE_UNSENT, PHASE_SENT}))
                                : !valid[int'(decide_rsp[port].entry)]))
    `MDL_ASSERT(reclaim_not_arriving,
                reclaim[port] |-> !arrive_now[int'(decide_rsp[port].entry)] && !issue_held[int'(decide_rsp[port].entry)])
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
