// Formal top of the MSHR file with small models of the link and the fill unit
module mdl_mshr_formal
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = 4,
    parameter  int unsigned NUM_SETS        = 2,
    parameter  int unsigned RQ_ENTRIES      = RQ_ENTRIES_MIN,
    localparam int unsigned ENTRY_W         = $clog2(MSHR_ENTRIES),
    localparam int unsigned ENV_IDS         = 8,
    localparam int unsigned ENV_ID_W        = $clog2(ENV_IDS),
    localparam int unsigned LINE_SEL_W      = 3,
    // Depth of the one-shot queue inside the file
    localparam int unsigned ONESHOT_ENTRIES = 4
) (
    input logic clk_i,

    // S2 lines of the core lanes, on eight lines
    input logic [NUM_CORE_LANES-1:0]                 lane_valid_i,
    input logic [NUM_CORE_LANES-1:0][LINE_SEL_W-1:0] lane_line_i,
    input logic [NUM_CORE_LANES-1:0]                 lane_wb_hit_i,

    // Misses in S3: up to three a cycle, each from a lane with a line in S3
    input logic     [NUM_MISS_PORTS-1:0]             miss_valid_i,
    input logic     [NUM_MISS_PORTS-1:0][LANE_W-1:0] miss_lane_i,
    input op_kind_e [NUM_MISS_PORTS-1:0]             miss_kind_i,
    input logic     [NUM_MISS_PORTS-1:0]             miss_retried_i,
    input logic     [NUM_MISS_PORTS-1:0]             miss_upgrade_i,
    input logic     [NUM_MISS_PORTS-1:0]             miss_cancel_i,

    // Configuration and retry queue
    input miss_mode_e                      mode_i,
    input logic       [               4:0] watermark_i,
    input logic       [NUM_CORE_LANES-1:0] rq_hit_i,
    input logic       [        RQ_IDX_W:0] rq_free_i,
    input logic                            rq_waiters_i,

    // Link and fill unit events
    input logic                hdr_ready_i,
    input logic                rsp_fire_i,
    input logic [ENV_ID_W-1:0] rsp_id_i,
    input logic                taken_fire_i,
    input logic [ENV_ID_W-1:0] taken_id_i,
    input logic                pass_fire_i,
    input logic [ENV_ID_W-1:0] pass_id_i,
    input logic                ack_fire_i,
    input logic [ENV_ID_W-1:0] ack_id_i,
    input logic                finish_fire_i,
    input logic [ ENTRY_W-1:0] finish_entry_i,
    input logic                reissue_i,

    // Line held by a CBO, which the link refuses to read
    input logic                  hold_valid_i,
    input logic [LINE_SEL_W-1:0] hold_line_i
);

  // Reset in the first cycle only
  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  assign rst_n = !init_q;

  // Lines differ in PA[13:12] and in the set bit PA[6]. PA[11:7] are zero at 2 sets.
  function automatic line_t line_of_sel(logic [LINE_SEL_W-1:0] sel);
    paddr_t addr;
    addr     = '0;
    addr[13] = sel[2];
    addr[12] = sel[1];
    addr[6]  = sel[0];
    return line_of(addr);
  endfunction

  function automatic logic [LINE_SEL_W-1:0] sel_of_line(line_t line);
    return {line[7], line[6], line[0]};
  endfunction

  // Device under proof
  cfg_t                                             cfg;
  miss_req_t                   [NUM_MISS_PORTS-1:0] miss_req;
  miss_rsp_t                   [NUM_MISS_PORTS-1:0] miss_rsp;
  line_event_t                 [NUM_CORE_LANES-1:0] lane_line;
  id_search_t                  [NUM_CORE_LANES-1:0] lane_id_search;
  logic                        [NUM_CORE_LANES-1:0] lane_wb_hit;
  id_event_t                                        ack_queued;
  rq_push_t                    [NUM_MISS_PORTS-1:0] rq_push;
  logic                        [        RQ_IDX_W:0] rq_free_cnt;
  mshr_cmd_t                                        entry_freed;
  m_s3_t                                            m_s3;
  logic                                             m_hit;
  mshr_idx_t                                        m_entry;
  way_mask_t                                        busy_ways;
  mshr_idx_t                                        view_idx;
  mshr_view_t                                       view;
  logic                                             view_error;
  mdl_ras_pkg::ras_entry_evt_t                      parity_record;
  mshr_cmd_t                                        fill_claim;
  mshr_cmd_t                                        fill_reissue;
  mshr_cmd_t                                        fill_retire;
  req_sent_t                                        beat_arrive;
  id_event_t                                        beat_taken;
  id_event_t                                        beat_held;
  pend_st_t                                         pend_st;
  line_event_t                                      cmo_hold;
  mshr_req_t                                        mshr_req;
  logic                                             mshr_req_ready;
  req_sent_t                                        req_sent;
  id_update_t                  [NUM_MISS_PORTS-1:0] id_update;
  logic                        [            ID_W:0] untracked_cnt;
  logic                        [            ID_W:0] free_ids;
  perf_evt_t                                        perf;
  logic                                             pf_room;

  mdl_mshr #(
      .NUM_SETS    (NUM_SETS),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .RQ_ENTRIES  (RQ_ENTRIES)
  ) u_mshr (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .miss_req_i      (miss_req),
      .miss_cancel_i   (miss_cancel_i),
      .miss_rsp_o      (miss_rsp),
      .rq_hit_i        (rq_hit_i),
      .lane_line_i     (lane_line),
      .lane_id_search_i(lane_id_search),
      .lane_wb_hit_i   (lane_wb_hit),
      .ack_queued_i    (ack_queued),
      .rq_push_o       (rq_push),
      .rq_free_cnt_i   (rq_free_cnt),
      .rq_waiters_i    (rq_waiters_i),
      .entry_freed_o   (entry_freed),
      .m_s3_i          (m_s3),
      .m_hit_o         (m_hit),
      .m_entry_o       (m_entry),
      .busy_ways_o     (busy_ways),
      .view_idx_i      (view_idx),
      .view_o          (view),
      .view_error_o    (view_error),
      .ras_par_o       (parity_record),
      .fill_claim_i    (fill_claim),
      .fill_reissue_i  (fill_reissue),
      .fill_retire_i   (fill_retire),
      .beat_arrive_i   (beat_arrive),
      .beat_taken_i    (beat_taken),
      .beat_held_i     (beat_held),
      .pend_st_o       (pend_st),
      .cmo_hold_i      (cmo_hold),
      .mshr_req_o      (mshr_req),
      .mshr_req_ready_i(mshr_req_ready),
      .req_sent_i      (req_sent),
      .id_update_o     (id_update),
      .untracked_cnt_i (untracked_cnt),
      .free_ids_i      (free_ids),
      .pf_room_o       (pf_room),
      .perf_o          (perf)
  );

  // Configuration may change in any cycle
  always_comb begin
    cfg           = '0;
    cfg.mode      = mode_i;
    cfg.watermark = watermark_i;
  end

  // Lanes. Each S2 line moves to S3 a cycle later, and a miss takes the S3 line of its lane.
  // The write-back buffer's answer is free, as no model of the buffer is kept here.
  logic [NUM_CORE_LANES-1:0]                 lane_s3_valid_q;
  logic [NUM_CORE_LANES-1:0][LINE_SEL_W-1:0] lane_s3_line_q;

  always_comb begin
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      lane_line[lane].valid = rst_n && lane_valid_i[lane];
      lane_line[lane].line  = line_of_sel(lane_line_i[lane]);
      lane_wb_hit[lane]     = lane_line[lane].valid && lane_wb_hit_i[lane];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lane_s3_valid_q <= '0;
      lane_s3_line_q  <= '0;
    end else begin
      lane_s3_valid_q <= lane_valid_i;
      lane_s3_line_q  <= lane_line_i;
    end
  end

  // Ports take distinct lanes that have a line in S3
  logic [NUM_MISS_PORTS-1:0]                 lane_ok;
  logic [NUM_MISS_PORTS-1:0][LINE_SEL_W-1:0] miss_line;

  always_comb begin
    logic [NUM_CORE_LANES-1:0] lane_used;
    lane_used = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      lane_ok[port]   = 1'b0;
      miss_line[port] = '0;
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (32'(miss_lane_i[port]) == lane) begin
          lane_ok[port]   = lane_s3_valid_q[lane] && !lane_used[lane];
          miss_line[port] = lane_s3_line_q[lane];
        end
      end
      for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
        if (miss_valid_i[port] && (32'(miss_lane_i[port]) == lane)) begin
          lane_used[lane] = 1'b1;
        end
      end
    end
  end

  // Misses. A store is sent only while no store miss is pending and none was sent in the
  // previous cycle, and at most one a cycle, as the store lanes keep a single store miss.
  logic store_sent_q;
  logic [NUM_MISS_PORTS-1:0] store_ok;

  always_comb begin
    logic store_taken;
    store_taken = store_sent_q || pend_st.valid || !rst_n;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      store_ok[port] = !store_taken;
      if (miss_valid_i[port] && (miss_kind_i[port] == OP_STORE)) begin
        store_taken = 1'b1;
      end
    end
  end

  // A lane op on a line whose fill has had its pass replays in S3 until the CompAck is
  // queued (fill_busy), so it never reaches the file
  logic [2**LINE_SEL_W-1:0] fill_busy;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_req[port] = '0;
      miss_req[port].valid = rst_n && miss_valid_i[port] && lane_ok[port]
                          && !fill_busy[miss_line[port]]
                          && ((miss_kind_i[port] != OP_STORE) || store_ok[port]);
      miss_req[port].lane = miss_lane_i[port];
      miss_req[port].write = miss_kind_i[port] inside {OP_STORE, OP_RFO};
      miss_req[port].upgrade = miss_upgrade_i[port];
      miss_req[port].op.kind = miss_kind_i[port];
      miss_req[port].op.port = PORT_W'(port);
      miss_req[port].op.paddr = {line_of_sel(miss_line[port]), LINE_OFF_W'(0)};
      miss_req[port].op.size = SIZE_D;
      miss_req[port].op.mask = '1;
      miss_req[port].op.retried = miss_retried_i[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      store_sent_q <= 1'b0;
    end else begin
      store_sent_q <= 1'b0;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (miss_req[port].valid && (miss_req[port].op.kind == OP_STORE)) begin
          store_sent_q <= 1'b1;
        end
      end
    end
  end

  // Retry queue room never counts less than the pushes it has not seen yet
  always_comb begin
    logic [RQ_IDX_W:0] pushed;
    pushed = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      pushed = pushed + (RQ_IDX_W + 1)'(rq_push[port].valid);
    end
    rq_free_cnt = rq_free_i;
    if (32'(rq_free_cnt) > RQ_ENTRIES) begin
      rq_free_cnt = (RQ_IDX_W + 1)'(RQ_ENTRIES);
    end
    if (rq_free_cnt < pushed) begin
      rq_free_cnt = pushed;
    end
  end

  // ---------------------------------------------------------------------------
  // Link model: eight read IDs with their owner, entry and line
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    ENV_FREE = 2'd0,
    ENV_SENT = 2'd1,
    ENV_DATA = 2'd2
  } env_state_e;

  env_state_e [     ENV_IDS-1:0]                 id_state_q;
  owner_e     [     ENV_IDS-1:0]                 id_owner_q;
  logic       [     ENV_IDS-1:0][   ENTRY_W-1:0] id_entry_q;
  logic       [     ENV_IDS-1:0][LINE_SEL_W-1:0] id_line_q;
  logic       [     ENV_IDS-1:0]                 id_unique_q;
  logic       [     ENV_IDS-1:0]                 id_passed_q;
  logic       [     ENV_IDS-1:0]                 id_retired_q;
  logic       [MSHR_ENTRIES-1:0]                 finish_q;

  function automatic logic outstanding(env_state_e state);
    return (state == ENV_SENT) || (state == ENV_DATA);
  endfunction

  function automatic logic off_entry(owner_e owner);
    return (owner == OWNER_UNTRACKED) || (owner == OWNER_L2);
  endfunction

  // Free IDs, and live IDs held off an entry. The link counts an owner update a cycle after
  // the model's owners show it, so the updates of the previous cycle are taken back out.
  logic                            free_found;
  logic       [      ENV_ID_W-1:0] free_id;
  id_update_t [NUM_MISS_PORTS-1:0] update_q;

  always_comb begin
    free_found    = 1'b0;
    free_id       = '0;
    free_ids      = '0;
    untracked_cnt = '0;
    for (int id = ENV_IDS - 1; id >= 0; id--) begin
      if (id_state_q[id] == ENV_FREE) begin
        free_found = 1'b1;
        free_id    = ENV_ID_W'(id);
        free_ids   = free_ids + 1'b1;
      end else if (off_entry(id_owner_q[id])) begin
        untracked_cnt = untracked_cnt + 1'b1;
      end
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (update_q[port].valid && (id_state_q[ENV_ID_W'(update_q[port].id)] != ENV_FREE)) begin
        if (off_entry(update_q[port].owner)) begin
          untracked_cnt = untracked_cnt - 1'b1;
        end else begin
          untracked_cnt = untracked_cnt + 1'b1;
        end
      end
    end
  end

  // Header handshake
  logic accept;

  assign cmo_hold.valid = hold_valid_i;
  assign cmo_hold.line = line_of_sel(hold_line_i);
  assign mshr_req_ready = rst_n && hdr_ready_i && free_found
                       && !(cmo_hold.valid && (mshr_req.line == cmo_hold.line));
  assign accept = mshr_req.valid && mshr_req_ready;

  always_comb begin
    req_sent       = '0;
    req_sent.valid = accept;
    req_sent.entry = mshr_req.entry;
    req_sent.id    = id_t'(free_id);
  end

  // First beat of a response. The owner is the one registered before this cycle's updates.
  logic do_rsp;

  assign do_rsp = rst_n && rsp_fire_i && (id_state_q[rsp_id_i] == ENV_SENT);

  always_comb begin
    beat_arrive       = '0;
    beat_arrive.valid = do_rsp && (id_owner_q[rsp_id_i] == OWNER_MSHR);
    beat_arrive.entry = mshr_idx_t'(id_entry_q[rsp_id_i]);
    beat_arrive.id    = id_t'(rsp_id_i);
  end

  // The link takes a first Data beat from the response channel into its response register, a
  // cycle or more before the fill buffer accepts it there. The model lets a beat also reach
  // the fill buffer without passing the register, which is more than the link can do.
  logic                held_valid_q;
  logic [ENV_ID_W-1:0] held_id_q;
  logic                held_leaves;

  assign held_leaves = held_valid_q && do_rsp && (rsp_id_i == held_id_q);

  always_comb begin
    beat_taken       = '0;
    beat_taken.valid = rst_n && taken_fire_i && (id_state_q[taken_id_i] == ENV_SENT)
                    && (id_owner_q[taken_id_i] != OWNER_L2)
                    && (!held_valid_q || held_leaves) && !(held_valid_q && (taken_id_i == held_id_q))
                    && !(do_rsp && (rsp_id_i == taken_id_i));
    beat_taken.id    = id_t'(taken_id_i);
    beat_held        = '0;
    beat_held.valid  = held_valid_q;
    beat_held.id     = id_t'(held_id_q);
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      held_valid_q <= 1'b0;
      held_id_q    <= '0;
    end else if (beat_taken.valid) begin
      held_valid_q <= 1'b1;
      held_id_q    <= taken_id_i;
    end else if (held_leaves) begin
      held_valid_q <= 1'b0;
    end
  end

  logic [ENV_IDS-1:0] l2_freeing;

  always_comb begin
    for (int id = 0; id < ENV_IDS; id++) begin
      l2_freeing[id] = do_rsp && (32'(rsp_id_i) == id) && (id_owner_q[id] == OWNER_L2);
    end
  end

  // S2 searches of the lanes over untracked and L2-only IDs, a cycle before the decision. As
  // in the link, an ID freed by its response in this cycle is no longer found.
  always_comb begin
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      lane_id_search[lane] = '0;
      for (int id = 0; id < ENV_IDS; id++) begin
        if (lane_line[lane].valid && !l2_freeing[id] && outstanding(
                id_state_q[id]
            ) && off_entry(
                id_owner_q[id]
            ) && (id_line_q[id] == lane_line_i[lane])) begin
          lane_id_search[lane].hit          = 1'b1;
          lane_id_search[lane].id           = lane_id_search[lane].id | id_t'(id);
          lane_id_search[lane].owner        = lane_id_search[lane].owner | id_owner_q[id];
          lane_id_search[lane].grant_unique = lane_id_search[lane].grant_unique | id_unique_q[id];
        end
      end
    end
  end

  // Fill pass in the maintenance lane: claims the entry that owns the ID
  logic do_pass;

  assign do_pass = rst_n && pass_fire_i && (id_state_q[pass_id_i] == ENV_DATA)
                && !id_passed_q[pass_id_i];

  always_comb begin
    m_s3             = '0;
    m_s3.valid       = do_pass;
    m_s3.kind        = MOP_FILL;
    m_s3.line        = line_of_sel(id_line_q[pass_id_i]);
    fill_claim       = '0;
    fill_claim.valid = do_pass && (id_owner_q[pass_id_i] == OWNER_MSHR);
    fill_claim.idx   = mshr_idx_t'(id_entry_q[pass_id_i]);
  end

  // Lines of fills that have had their pass
  always_comb begin
    fill_busy = '0;
    for (int id = 0; id < ENV_IDS; id++) begin
      if ((id_state_q[id] == ENV_DATA)
          && (id_passed_q[id] || (do_pass && (32'(pass_id_i) == id)))) begin
        fill_busy[id_line_q[id]] = 1'b1;
      end
    end
  end

  // From the cycle after its pass, the entry of a tracked ID may retire before the CompAck.
  // The ID then stays outstanding and names that entry, which can be reused for another line,
  // so the CompAck finishes no entry. A reissue still waits for the CompAck.
  logic [MSHR_ENTRIES-1:0] early_ok;
  logic [     ENV_IDS-1:0] early_id;

  always_comb begin
    for (int id = 0; id < ENV_IDS; id++) begin
      early_id[id] = (id_state_q[id] == ENV_DATA) && id_passed_q[id] && !id_retired_q[id]
                  && (id_owner_q[id] == OWNER_MSHR);
    end
    for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
      early_ok[entry] = 1'b0;
      for (int id = 0; id < ENV_IDS; id++) begin
        if (early_id[id] && (32'(id_entry_q[id]) == entry)) begin
          early_ok[entry] = 1'b1;
        end
      end
    end
  end

  // CompAck frees the ID. An entry still held is then retired, or sent again when its store
  // needs E.
  logic               do_ack;
  logic               do_finish;
  logic               do_early;
  logic [ENV_IDS-1:0] retiring_id;

  assign do_ack    = rst_n && ack_fire_i && (id_state_q[ack_id_i] == ENV_DATA)
                  && id_passed_q[ack_id_i];
  assign do_finish = rst_n && finish_fire_i
                  && (finish_q[finish_entry_i] || early_ok[finish_entry_i]);
  assign do_early  = do_finish && !finish_q[finish_entry_i];

  always_comb begin
    for (int id = 0; id < ENV_IDS; id++) begin
      retiring_id[id] = do_early && early_id[id] && (id_entry_q[id] == finish_entry_i);
    end
  end

  // The model frees an ID in the cycle its CompAck is queued
  always_comb begin
    ack_queued       = '0;
    ack_queued.valid = do_ack;
    ack_queued.id    = id_t'(ack_id_i);
  end

  // The fill unit views the entry of a pass (by ID when tracked, else the entry that holds
  // the line), and the entry being finished otherwise
  always_comb begin
    view_idx = mshr_idx_t'(finish_entry_i);
    if (do_pass) begin
      view_idx = (id_owner_q[pass_id_i] == OWNER_MSHR) ? mshr_idx_t'(id_entry_q[pass_id_i]) : m_entry;
    end
  end

  always_comb begin
    fill_retire        = '0;
    fill_reissue       = '0;
    fill_retire.idx    = mshr_idx_t'(finish_entry_i);
    fill_reissue.idx   = mshr_idx_t'(finish_entry_i);
    fill_reissue.valid = do_finish && !do_early && reissue_i && view.has_store;
    fill_retire.valid  = do_finish && !fill_reissue.valid;
  end

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      id_state_q   <= '{default: ENV_FREE};
      id_owner_q   <= '{default: OWNER_MSHR};
      id_entry_q   <= '0;
      id_line_q    <= '0;
      id_unique_q  <= '0;
      id_passed_q  <= '0;
      id_retired_q <= '0;
      finish_q     <= '0;
      update_q     <= '0;
    end else begin
      update_q     <= id_update;
      id_retired_q <= id_retired_q | retiring_id;
      if (accept) begin
        id_state_q[free_id]   <= ENV_SENT;
        id_owner_q[free_id]   <= mshr_req.owner;
        id_entry_q[free_id]   <= ENTRY_W'(mshr_req.entry);
        id_line_q[free_id]    <= sel_of_line(mshr_req.line);
        id_unique_q[free_id]  <= mshr_req.op == REQ_READ_UNIQUE;
        id_passed_q[free_id]  <= 1'b0;
        id_retired_q[free_id] <= 1'b0;
      end
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (id_update[port].valid) begin
          id_owner_q[ENV_ID_W'(id_update[port].id)] <= id_update[port].owner;
          id_entry_q[ENV_ID_W'(id_update[port].id)] <= ENTRY_W'(id_update[port].entry);
        end
      end
      if (do_rsp) begin
        id_state_q[rsp_id_i] <= (id_owner_q[rsp_id_i] == OWNER_L2) ? ENV_FREE : ENV_DATA;
      end
      if (do_pass) begin
        id_passed_q[pass_id_i] <= 1'b1;
      end
      if (do_finish) begin
        finish_q[finish_entry_i] <= 1'b0;
      end
      if (do_ack) begin
        id_state_q[ack_id_i]   <= ENV_FREE;
        id_retired_q[ack_id_i] <= 1'b0;
        if ((id_owner_q[ack_id_i] == OWNER_MSHR) && !id_retired_q[ack_id_i]
            && !retiring_id[ack_id_i]) begin
          finish_q[id_entry_q[ack_id_i]] <= 1'b1;
        end
      end
    end
  end

  // Properties of the file
  mdl_mshr_props #(
      .MSHR_ENTRIES   (MSHR_ENTRIES),
      .ONESHOT_ENTRIES(ONESHOT_ENTRIES)
  ) u_props (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .cfg_i         (cfg),
      .miss_req_i    (miss_req),
      .miss_cancel_i (miss_cancel_i),
      .miss_rsp_o    (miss_rsp),
      .port_id_search(u_mshr.port_id_search),
      .port_wb_hit   (u_mshr.port_wb_hit),
      .m_s3_i        (m_s3),
      .lane_line_q   (u_mshr.lane_line_q),
      .beat_arrive_i (beat_arrive),
      .beat_taken_i  (beat_taken),
      .beat_held_i   (beat_held),
      .fill_claim_i  (fill_claim),
      .entry_q       (u_mshr.entry_q),
      .take          (u_mshr.take),
      .reclaim       (u_mshr.reclaim),
      .decide_rsp    (u_mshr.decide_rsp),
      .oneshot_valid (u_mshr.oneshot_valid),
      .oneshot_line  (u_mshr.oneshot_line)
  );

  // ---------------------------------------------------------------------------
  // Requests on the link
  // ---------------------------------------------------------------------------

  // A header goes out only for a line with no read outstanding
  logic second_read;

  always_comb begin
    second_read = 1'b0;
    for (int id = 0; id < ENV_IDS; id++) begin
      if (accept && outstanding(
              id_state_q[id]
          ) && (id_line_q[id] == sel_of_line(
              mshr_req.line
          ))) begin
        second_read = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      one_read_per_line : assert (!second_read);
    end
  end

  // The model sees only IDs 0 to 7
  logic ids_known;

  assign ids_known = (!id_update[0].valid || (32'(id_update[0].id) < ENV_IDS))
                  && (!id_update[1].valid || (32'(id_update[1].id) < ENV_IDS))
                  && (!id_update[2].valid || (32'(id_update[2].id) < ENV_IDS));

  always_comb begin
    if (rst_n) begin
      ids_in_model : assert (ids_known);
    end
  end

  // ---------------------------------------------------------------------------
  // Lemmas that make the properties inductive
  // ---------------------------------------------------------------------------

  localparam logic [1:0] SRC_NONE = 2'd0;
  localparam logic [1:0] SRC_ENTRY = 2'd1;
  localparam logic [1:0] SRC_ONESHOT = 2'd2;

  function automatic logic model_line(line_t line);
    return line == line_of_sel(sel_of_line(line));
  endfunction

  mshr_view_t [   MSHR_ENTRIES-1:0] entries;
  mshr_req_t  [ONESHOT_ENTRIES-1:0] oneshots;
  mshr_req_t                        held;
  logic       [                1:0] held_src;
  mshr_idx_t                        held_idx;

  assign entries  = u_mshr.entry_q;
  assign oneshots = u_mshr.u_issue.oneshot_q;
  assign held     = u_mshr.u_issue.req_q;
  assign held_src = u_mshr.u_issue.src_q;
  assign held_idx = u_mshr.u_issue.src_idx_q;

  // No error is injected, so no check is flipped and every entry keeps good parity
  logic parity_bad;

  always_comb begin
    parity_bad = (u_mshr.errored_q != '0) || (u_mshr.flip_q != '0);
    for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
      if (!u_mshr.written_q[entry] && (u_mshr.parity_q[entry] != ^entries[entry])) begin
        parity_bad = 1'b1;
      end
    end
  end

  // The issue register holds the request of an unsent entry or of a queued one-shot
  logic issue_bad;

  always_comb begin
    issue_bad = held.valid != (held_src != SRC_NONE);
    if (held_src == SRC_ENTRY) begin
      issue_bad = issue_bad || (32'(held_idx) >= MSHR_ENTRIES);
      for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
        if (32'(held_idx) == entry) begin
          issue_bad = issue_bad || !entries[entry].valid
                   || (entries[entry].phase != PHASE_UNSENT)
                   || (held.line != entries[entry].line) || (held.owner != OWNER_MSHR)
                   || (held.entry != held_idx);
        end
      end
    end
    if (held_src == SRC_ONESHOT) begin
      issue_bad = issue_bad || (32'(held_idx) >= ONESHOT_ENTRIES);
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        if (32'(held_idx) == slot) begin
          issue_bad = issue_bad || !oneshots[slot].valid || (held.line != oneshots[slot].line)
                   || (held.owner != oneshots[slot].owner) || (held.op != oneshots[slot].op);
        end
      end
    end
    if (held_src == 2'd3) begin
      issue_bad = 1'b1;
    end
    if (held.valid && !model_line(held.line)) begin
      issue_bad = 1'b1;
    end
  end

  // Entries that have sent own exactly one outstanding ID, until its CompAck or an early
  // retire
  logic entry_bad;

  always_comb begin
    logic [ENV_ID_W-1:0] id;
    entry_bad = 1'b0;
    for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
      id = entries[entry].id[ENV_ID_W-1:0];
      if (entries[entry].valid && !model_line(entries[entry].line)) begin
        entry_bad = 1'b1;
      end
      if (!entries[entry].valid && finish_q[entry]) begin
        entry_bad = 1'b1;
      end
      if (finish_q[entry] && !(entries[entry].phase inside {PHASE_SENT, PHASE_FILL})) begin
        entry_bad = 1'b1;
      end

      // An entry still in PHASE_SENT at its CompAck adopted a fill that had passed, and only
      // demands adopt
      if (finish_q[entry] && (entries[entry].phase == PHASE_SENT) && !entries[entry].demand) begin
        entry_bad = 1'b1;
      end
      if (entries[entry].valid && (entries[entry].phase != PHASE_UNSENT)
          && (32'(entries[entry].id) >= ENV_IDS)) begin
        entry_bad = 1'b1;
      end
      if (entries[entry].valid && (entries[entry].phase != PHASE_UNSENT) && !finish_q[entry]) begin
        if (!outstanding(
                id_state_q[id]
            ) || (id_owner_q[id] != OWNER_MSHR) || (32'(id_entry_q[id]) != entry) ||
                (id_line_q[id] != sel_of_line(
                entries[entry].line
            ))) begin
          entry_bad = 1'b1;
        end
        // An ID whose entry retired early is never owned again, even by a reuse of the entry
        if (id_retired_q[id]) begin
          entry_bad = 1'b1;
        end
        // Only a demand that adopted an arrived untracked fill is sent with its data in
        if ((entries[entry].phase == PHASE_SENT) && (id_state_q[id] == ENV_DATA)
            && !entries[entry].demand) begin
          entry_bad = 1'b1;
        end
        if ((entries[entry].phase == PHASE_ARRIVE)
            && ((id_state_q[id] != ENV_DATA) || id_passed_q[id])) begin
          entry_bad = 1'b1;
        end
        if ((entries[entry].phase == PHASE_FILL)
            && ((id_state_q[id] != ENV_DATA) || !id_passed_q[id])) begin
          entry_bad = 1'b1;
        end
      end
    end
  end

  // Outstanding IDs: one per line, an owning entry for a tracked one, and no entry or
  // one-shot of the line for an untracked one or one whose entry retired early
  logic id_bad;

  always_comb begin
    id_bad = 1'b0;
    for (int id = 0; id < ENV_IDS; id++) begin
      if (!(id_state_q[id] inside {ENV_FREE, ENV_SENT, ENV_DATA})
          || ((id_state_q[id] == ENV_SENT) && id_passed_q[id])) begin
        id_bad = 1'b1;
      end
      // Only a tracked ID with its Data passed can have its entry retire before the CompAck
      if (id_retired_q[id] && ((id_state_q[id] != ENV_DATA) || !id_passed_q[id]
                               || (id_owner_q[id] != OWNER_MSHR))) begin
        id_bad = 1'b1;
      end
      if (outstanding(id_state_q[id])) begin
        for (int other = id + 1; other < ENV_IDS; other++) begin
          if (outstanding(id_state_q[other]) && (id_line_q[id] == id_line_q[other])) begin
            id_bad = 1'b1;
          end
        end
        if ((id_owner_q[id] == OWNER_MSHR) && !id_retired_q[id]) begin
          for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
            if (32'(id_entry_q[id]) == entry) begin
              id_bad = id_bad || !entries[entry].valid || (entries[entry].phase == PHASE_UNSENT)
                    || (32'(entries[entry].id) != id) || finish_q[entry];
            end
          end
        end else if (off_entry(id_owner_q[id]) || id_retired_q[id]) begin
          // A line whose entry retired early stays busy to the lanes until the CompAck, so it
          // gets no new entry
          for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
            if (entries[entry].valid && (sel_of_line(entries[entry].line) == id_line_q[id])) begin
              id_bad = 1'b1;
            end
          end
        end else begin
          id_bad = 1'b1;
        end
        for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
          if (entries[entry].valid && (entries[entry].phase == PHASE_UNSENT) && (sel_of_line(
                  entries[entry].line
              ) == id_line_q[id])) begin
            id_bad = 1'b1;
          end
        end
        for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
          if (oneshots[slot].valid && (sel_of_line(oneshots[slot].line) == id_line_q[id])) begin
            id_bad = 1'b1;
          end
        end
      end
    end
    if (held_valid_q && (id_state_q[held_id_q] != ENV_SENT)) begin
      id_bad = 1'b1;
    end
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      if (oneshots[slot].valid && (!model_line(
              oneshots[slot].line
          ) || (oneshots[slot].owner == OWNER_MSHR) || (oneshots[slot].owner == OWNER_WB))) begin
        id_bad = 1'b1;
      end
    end
  end

  // The file's S3 lines are the ones the lanes moved on
  logic lane_bad;

  always_comb begin
    lane_bad = 1'b0;
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      if ((u_mshr.lane_line_q[lane].valid != lane_s3_valid_q[lane])
          || (u_mshr.lane_line_q[lane].line != line_of_sel(
              lane_s3_line_q[lane]
          ))) begin
        lane_bad = 1'b1;
      end
    end
  end

  // A lane's S2 results, once corrected by the records of the last decisions, equal a search
  // of the file made now, and its registered line compares equal those of the lines it holds
  logic search_bad;

  always_comb begin
    search_bad = 1'b0;
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      if (lane_s3_valid_q[lane]) begin
        for (int entry = 0; entry < MSHR_ENTRIES; entry++) begin
          if (u_mshr.u_search.lane_entry_hit[lane][entry] != (entries[entry].valid
              && (entries[entry].line == line_of_sel(
                  lane_s3_line_q[lane]
              )))) begin
            search_bad = 1'b1;
          end
        end
        for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
          if (u_mshr.u_search.lane_oneshot_hit[lane][slot] != (u_mshr.oneshot_valid[slot]
              && (u_mshr.oneshot_line[slot] == line_of_sel(
                  lane_s3_line_q[lane]
              )))) begin
            search_bad = 1'b1;
          end
        end
        for (int other = 0; other < NUM_CORE_LANES; other++) begin
          if (lane_s3_valid_q[other] && (u_mshr.u_search.lane_same_q[lane][other]
              != (line_of_sel(lane_s3_line_q[lane]) == line_of_sel(lane_s3_line_q[other])))) begin
            search_bad = 1'b1;
          end
        end
      end
    end
  end

  // The ID a lane found is outstanding on its line, with the owner it had unless a demand has
  // adopted it since, and every outstanding ID held off an entry on the line is found
  logic id_search_bad;

  always_comb begin
    id_search_t                found;
    logic       [ENV_ID_W-1:0] id;
    id_search_bad = 1'b0;
    for (int lane = 0; lane < NUM_CORE_LANES; lane++) begin
      found = u_mshr.u_search.lane_id_hit[lane];
      id    = found.id[ENV_ID_W-1:0];
      if (found.hit && ((32'(found.id) >= ENV_IDS) || !outstanding(
              id_state_q[id]
          ) || (id_line_q[id] != lane_s3_line_q[lane]) || (off_entry(
              id_owner_q[id]
          ) && (found.owner != id_owner_q[id])))) begin
        id_search_bad = 1'b1;
      end
      for (int other = 0; other < ENV_IDS; other++) begin
        if (lane_s3_valid_q[lane] && !found.hit && outstanding(
                id_state_q[other]
            ) && off_entry(
                id_owner_q[other]
            ) && (id_line_q[other] == lane_s3_line_q[lane])) begin
          id_search_bad = 1'b1;
        end
      end
    end
  end

  // Every lemma held in the previous cycle. Each lemma task asserts only its own lemmas and
  // assumes this, which the other tasks prove, so no task assumes a lemma in the cycle that it
  // checks.
  localparam int unsigned NUM_LEMMAS = 11;

  logic [NUM_LEMMAS-1:0] lemma_failed;
  logic [NUM_LEMMAS-1:0] lemma_failed_q;

  assign lemma_failed = {
    u_props.duplicate_entry,
    u_props.duplicate_request,
    second_read,
    !ids_known,
    parity_bad,
    issue_bad,
    entry_bad,
    id_bad,
    lane_bad,
    search_bad,
    id_search_bad
  };

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      lemma_failed_q <= '0;
    end else begin
      lemma_failed_q <= lemma_failed;
    end
  end

  always_comb begin
    if (rst_n) begin
      lemmas_held_before : assume (lemma_failed_q == '0);
    end
  end

  always_comb begin
    if (rst_n) begin
      entries_keep_parity : assert (!parity_bad);
      issue_register_held : assert (!issue_bad);
      entries_own_their_ids : assert (!entry_bad);
      ids_match_entries : assert (!id_bad);
      lanes_match_model : assert (!lane_bad);
      searches_match_file : assert (!search_bad);
      id_searches_match_model : assert (!id_search_bad);
    end
  end

endmodule
