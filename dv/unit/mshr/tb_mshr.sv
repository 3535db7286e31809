// MSHR file and retry queue against link, fill, write-back, lane and retry-queue models
module tb_mshr
  import mdl_pkg::*;
  import mdl_ras_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = 16,
    parameter int unsigned RQ_ENTRIES   = 32
);


  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned READ_IDS = WB_ID_BASE;
  localparam int unsigned PREFETCH_ID_CAP = WB_ID_BASE - MSHR_ENTRIES;
  localparam int unsigned NUM_TAGS = 256;
  localparam int unsigned LINE_POOL = 160;
  localparam int unsigned DRAIN_CYCLES = 20000;

  // Fill pipeline offsets from the first beat
  // The pass claims its entry in its S3, as the fill unit does
  localparam int FILL_PASS = 2;
  localparam int FILL_CLAIM = 2;
  localparam int FILL_VIEW = 3;
  localparam int FILL_RETIRE = 5;
  localparam int FILL_DONE = 6;

  logic                                clk;
  logic                                rst_n;

  cfg_t                                cfg;
  miss_req_t      [NUM_MISS_PORTS-1:0] miss_req;
  logic           [NUM_MISS_PORTS-1:0] miss_cancel;
  miss_rsp_t      [NUM_MISS_PORTS-1:0] miss_rsp;
  id_search_t     [NUM_MISS_PORTS-1:0] id_search;
  logic           [NUM_MISS_PORTS-1:0] wb_hit;
  logic           [NUM_CORE_LANES-1:0] rq_hit;
  rq_push_t       [NUM_MISS_PORTS-1:0] rq_push;
  logic           [        RQ_IDX_W:0] rq_free_cnt;
  logic                                rq_waiters;
  mshr_cmd_t                           entry_freed;
  m_s3_t                               m_s3;
  logic                                m_hit;
  mshr_idx_t                           m_entry;
  way_mask_t                           busy_ways;
  mshr_idx_t                           view_idx;
  mshr_view_t                          view;
  mshr_cmd_t                           fill_claim;
  mshr_cmd_t                           claim_drive;
  mshr_idx_t                           view_idx_now;
  logic                                pass_by_search;
  mshr_cmd_t                           fill_reissue;
  mshr_cmd_t                           fill_retire;
  req_sent_t                           beat_arrive;
  id_event_t                           beat_taken;
  id_event_t                           beat_held;
  pend_st_t                            pend_st;
  mshr_req_t                           mshr_req;
  logic                                mshr_req_ready;
  req_sent_t                           req_sent;
  id_update_t     [NUM_MISS_PORTS-1:0] id_update;
  logic           [            ID_W:0] untracked_cnt;
  logic           [            ID_W:0] free_ids;
  perf_evt_t                           perf;
  id_event_t                           id_done;
  line_event_t                         line_release;
  rq_inj_t                             inj;
  logic                                inj_error;
  logic                                inj_ready;
  rq_inj_t                             st_inj;
  logic                                st_inj_error;
  logic                                st_inj_ready;
  logic                                view_error;
  ras_entry_evt_t                      mshr_par;
  ras_entry_evt_t                      rq_par;
  inj_t                                mshr_inj;
  inj_t                                rq_inj_ctrl;
  logic                                mshr_inj_done;
  logic                                rq_inj_done;

  // Early search inputs
  line_event_t    [NUM_CORE_LANES-1:0] lane_line;
  id_search_t     [NUM_CORE_LANES-1:0] lane_id_search;
  logic           [NUM_CORE_LANES-1:0] lane_wb_hit;
  id_event_t                           ack_queued;
  miss_req_t      [NUM_MISS_PORTS-1:0] early_held;

  mdl_mshr #(
      .NUM_SETS    (NUM_SETS_DEF),
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .RQ_ENTRIES  (RQ_ENTRIES)
  ) u_mshr (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cfg_i           (cfg),
      .miss_req_i      (miss_req),
      .miss_cancel_i   (miss_cancel),
      .miss_rsp_o      (miss_rsp),
      .lane_line_i     (lane_line),
      .lane_id_search_i(lane_id_search),
      .lane_wb_hit_i   (lane_wb_hit),
      .ack_queued_i    (ack_queued),
      .rq_hit_i        (rq_hit),
      .rq_push_o       (rq_push),
      .rq_free_cnt_i   (rq_free_cnt),
      .rq_waiters_i    (rq_waiters),
      .entry_freed_o   (entry_freed),
      .m_s3_i          (m_s3),
      .m_hit_o         (m_hit),
      .m_entry_o       (m_entry),
      .busy_ways_o     (busy_ways),
      .view_idx_i      (view_idx_now),
      .view_o          (view),
      .view_error_o    (view_error),
      .fill_claim_i    (fill_claim),
      .fill_reissue_i  (fill_reissue),
      .fill_retire_i   (fill_retire),
      .beat_arrive_i   (beat_arrive),
      .beat_taken_i    (beat_taken),
      .beat_held_i     (beat_held),
      .pend_st_o       (pend_st),
      .mshr_req_o      (mshr_req),
      .mshr_req_ready_i(mshr_req_ready),
      .req_sent_i      (req_sent),
      .id_update_o     (id_update),
      .untracked_cnt_i (untracked_cnt),
      .free_ids_i      (free_ids),
      .perf_o          (perf),
      .ras_par_o       (mshr_par),
      .inj_i           (mshr_inj),
      .inj_done_o      (mshr_inj_done)
  );

  mdl_rq #(
      .RQ_ENTRIES(RQ_ENTRIES)
  ) u_rq (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .push_i        (rq_push),
      .free_cnt_o    (rq_free_cnt),
      .waiters_o     (rq_waiters),
      .entry_freed_i (entry_freed),
      .id_done_i     (id_done),
      .line_release_i(line_release),
      .inj_o         (inj),
      .inj_error_o   (inj_error),
      .inj_ready_i   (inj_ready),
      .st_inj_o      (st_inj),
      .st_inj_error_o(st_inj_error),
      .st_inj_ready_i(st_inj_ready),
      .ras_par_o     (rq_par),
      .inj_i         (rq_inj_ctrl),
      .inj_done_o    (rq_inj_done)
  );

  // An untracked fill's pass views and claims the entry that the maintenance-lane search finds,
  // in the same cycle, as the fill unit does
  always_comb begin
    view_idx_now = pass_by_search ? m_entry : view_idx;
    fill_claim   = claim_drive;
    if (pass_by_search && m_hit) begin
      fill_claim.valid = 1'b1;
      fill_claim.idx   = m_entry;
    end
  end

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Bookkeeping
  // ---------------------------------------------------------------------------

  string       test_name;
  miss_mode_e  mode;
  int          cycle;
  int unsigned errors;
  int unsigned decisions;

  function automatic void fail(string what);
    errors++;
    if (errors <= 30) begin
      $error("cycle %0d: %s", cycle, what);
    end
  endfunction

  // Knobs
  int ready_percent;
  int inject_ready_percent;
  int latency_min;
  int latency_max;
  bit responses_on;
  bit generate_on;
  int generate_percent;
  int evict_percent;
  int grant_shared_percent;
  int beat_hold_percent;

  // Sums of the event outputs
  int sum_full;
  int sum_untracked;
  int sum_l2;
  int sum_reclaim;
  int sum_d2p;
  int sum_rq_retry;
  int sum_pf_drop;

  // ---------------------------------------------------------------------------
  // Link model: IDs, headers and responses
  // ---------------------------------------------------------------------------

  typedef struct {
    bit        busy;
    bit        started;
    bit        oneshot;
    line_t     line;
    owner_e    owner;
    mshr_idx_t entry;
    req_op_e   op;
    bit        demand;
    int        due;
  } link_id_t;

  link_id_t link_ids        [READ_IDS];
  int       header_count;
  int       oneshot_headers;

  // A fill's first beat is taken from the response channel in cycle taken and
  // reaches the fill buffer in cycle start, its owner read then
  typedef struct {
    int        taken;
    int        start;
    int        id;
    owner_e    owner;
    mshr_idx_t entry;
    bit        has_entry;
    line_t     line;
    bit        unique_grant;
    bit        reissue;
  } fill_t;

  fill_t fills[$];
  int    last_start;
  int    forced_id;
  int    forced_cycle;
  int    forced_hold;
  int    sent_id;

  function automatic int lowest_free_id();
    for (int id = 0; id < READ_IDS; id++) begin
      if (!link_ids[id].busy) begin
        return id;
      end
    end
    return -1;
  endfunction

  function automatic bit off_entry(owner_e owner);
    return owner == OWNER_UNTRACKED || owner == OWNER_L2;
  endfunction

  function automatic int outstanding_off_entry(line_t line);
    for (int id = 0; id < READ_IDS; id++) begin
      if (link_ids[id].busy && off_entry(link_ids[id].owner) && link_ids[id].line == line) begin
        return id;
      end
    end
    return -1;
  endfunction

  // ---------------------------------------------------------------------------
  // Cache, write-back buffer and lane models
  // ---------------------------------------------------------------------------

  bit    installed [line_t];
  int    wb_release_at [line_t];
  line_t line_pool [LINE_POOL];

  typedef struct {
    bit      live;
    int      state;
    mem_op_t op;
    bit      write;
  } demand_t;

  // Demand states
  localparam int D_FREE = 0;
  localparam int D_WAIT = 1;
  localparam int D_MSHR = 2;
  localparam int D_QUEUED = 3;
  localparam int D_RESEND = 4;

  demand_t demands      [NUM_TAGS];
  int      demands_live;
  int      demands_done;
  bit      store_live;

  typedef struct {
    int        ready_at;
    miss_req_t req;
  } resend_t;

  resend_t   resend     [             $];
  miss_req_t staged     [NUM_MISS_PORTS];
  bit        staged_any;

  function automatic line_t line_at(int index);
    return line_pool[index];
  endfunction

  function automatic int free_tag();
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      if (!demands[tag].live) begin
        return tag;
      end
    end
    return -1;
  endfunction

  function automatic miss_req_t make_miss(op_kind_e kind, line_t line, int tag, bit retried);
    miss_req_t req;
    req = '0;
    req.valid = 1'b1;
    req.op.kind = kind;
    req.op.tag = 8'(tag);
    req.op.paddr = {line, 3'($urandom_range(7)), 3'($urandom_range(7))};
    req.op.size = size_e'($urandom_range(3));
    req.op.sign = 1'($urandom_range(1));
    req.op.data = {$urandom(), $urandom()};
    req.op.mask = 8'($urandom_range(1, 255));
    req.op.retried = retried;
    req.op.port = (kind == OP_STORE || kind == OP_RFO) ? 2'($urandom_range(1)) :
        2'($urandom_range(2));
    req.lane           = (kind == OP_STORE || kind == OP_RFO) ? LANE_W'(3 + req.op.port) :
                                                                 LANE_W'(req.op.port);
    req.write = kind == OP_STORE || kind == OP_RFO;
    return req;
  endfunction

  // A new demand gets a tag that no other live demand holds
  function automatic miss_req_t new_demand(op_kind_e kind, line_t line);
    int        tag;
    miss_req_t req;
    tag                = free_tag();
    req                = make_miss(kind, line, tag, 1'b0);
    demands[tag].live  = 1'b1;
    demands[tag].state = D_WAIT;
    demands[tag].op    = req.op;
    demands[tag].write = kind == OP_STORE;
    demands_live++;
    if (kind == OP_STORE) begin
      store_live = 1'b1;
    end
    return req;
  endfunction

  function automatic void complete_demand(int tag, string how);
    if (!demands[tag].live) begin
      fail($sformatf("demand tag %0d completed twice (%s)", tag, how));
      return;
    end
    demands[tag].live = 1'b0;
    demands_live--;
    demands_done++;
    if (demands[tag].op.kind == OP_STORE) begin
      store_live = 1'b0;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model of the MSHR entries, kept from the decisions, and of the retry queue
  // ---------------------------------------------------------------------------

  typedef struct {
    bit    valid;
    line_t line;
    bit    demand;
    int    phase;
    id_t   id;
    int    tags[MAX_MERGED];
    int    num_tags;
    bit    has_store;
    int    store_tag;
    bit    bad;
  } model_entry_t;

  localparam int P_UNSENT = 0;
  localparam int P_SENT = 1;
  localparam int P_ARRIVE = 2;
  localparam int P_FILL = 3;

  model_entry_t entries[MSHR_ENTRIES];

  function automatic model_entry_t no_entry();
    model_entry_t entry;
    entry.valid     = 1'b0;
    entry.line      = '0;
    entry.demand    = 1'b0;
    entry.phase     = P_UNSENT;
    entry.id        = '0;
    entry.num_tags  = 0;
    entry.has_store = 1'b0;
    entry.store_tag = 0;
    entry.bad       = 1'b0;
    for (int slot = 0; slot < MAX_MERGED; slot++) begin
      entry.tags[slot] = 0;
    end
    return entry;
  endfunction

  typedef struct {
    mem_op_t  op;
    rq_wait_e kind;
    id_t      wait_id;
    bit       awake;
    bit       bad;
  } model_rq_t;

  model_rq_t   rq_model     [$];
  // The two-entry load buffer, oldest first, and the STORE's place
  model_rq_t   rq_slots     [$];
  model_rq_t   st_slots     [$];
  id_event_t   last_id_done;
  line_event_t last_release;

  // What the decision of each port must satisfy, made in the decision cycle
  typedef struct {
    bit        valid;
    miss_req_t req;
    bit        entry_hit;
    int        entry;
    bit        bypass;
    int        loads_before;
    bit        leader;
    int        leader_port;
    bit        wb;
    int        off_id;
    owner_e    off_owner;
  } expect_t;

  expect_t    expect_q                 [NUM_MISS_PORTS];

  // A freed entry raised while demands wait for entries is held for a retried miss, until a
  // retried miss or a hit of one lets it go or the hold runs out
  int         held_since               [  MSHR_ENTRIES];
  int         last_release_event;
  // Reclaimable entries of the previous cycle's decisions, lowest first. An entry that the
  // issue logic chooses in the decision cycle is still one of them.
  int         eligible_next            [             $];
  int         beat_kept_next           [             $];
  int         beat_kept_reclaims;
  id_update_t updates_q                [NUM_MISS_PORTS];
  int         busy_at_decision;
  int         prefetch_ids_at_decision;

  // ---------------------------------------------------------------------------
  // Drive: inputs of one cycle
  // ---------------------------------------------------------------------------

  // A maintenance-lane operation of a test, shown when no fill passes
  m_s3_t      probe;
  way_mask_t  probe_busy;
  logic       probe_hit;
  mshr_idx_t  probe_entry;

  task automatic drive_cycle();
    int misses;

    parity_drive();

    miss_req       = '0;
    id_search      = '0;
    wb_hit         = '0;
    rq_hit         = '0;
    m_s3           = '0;
    view_idx       = '0;
    claim_drive    = '0;
    pass_by_search = 1'b0;
    fill_reissue   = '0;
    fill_retire    = '0;
    beat_arrive    = '0;
    beat_taken     = '0;
    beat_held      = '0;
    req_sent       = '0;
    id_done        = '0;
    line_release   = '0;
    cfg.mode       = mode;

    // Registered link counts
    untracked_cnt  = '0;
    free_ids       = '0;
    for (int id = 0; id < READ_IDS; id++) begin
      if (link_ids[id].busy && off_entry(link_ids[id].owner)) begin
        untracked_cnt++;
      end
      if (!link_ids[id].busy) begin
        free_ids++;
      end
    end
    // The link counts an owner change one cycle after it takes it
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (updates_q[port].valid && link_ids[int'(updates_q[port].id)].busy) begin
        if (off_entry(updates_q[port].owner)) begin
          untracked_cnt--;
        end else begin
          untracked_cnt++;
        end
      end
    end

    // Header channel
    mshr_req_ready = ($urandom_range(99) < ready_percent) && (lowest_free_id() >= 0);
    sent_id        = lowest_free_id();
    if (mshr_req.valid && mshr_req_ready) begin
      req_sent.valid = 1'b1;
      req_sent.entry = mshr_req.entry;
      req_sent.id    = id_t'(sent_id);
    end

    // Responses: the link's register holds one flit, so a first beat is taken only after the
    // last one reached the fill buffer and its second beat was taken with it
    if ((forced_cycle == cycle) && (forced_id >= 0)) begin
      start_fill(forced_id, forced_hold);
    end else if (responses_on && (last_start + 1 <= cycle)) begin
      int pick;
      pick = -1;
      for (int id = 0; id < READ_IDS; id++) begin
        if (link_ids[id].busy && !link_ids[id].started && link_ids[id].op != REQ_READ_L2 &&
            link_ids[id].due <= cycle && (pick < 0 || link_ids[id].due < link_ids[pick].due)) begin
          pick = id;
        end
      end
      if (pick >= 0) begin
        start_fill(pick, ($urandom_range(99) < beat_hold_percent) ? $urandom_range(1, 3) : 0);
      end
    end

    foreach (fills[index]) begin
      int offset;
      int id;
      offset = cycle - fills[index].start;
      id     = fills[index].id;
      if (cycle == fills[index].taken) begin
        beat_taken.valid = 1'b1;
        beat_taken.id    = id_t'(id);
      end else if (offset < 0) begin
        beat_held.valid = 1'b1;
        beat_held.id    = id_t'(id);
      end
      if (offset == 0) begin
        fills[index].owner = link_ids[id].owner;
        fills[index].entry = link_ids[id].entry;
      end
      if (offset == 0 && fills[index].owner == OWNER_MSHR) begin
        beat_arrive.valid = 1'b1;
        beat_arrive.entry = fills[index].entry;
        beat_arrive.id    = id_t'(fills[index].id);
      end
      if (offset == FILL_PASS) begin
        m_s3.valid = 1'b1;
        m_s3.kind  = MOP_FILL;
        m_s3.line  = fills[index].line;
        m_s3.set   = fills[index].line[SET_W-1:0];
        // A tracked fill views and claims its own entry, an untracked one the entry that the
        // maintenance-lane search finds for its line
        if (fills[index].owner == OWNER_MSHR) begin
          fills[index].has_entry = 1'b1;
          view_idx               = fills[index].entry;
        end else begin
          pass_by_search = 1'b1;
        end
      end
      if (offset == FILL_CLAIM && fills[index].has_entry) begin
        claim_drive.valid = 1'b1;
        claim_drive.idx   = fills[index].entry;
      end
      if (offset == FILL_VIEW && fills[index].has_entry) begin
        view_idx = fills[index].entry;
      end
      if (offset == FILL_RETIRE && fills[index].has_entry) begin
        if (fills[index].reissue) begin
          fill_reissue.valid = 1'b1;
          fill_reissue.idx   = fills[index].entry;
        end else begin
          fill_retire.valid = 1'b1;
          fill_retire.idx   = fills[index].entry;
        end
      end
      if (offset == FILL_DONE) begin
        id_done.valid = 1'b1;
        id_done.id    = id_t'(fills[index].id);
      end
    end

    if (probe.valid && !m_s3.valid) begin
      m_s3 = probe;
    end

    // L2Ack in a cycle without a fill's CompAck
    if (responses_on && !id_done.valid) begin
      for (int id = 0; id < READ_IDS; id++) begin
        if (!id_done.valid && link_ids[id].busy && link_ids[id].op == REQ_READ_L2 &&
            link_ids[id].due <= cycle) begin
          id_done.valid = 1'b1;
          id_done.id    = id_t'(id);
        end
      end
    end

    // Write-back buffer releases, one a cycle
    foreach (wb_release_at[line]) begin
      if (!line_release.valid && wb_release_at[line] <= cycle) begin
        line_release.valid = 1'b1;
        line_release.line  = line;
      end
    end

    inj_ready    = $urandom_range(99) < inject_ready_percent;
    st_inj_ready = $urandom_range(99) < inject_ready_percent;

    // Misses: staged ones, else resends and new traffic
    misses = 0;
    if (staged_any) begin
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        miss_req[port] = staged[port];
        staged[port]   = '0;
      end
      staged_any = 1'b0;
    end else begin
      for (int index = 0; index < resend.size() && misses < NUM_MISS_PORTS; index++) begin
        if (resend[index].ready_at <= cycle) begin
          miss_req_t req;
          req = resend[index].req;
          if (installed.exists(line_of(req.op.paddr))) begin
            hit_demand(req);
            resend.delete(index);
            index--;
          end else begin
            miss_req[misses] = req;
            misses++;
            resend.delete(index);
            index--;
          end
        end
      end
      if (generate_on) begin
        for (int attempt = 0; attempt < NUM_MISS_PORTS; attempt++) begin
          if (misses < NUM_MISS_PORTS && $urandom_range(99) < generate_percent) begin
            miss_req_t req;
            line_t     line;
            int        pick;
            line = line_at($urandom_range(LINE_POOL - 1));
            pick = $urandom_range(99);
            if (pick < 55 && demands_live < NUM_TAGS - 8) begin
              req = new_demand(OP_LOAD, line);
            end else if (pick < 65 && !store_live && demands_live < NUM_TAGS - 8) begin
              req = new_demand(OP_STORE, line);
            end else if (pick < 85) begin
              req = make_miss(OP_PREFETCH, line, 0, 1'b0);
            end else begin
              req = make_miss(OP_RFO, line, 0, 1'b0);
            end
            if (installed.exists(line)) begin
              if (req.op.kind inside {OP_LOAD, OP_STORE}) begin
                hit_demand(req);
              end
            end else begin
              miss_req[misses] = req;
              misses++;
            end
          end
        end
      end
      // Shuffle the ports so that demands and prefetches come in any order
      for (int port = NUM_MISS_PORTS - 1; port > 0; port--) begin
        int        other;
        miss_req_t swap;
        other           = $urandom_range(port);
        swap            = miss_req[port];
        miss_req[port]  = miss_req[other];
        miss_req[other] = swap;
      end
    end

    // Searches of the link and the write-back buffer
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_req[port].valid) begin
        line_t line;
        int    id;
        line = line_of(miss_req[port].op.paddr);
        id   = outstanding_off_entry(line);
        if (id >= 0) begin
          id_search[port].hit          = 1'b1;
          id_search[port].id           = id_t'(id);
          id_search[port].owner        = link_ids[id].owner;
          id_search[port].grant_unique = link_ids[id].op == REQ_READ_UNIQUE;
        end
        wb_hit[port] = wb_release_at.exists(line);
      end
    end

    show_early();
  endtask

  function automatic bit line_filling(line_t line);
    foreach (fills[index]) begin
      if (fills[index].line == line && cycle >= fills[index].start) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // The misses made in this cycle are the lanes' S2 operations, searched now, and reach the
  // file as misses in the next cycle. A lane holds one operation, so a second miss for a lane
  // goes back to the resend list, or is dropped if it is a prefetch or an RFO.
  task automatic show_early();
    miss_req_t [NUM_MISS_PORTS-1:0] made;
    int                             count;
    lane_line      = '0;
    lane_id_search = '0;
    lane_wb_hit    = '0;
    ack_queued     = id_done;
    made           = '0;
    count          = 0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_req[port].valid) begin
        int    lane;
        line_t line;
        lane = int'(miss_req[port].lane);
        line = line_of(miss_req[port].op.paddr);
        // A miss whose lane is taken moves to a free lane of its kind, so that directed tests
        // keep their misses in one cycle
        if (lane_line[lane].valid) begin
          int first;
          int last;
          first = (lane < NUM_LD_PORTS) ? 0 : NUM_LD_PORTS;
          last  = (lane < NUM_LD_PORTS) ? NUM_LD_PORTS - 1 : NUM_CORE_LANES - 1;
          for (int other = first; other <= last; other++) begin
            if (lane_line[lane].valid && !lane_line[other].valid) begin
              lane = other;
            end
          end
          miss_req[port].lane = LANE_W'(lane);
        end
        // A lane op whose line has a fill under way replays, as the pipe does from the pass's S1
        // until the CompAck
        if (lane_line[lane].valid || line_filling(line)) begin
          if (miss_req[port].op.kind inside {OP_LOAD, OP_STORE}) begin
            resend_t again;
            again.ready_at = cycle + 1;
            again.req      = miss_req[port];
            resend.push_back(again);
          end
        end else begin
          lane_line[lane].valid = 1'b1;
          lane_line[lane].line = line;
          lane_id_search[lane] = id_search[port];
          lane_wb_hit[lane] = wb_hit[port] && !(line_release.valid && line_release.line == line);
          made[count] = miss_req[port];
          count++;
        end
      end
    end
    // A held miss whose line was installed by a fill pass in the meantime hits instead, as the
    // pipe replays a lane op that meets a fill between its pass and its CompAck
    miss_req = '0;
    count    = 0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (early_held[port].valid) begin
        if (installed.exists(line_of(early_held[port].op.paddr))) begin
          hit_demand(early_held[port]);
        end else begin
          miss_req[count] = early_held[port];
          count++;
        end
      end
    end
    early_held = made;

    // The checks read the searches of the misses the file sees now
    id_search  = '0;
    wb_hit     = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_req[port].valid) begin
        line_t line;
        int    id;
        line = line_of(miss_req[port].op.paddr);
        id   = outstanding_off_entry(line);
        if (id >= 0) begin
          id_search[port].hit          = 1'b1;
          id_search[port].id           = id_t'(id);
          id_search[port].owner        = link_ids[id].owner;
          id_search[port].grant_unique = link_ids[id].op == REQ_READ_UNIQUE;
        end
        wb_hit[port] = wb_release_at.exists(line);
      end
    end
  endtask

  task automatic start_fill(int id, int hold);
    fill_t fill;
    fill.taken = cycle;
    fill.start = cycle + 1 + hold;
    fill.id = id;
    fill.owner = link_ids[id].owner;
    fill.entry = link_ids[id].entry;
    fill.has_entry = 1'b0;
    fill.line = link_ids[id].line;
    fill.unique_grant = (link_ids[id].op == REQ_READ_UNIQUE) ||
        ($urandom_range(99) >= grant_shared_percent);
    fill.reissue = 1'b0;
    fills.push_back(fill);
    link_ids[id].started = 1'b1;
    last_start           = fill.start;
  endtask

  // A demand whose line is present completes in its lane
  task automatic hit_demand(miss_req_t req);
    int tag;
    if (!(req.op.kind inside {OP_LOAD, OP_STORE})) begin
      return;
    end
    tag = int'(req.op.tag);
    if (req.op.retried) begin
      rq_hit[req.lane] = 1'b1;
    end
    complete_demand(tag, "hit");
  endtask

  // ---------------------------------------------------------------------------
  // Observe: outputs of the cycle, checks and the model's edge
  // ---------------------------------------------------------------------------

  task automatic observe_cycle();
    probe_busy  = busy_ways;
    probe_hit   = m_hit;
    probe_entry = m_entry;
    apply_decisions();
    inject_pick();
    check_limits();
    expect_decisions();
    link_edge();
    fill_edge();
    rq_edge();
    lane_edge();
    sum_events();
    parity_edge();
  endtask

  // ---------------------------------------------------------------------------
  // Parity errors: a flipped check bit of a live entry, and a flipped bit in a retry-queue
  // entry, each expected to come out as one record
  // ---------------------------------------------------------------------------

  typedef struct {
    int    index;
    line_t line;
  } record_t;

  bit                           parity_on;
  int                           parity_period;
  int                           mshr_flip;
  int                           mshr_flips        [$];
  int                           burst_count;
  int                           rq_flip;
  record_t                      mshr_records      [$];
  record_t                      rq_records        [$];
  int                           mshr_record_count;
  int                           rq_record_count;

  // Injections through the register port, pulsed for one cycle. An injected MSHR entry fails
  // its check at the first edge at which it is not written, unless it is freed first.
  bit                           inject_on;
  int                           mshr_inj_pick;
  bit                           rq_inj_pulse;
  bit        [MSHR_ENTRIES-1:0] inj_pending;
  bit        [MSHR_ENTRIES-1:0] inj_due;
  line_t     [MSHR_ENTRIES-1:0] inj_line;
  int                           mshr_inj_count;
  int                           rq_inj_count;

  // Values forced for one cycle, kept static for the force
  logic      [MSHR_ENTRIES-1:0] forced_parity;
  rq_entry_t [  RQ_ENTRIES-1:0] forced_queue;

  // Flips are forced while the engine drives, and let go when it observes, before the edge
  task automatic parity_drive();
    mshr_flip     = -1;
    rq_flip       = -1;
    mshr_inj_pick = -1;
    rq_inj_pulse  = 1'b0;
    mshr_inj      = '0;
    rq_inj_ctrl   = '0;
    if (inject_on && parity_on && (cycle % parity_period) == parity_period / 2 &&
        inj_pending == '0 && inj_due == '0) begin
      if ($urandom_range(1)) begin
        mshr_inj              = '0;
        mshr_inj.arm          = 1'b1;
        mshr_inj.target       = INJ_QUEUE;
        mshr_inj.target_queue = INJ_MSHR;
        mshr_inj.double_bit   = 1'($urandom_range(1));
      end else begin
        rq_inj_ctrl              = '0;
        rq_inj_ctrl.arm          = 1'b1;
        rq_inj_ctrl.target       = INJ_QUEUE;
        rq_inj_ctrl.target_queue = INJ_RQ;
        rq_inj_pulse             = 1'b1;
      end
    end
    if (!parity_on || (cycle % parity_period) != 0) begin
      return;
    end
    mshr_flips.delete();
    if ($urandom_range(1)) begin
      int live[$];
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (entries[idx].valid && !entries[idx].bad && entries[idx].phase != P_FILL &&
            !u_mshr.written_q[idx]) begin
          live.push_back(idx);
        end
      end
      // Now and then every live entry fails at once, so the records queue up behind the
      // one-a-cycle port while failed entries are retired and taken again
      if (live.size() > 1 && $urandom_range(7) == 0) begin
        mshr_flips = live;
        burst_count++;
      end else if (live.size() > 0) begin
        mshr_flips.push_back(live[$urandom_range(live.size()-1)]);
      end
      if (mshr_flips.size() > 0) begin
        mshr_flip = mshr_flips[0];
        forced_parity = u_mshr.parity_q;
        foreach (mshr_flips[i]) forced_parity[mshr_flips[i]] = !forced_parity[mshr_flips[i]];
        force u_mshr.parity_q = forced_parity;
      end
    end else begin
      // A second flip of the same entry would make its parity good again
      int good[$];
      foreach (rq_model[index]) begin
        if (!rq_model[index].bad) begin
          good.push_back(index);
        end
      end
      if (good.size() > 0) begin
        rq_flip = good[$urandom_range(good.size()-1)];
        forced_queue = u_rq.entry_q;
        forced_queue[rq_flip].par = !forced_queue[rq_flip].par;
        force u_rq.entry_q = forced_queue;
        rq_model[rq_flip].bad = 1'b1;
      end
    end
  endtask

  // The model's entries match the design's once the previous cycle's decisions are applied,
  // and before this cycle's events change them
  task automatic inject_pick();
    mshr_inj_pick = -1;
    if (mshr_inj.arm) begin
      for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
        if (entries[idx].valid && entries[idx].phase inside {P_UNSENT, P_SENT}) begin
          mshr_inj_pick = idx;
        end
      end
    end
  endtask

  task automatic parity_edge();
    // Records of several failed entries leave lowest entry first, so they are matched by entry
    if (mshr_par.valid) begin
      int found;
      mshr_record_count++;
      found = -1;
      foreach (mshr_records[i]) begin
        if (found < 0 && mshr_records[i].index == int'(mshr_par.index)) found = i;
      end
      if (found < 0) begin
        fail($sformatf("MSHR parity record of entry %0d with none expected", mshr_par.index));
      end else begin
        if (mshr_par.line != mshr_records[found].line) begin
          fail($sformatf("MSHR parity record of entry %0d line %h, expected line %h",
                         mshr_par.index, mshr_par.line, mshr_records[found].line));
        end
        mshr_records.delete(found);
      end
    end
    if (rq_par.valid) begin
      rq_record_count++;
      if (rq_records.size() == 0) begin
        fail("retry-queue parity record with none expected");
      end else begin
        record_t want;
        want = rq_records.pop_front();
        if (rq_par.line != want.line) begin
          fail($sformatf(
               "retry-queue parity record of line %h, expected line %h", rq_par.line, want.line));
        end
      end
    end
    // Register-port injection into the MSHR file
    if (mshr_inj_done !== (mshr_inj_pick >= 0)) begin
      fail($sformatf("MSHR injection done %b, the model picks entry %0d", mshr_inj_done,
                     mshr_inj_pick));
    end else if (mshr_inj_pick >= 0) begin
      if (!u_mshr.inj_pick[mshr_inj_pick]) begin
        fail($sformatf("MSHR injection landed off entry %0d", mshr_inj_pick));
      end
      mshr_inj_count++;
      inj_pending[mshr_inj_pick] = 1'b1;
    end
    // The check fails in the cycle after an edge at which the entry was not written, and the
    // entry is marked from the edge after that, unless it was freed in between
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (inj_due[idx]) begin
        inj_due[idx] = 1'b0;
        if (!entries[idx].bad) begin
          record_t want;
          want.index = idx;
          want.line  = inj_line[idx];
          mshr_records.push_back(want);
          if (!u_mshr.taken[idx] && !u_mshr.retire_now[idx]) begin
            entries[idx].bad = 1'b1;
          end
        end
      end
      // A mark that lands as its entry is taken stays with the new miss
      if (inj_pending[idx]) begin
        if (u_mshr.retire_now[idx] || (u_mshr.taken[idx] && (idx != mshr_inj_pick))) begin
          inj_pending[idx] = 1'b0;
        end else if (!u_mshr.written_d[idx]) begin
          inj_pending[idx] = 1'b0;
          inj_due[idx]     = 1'b1;
          inj_line[idx]    = entries[idx].line;
        end
      end
    end

    if (mshr_flip >= 0) begin
      release u_mshr.parity_q;
      foreach (mshr_flips[i]) begin
        record_t want;
        want.index = mshr_flips[i];
        want.line  = entries[mshr_flips[i]].line;
        mshr_records.push_back(want);
        entries[mshr_flips[i]].bad = 1'b1;
      end
    end
    if (rq_flip >= 0) begin
      release u_rq.entry_q;
    end
  endtask

  // Decisions of the previous cycle, now on miss_rsp
  task automatic apply_decisions();
    int reclaims_seen[$];
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_rsp[port].valid !== expect_q[port].valid) begin
        fail($sformatf(
             "port %0d: response valid %b for miss valid %b",
             port,
             miss_rsp[port].valid,
             expect_q[port].valid
             ));
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        expect_t   exp;
        miss_rsp_t rsp;
        bit        demand;
        exp = expect_q[port];
        rsp = miss_rsp[port];
        if (!exp.valid || !rsp.valid) begin
          continue;
        end
        demand = exp.req.op.kind inside {OP_LOAD, OP_STORE};
        if (demand != (pass == 0)) begin
          continue;
        end
        decisions++;
        check_decision(port, exp, rsp, reclaims_seen);
        take_decision(port, exp, rsp);
      end
    end
  endtask

  function automatic bit seen_in(int value, int list[$]);
    foreach (list[index]) begin
      if (list[index] == value) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic check_decision(int port, expect_t exp, miss_rsp_t rsp, ref int reclaims_seen[$]);
    bit    demand;
    bit    store;
    string what;
    demand = exp.req.op.kind inside {OP_LOAD, OP_STORE};
    store = exp.req.op.kind == OP_STORE;
    what = $sformatf(
        "port %0d %s line %h: %s",
        port,
        exp.req.op.kind.name(),
        line_of(
            exp.req.op.paddr
        ),
        rsp.act.name()
    );

    if (demand && rsp.act == MISS_DROPPED) begin
      fail({what, ", a demand is never dropped"});
    end
    if (!demand && !(rsp.act inside {MISS_ALLOCATED, MISS_DROPPED})) begin
      fail({what, ", a prefetch is allocated or dropped"});
    end

    if (exp.bypass) begin
      if (rsp.act != (demand ? MISS_REPLAY : MISS_DROPPED)) begin
        fail({what, ", expected a replay or drop while the line's fill passes"});
      end
    end else if (exp.entry_hit) begin
      if (!demand) begin
        if (rsp.act != MISS_DROPPED) fail({what, ", expected a drop on a live entry"});
      end else if (store || exp.loads_before < MAX_MERGED) begin
        if (rsp.act != MISS_MERGED || int'(rsp.entry) != exp.entry) begin
          fail($sformatf("%s, expected a merge into entry %0d", what, exp.entry));
        end
      end else if (entries[exp.entry].phase inside {P_SENT, P_ARRIVE}) begin
        if (!(rsp.act inside {MISS_QUEUED, MISS_RETRY})) begin
          fail({what, ", a ninth load goes to the retry queue"});
        end
      end else if (rsp.act != MISS_REPLAY) begin
        fail({what, ", a ninth load replays while its entry is unsent"});
      end
    end else if (!exp.leader) begin
      expect_t leader;
      leader = expect_q[exp.leader_port];
      if (!demand) begin
        if (rsp.act != MISS_DROPPED) fail({what, ", a prefetch behind a miss to its line drops"});
      end else if (miss_rsp[exp.leader_port].act inside {MISS_MERGED, MISS_ALLOCATED}) begin
        if (rsp.act != MISS_MERGED || rsp.entry != miss_rsp[exp.leader_port].entry) begin
          fail({what, ", expected to share the entry of the first miss to its line"});
        end
      end
    end else if (exp.wb) begin
      if (rsp.act != (demand ? MISS_QUEUED : MISS_DROPPED) && rsp.act != MISS_RETRY) begin
        fail({what, ", a miss to a line in the write-back buffer waits or drops"});
      end
    end else if (exp.off_id >= 0) begin
      if (!demand) begin
        if (rsp.act != MISS_DROPPED) fail({what, ", a prefetch to an outstanding line drops"});
      end else if (exp.off_owner == OWNER_L2) begin
        if (!(rsp.act inside {MISS_QUEUED, MISS_RETRY})) begin
          fail({what, ", a demand waits for the READ_L2 of its line"});
        end
      end else if (rsp.act == MISS_ALLOCATED) begin
        bit found;
        found = 1'b0;
        for (int other = 0; other < NUM_MISS_PORTS; other++) begin
          if (updates_q[other].valid && updates_q[other].owner == OWNER_MSHR &&
              updates_q[other].id == id_t'(exp.off_id) && updates_q[other].entry == rsp.entry) begin
            found = 1'b1;
          end
        end
        if (!found) fail({what, ", an adopting demand moves the ID to its entry"});
      end else if (!(rsp.act inside {MISS_QUEUED, MISS_RETRY})) begin
        fail({what, ", a demand to an untracked line adopts or waits"});
      end
    end else if (rsp.act == MISS_ALLOCATED) begin
      int victim;
      victim = int'(rsp.entry);
      if (entries[victim].valid) begin
        int skipped;
        bit listed;
        if (mode != MODE_RECLAIM || !demand) begin
          fail({what, ", reclaim outside the reclaim mode or by a prefetch"});
        end
        listed  = 1'b0;
        skipped = 0;
        foreach (eligible_next[index]) begin
          if (eligible_next[index] == victim) begin
            listed = 1'b1;
            break;
          end
          if (!seen_in(eligible_next[index], reclaims_seen)) begin
            skipped++;
          end
        end
        if (!listed || skipped > 0) begin
          fail($sformatf(
               "%s, entry %0d is not the lowest-numbered reclaimable prefetch entry", what, victim
               ));
        end
        reclaims_seen.push_back(victim);
        foreach (beat_kept_next[index]) begin
          if (beat_kept_next[index] < victim) begin
            beat_kept_reclaims++;
            break;
          end
        end
        if (entries[victim].phase == P_SENT) begin
          bit found;
          found = 1'b0;
          for (int other = 0; other < NUM_MISS_PORTS; other++) begin
            if (updates_q[other].valid && updates_q[other].owner == OWNER_UNTRACKED &&
                updates_q[other].id == entries[victim].id) begin
              found = 1'b1;
            end
          end
          if (!found) fail({what, ", a sent prefetch that is reclaimed goes on untracked"});
        end
      end else begin
        if (!demand && busy_at_decision >= int'(cfg.watermark)) begin
          fail({what, ", prefetch allocated at the watermark"});
        end
        if (!exp.req.op.retried && held_since[victim] >= 0 && held_since[victim] < cycle - 1 &&
            last_release_event < held_since[victim] && cycle - 1 - held_since[victim] < 60) begin
          fail($sformatf(
               "%s, entry %0d held for the retry queue since cycle %0d",
               what,
               victim,
               held_since[victim]
               ));
        end
      end
      held_since[victim] = -1;
    end
    if (exp.req.op.retried && !(rsp.act inside {MISS_ALLOCATED, MISS_REPLAY})) begin
      last_release_event = cycle - 1;
    end
  endtask

  // Fold a decision into the entry model and the lane model
  task automatic take_decision(int port, expect_t exp, miss_rsp_t rsp);
    int      tag;
    int      idx;
    bit      demand;
    mem_op_t op;
    op     = exp.req.op;
    tag    = int'(op.tag);
    idx    = int'(rsp.entry);
    demand = op.kind inside {OP_LOAD, OP_STORE};

    if (rsp.act == MISS_ALLOCATED) begin
      entries[idx]        = no_entry();
      entries[idx].valid  = 1'b1;
      entries[idx].line   = line_of(op.paddr);
      entries[idx].demand = demand;
      entries[idx].phase  = P_UNSENT;
      for (int other = 0; other < NUM_MISS_PORTS; other++) begin
        if (updates_q[other].valid && updates_q[other].owner == OWNER_MSHR &&
            int'(updates_q[other].entry) == idx) begin
          entries[idx].phase = P_SENT;
          entries[idx].id    = updates_q[other].id;
        end
      end
    end

    if (demand) begin
      case (rsp.act)
        MISS_MERGED, MISS_ALLOCATED: begin
          demands[tag].state  = D_MSHR;
          entries[idx].demand = 1'b1;
          if (op.kind == OP_STORE) begin
            entries[idx].has_store = 1'b1;
            entries[idx].store_tag = tag;
          end else begin
            entries[idx].tags[entries[idx].num_tags] = tag;
            entries[idx].num_tags++;
          end
        end
        MISS_QUEUED: demands[tag].state = D_QUEUED;
        MISS_RETRY: begin
          resend_t again;
          again.ready_at       = cycle + $urandom_range(4, 20);
          again.req            = exp.req;
          again.req.op.retried = 1'b0;
          demands[tag].state   = D_RESEND;
          resend.push_back(again);
        end
        MISS_REPLAY: begin
          resend_t again;
          again.ready_at     = cycle + 1;
          again.req          = exp.req;
          demands[tag].state = D_RESEND;
          resend.push_back(again);
        end
        default:     ;
      endcase
    end
  endtask

  // ID limits, checked on the state the decisions of this cycle start from
  task automatic check_limits();
    int oneshots;
    int off;
    int prefetch_entries;
    oneshots         = 0;
    off              = 0;
    prefetch_entries = 0;
    for (int id = 0; id < READ_IDS; id++) begin
      if (link_ids[id].busy && off_entry(link_ids[id].owner)) begin
        off++;
        if (link_ids[id].oneshot) begin
          oneshots++;
        end
      end
    end
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (entries[idx].valid && !entries[idx].demand) begin
        prefetch_entries++;
      end
    end
    if (oneshots > UNTRACKED_MAX) begin
      fail($sformatf("%0d untracked and READ_L2 requests issued outstanding", oneshots));
    end
    if (off + prefetch_entries > int'(PREFETCH_ID_CAP)) begin
      fail($sformatf(
           "%0d IDs held by prefetch entries, untracked reads and READ_L2", off + prefetch_entries
           ));
    end
    busy_at_decision = 0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      busy_at_decision += int'(entries[idx].valid);
    end
    prefetch_ids_at_decision = off + prefetch_entries;
  endtask

  // What each miss of this cycle must be answered, from the model as it stands now
  task automatic expect_decisions();
    bit hit_now[MSHR_ENTRIES];

    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      hit_now[idx] = 1'b0;
    end
    // Only a load or store miss of the cycle keeps its entry from reclaim, not a prefetch or RFO
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_req[port].valid && miss_req[port].op.kind inside {OP_LOAD, OP_STORE}) begin
        for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
          if (entries[idx].valid && entries[idx].line == line_of(miss_req[port].op.paddr)) begin
            hit_now[idx] = 1'b1;
          end
        end
      end
    end

    // Reclaimable entries, lowest first. A first beat keeps its entry from the cycle the link
    // takes it.
    eligible_next.delete();
    beat_kept_next.delete();
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      bit held;
      bit beat;
      held = mshr_req.valid && mshr_req.owner == OWNER_MSHR && int'(mshr_req.entry) == idx;
      beat = (beat_arrive.valid && int'(beat_arrive.entry) == idx) ||
          (entries[idx].phase == P_SENT && beat_taken.valid && beat_taken.id == entries[idx].id) ||
          (entries[idx].phase == P_SENT && beat_held.valid && beat_held.id == entries[idx].id);
      if (entries[idx].valid && !entries[idx].demand && !entries[idx].bad &&
          entries[idx].phase inside {P_UNSENT, P_SENT} && !held && !hit_now[idx]) begin
        if (beat) beat_kept_next.push_back(idx);
        else eligible_next.push_back(idx);
      end
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      expect_t exp;
      line_t   line;
      bit      demand;
      exp        = no_expect();
      exp.valid  = miss_req[port].valid;
      exp.req    = miss_req[port];
      exp.leader = 1'b1;
      if (exp.valid) begin
        line = line_of(miss_req[port].op.paddr);
        demand = miss_req[port].op.kind inside {OP_LOAD, OP_STORE};
        exp.entry = -1;
        for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
          if (entries[idx].valid && entries[idx].line == line) begin
            exp.entry_hit = 1'b1;
            exp.entry     = idx;
          end
        end
        if (m_s3.valid && m_s3.line == line) begin
          exp.bypass = 1'b1;
        end
        if (exp.entry_hit) begin
          if (entries[exp.entry].phase == P_FILL ||
              (fill_claim.valid && int'(fill_claim.idx) == exp.entry) ||
              (fill_retire.valid && int'(fill_retire.idx) == exp.entry) ||
              (fill_reissue.valid && int'(fill_reissue.idx) == exp.entry)) begin
            exp.bypass = 1'b1;
          end
          exp.loads_before = entries[exp.entry].num_tags;
          // A marked entry takes no merges
          if (entries[exp.entry].bad) begin
            exp.bypass = 1'b1;
          end
        end
        // Earlier misses of the cycle to the same line, demands first
        for (int other = 0; other < NUM_MISS_PORTS; other++) begin
          bit other_demand;
          bit earlier;
          if (other == port || !miss_req[other].valid || line_of(
                  miss_req[other].op.paddr
              ) != line) begin
            continue;
          end
          other_demand = miss_req[other].op.kind inside {OP_LOAD, OP_STORE};
          earlier = (other_demand && !demand) || (other_demand == demand && other < port);
          if (earlier) begin
            if (exp.leader) begin
              exp.leader      = 1'b0;
              exp.leader_port = other;
            end
            if (miss_req[other].op.kind == OP_LOAD) begin
              exp.loads_before++;
            end
          end
        end
        exp.wb = wb_hit[port];
        if (id_search[port].hit) begin
          exp.off_id    = int'(id_search[port].id);
          exp.off_owner = id_search[port].owner;
        end
      end
      expect_q[port] = exp;
    end
  endtask

  function automatic expect_t no_expect();
    expect_t exp;
    exp.valid        = 1'b0;
    exp.req          = '0;
    exp.entry_hit    = 1'b0;
    exp.entry        = -1;
    exp.bypass       = 1'b0;
    exp.loads_before = 0;
    exp.leader       = 1'b1;
    exp.leader_port  = 0;
    exp.wb           = 1'b0;
    exp.off_id       = -1;
    exp.off_owner    = OWNER_MSHR;
    return exp;
  endfunction

  // Headers, owner updates and the link's checks
  task automatic link_edge();
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      updates_q[port] = id_update[port];
      if (id_update[port].valid) begin
        int id;
        id = int'(id_update[port].id);
        if (id >= int'(READ_IDS) || !link_ids[id].busy) begin
          fail($sformatf("owner update of ID %0d, which is not outstanding", id));
        end else begin
          if (id_update[port].owner == OWNER_UNTRACKED && mode != MODE_RECLAIM) begin
            fail("a reclaim hand-over outside the reclaim mode");
          end
          if (id_update[port].owner == OWNER_MSHR && link_ids[id].owner != OWNER_UNTRACKED) begin
            fail($sformatf("adoption of ID %0d, which is not untracked", id));
          end
          link_ids[id].owner = id_update[port].owner;
          link_ids[id].entry = id_update[port].entry;
        end
      end
    end

    if (mshr_req.valid && mshr_req_ready) begin
      int    id;
      line_t line;
      id   = sent_id;
      line = mshr_req.line;
      header_count++;
      for (int other = 0; other < READ_IDS; other++) begin
        if (link_ids[other].busy && link_ids[other].line == line) begin
          fail($sformatf("second request for line %h (IDs %0d and %0d)", line, other, id));
        end
      end
      if (wb_release_at.exists(line)) begin
        fail($sformatf("read for line %h while it is in the write-back buffer", line));
      end
      case (mshr_req.owner)
        OWNER_UNTRACKED: begin
          if (mode != MODE_RECLAIM) fail("untracked read outside the reclaim mode");
          if (mshr_req.op == REQ_READ_L2) fail("untracked request with READ_L2");
        end
        OWNER_L2: begin
          if (!(mode inside {MODE_HOMELESS, MODE_HOMELESS_D2P})) begin
            fail("READ_L2 outside the Homeless modes");
          end
          if (mshr_req.demand && mode != MODE_HOMELESS_D2P) fail("demand READ_L2 outside D2P");
          if (mshr_req.op != REQ_READ_L2) fail("L2-only request without READ_L2");
        end
        OWNER_MSHR: begin
          if (!entries[int'(mshr_req.entry)].valid ||
              entries[int'(mshr_req.entry)].line != line ||
              entries[int'(mshr_req.entry)].phase != P_UNSENT) begin
            fail($sformatf(
                 "header for entry %0d, which is not waiting to send line %h", mshr_req.entry, line
                 ));
          end
          entries[int'(mshr_req.entry)].phase = P_SENT;
          entries[int'(mshr_req.entry)].id    = id_t'(id);
        end
        default: fail("header with the write-back owner");
      endcase
      link_ids[id].busy    = 1'b1;
      link_ids[id].started = 1'b0;
      link_ids[id].oneshot = mshr_req.owner != OWNER_MSHR;
      link_ids[id].line    = line;
      link_ids[id].owner   = mshr_req.owner;
      link_ids[id].entry   = mshr_req.entry;
      link_ids[id].op      = mshr_req.op;
      link_ids[id].demand  = mshr_req.demand;
      link_ids[id].due     = cycle + $urandom_range(latency_min, latency_max);
      if (mshr_req.owner != OWNER_MSHR) begin
        oneshot_headers++;
      end
    end
  endtask

  // Fill unit model
  task automatic fill_edge();
    if (beat_arrive.valid) begin
      int idx;
      idx = int'(beat_arrive.entry);
      if (entries[idx].valid && entries[idx].id == beat_arrive.id) begin
        entries[idx].phase = P_ARRIVE;
      end
    end

    foreach (fills[index]) begin
      int offset;
      int idx;
      offset = cycle - fills[index].start;
      idx    = int'(fills[index].entry);
      if (offset == FILL_PASS) begin
        if (fills[index].owner != OWNER_MSHR) begin
          if (m_hit) begin
            fills[index].has_entry = 1'b1;
            fills[index].entry     = m_entry;
            idx                    = int'(m_entry);
          end else begin
            installed[fills[index].line] = 1'b1;
          end
        end
        if (m_hit && fills[index].owner == OWNER_MSHR && m_entry != fills[index].entry) begin
          fail("the maintenance-lane search finds another entry than the fill's owner");
        end
      end
      if (offset == FILL_CLAIM && fills[index].has_entry) begin
        if (!entries[idx].valid || entries[idx].line != fills[index].line) begin
          fail($sformatf(
               "fill of line %h claims entry %0d, which holds another line", fills[index].line, idx
               ));
        end
        entries[idx].phase = P_FILL;
        installed[fills[index].line] = 1'b1;
      end
      if (offset == FILL_VIEW && fills[index].has_entry) begin
        fills[index].reissue = check_view(idx, fills[index]);
        if (view_error !== entries[idx].bad) begin
          fail($sformatf(
               "view error %b of entry %0d, the model %b", view_error, idx, entries[idx].bad));
        end
      end
      if (offset == FILL_RETIRE && fills[index].has_entry) begin
        if (fills[index].reissue) begin
          entries[idx].phase    = P_UNSENT;
          entries[idx].num_tags = 0;
          installed.delete(fills[index].line);
        end else begin
          if (entries[idx].has_store) begin
            complete_demand(entries[idx].store_tag, "store fill");
          end
          entries[idx].valid = 1'b0;
          entries[idx].bad   = 1'b0;
        end
      end
      if (offset == FILL_DONE) begin
        link_ids[fills[index].id].busy = 1'b0;
      end
    end
    while (fills.size() > 0 && cycle - fills[0].start >= FILL_DONE) begin
      void'(fills.pop_front());
    end

    // READ_L2 answered
    if (id_done.valid && link_ids[int'(id_done.id)].op == REQ_READ_L2 &&
        link_ids[int'(id_done.id)].busy) begin
      link_ids[int'(id_done.id)].busy = 1'b0;
    end
  endtask

  // Merged loads seen by the fill unit against the model's list
  function automatic bit check_view(int idx, fill_t fill);
    bit reissue;
    reissue = 1'b0;
    if (!view.valid || view.line != fill.line) begin
      fail($sformatf("view of entry %0d does not hold line %h", idx, fill.line));
      return 1'b0;
    end
    if (int'(view.num_loads) != entries[idx].num_tags) begin
      fail($sformatf(
           "entry %0d holds %0d loads, the model %0d", idx, view.num_loads, entries[idx].num_tags));
    end
    for (int slot = 0; slot < entries[idx].num_tags && slot < MAX_MERGED; slot++) begin
      int      tag;
      mem_op_t op;
      tag = entries[idx].tags[slot];
      op  = demands[tag].op;
      if (view.loads[slot].tag != op.tag || view.loads[slot].port != op.port ||
          view.loads[slot].size != op.size || view.loads[slot].sign != op.sign ||
          {view.loads[slot].word, view.loads[slot].offset} != op.paddr[LINE_OFF_W-1:0]) begin
        fail($sformatf("entry %0d load %0d differs from tag %0d", idx, slot, tag));
      end
      complete_demand(tag, "fill");
    end
    entries[idx].num_tags = 0;
    if (view.has_store != entries[idx].has_store) begin
      fail($sformatf(
           "entry %0d store flag %b, the model %b", idx, view.has_store, entries[idx].has_store));
    end
    if (entries[idx].has_store) begin
      mem_op_t op;
      op = demands[entries[idx].store_tag].op;
      if (!pend_st.valid || int'(pend_st.entry) != idx || pend_st.tag != op.tag ||
          pend_st.paddr != op.paddr || pend_st.data != op.data || pend_st.mask != op.mask) begin
        fail($sformatf("pending store of entry %0d differs from tag %0d", idx, int'(op.tag)));
      end
      if (!view.write) fail($sformatf("entry %0d has a store but no write intent", idx));
      reissue = !fill.unique_grant;
    end
    return reissue;
  endfunction

  // An output place against the head of its model
  function automatic void check_injection(rq_inj_t seen, logic seen_error, model_rq_t slots[$],
                                          bit store);
    logic [LANE_W-1:0] lane;
    if (seen.valid !== (slots.size() != 0)) begin
      fail($sformatf("%s injection valid %b, the model %0d buffered", store ? "store" : "load",
                     seen.valid, slots.size()));
      return;
    end
    if (slots.size() == 0) return;
    if ((slots[0].op.kind == OP_STORE) != store) begin
      fail($sformatf("tag %0d in the %s place", slots[0].op.tag, store ? "store" : "load"));
    end
    lane = store ? LANE_W'(3) : LANE_W'(slots[0].op.port);
    if (seen.op.tag != slots[0].op.tag || seen.op.paddr != slots[0].op.paddr ||
        !seen.op.retried || seen.lane != lane) begin
      fail($sformatf("injection of tag %0d, the model tag %0d", seen.op.tag, slots[0].op.tag));
    end
    if (seen_error !== slots[0].bad) begin
      fail($sformatf("injection error %b, the model %b", seen_error, slots[0].bad));
    end
  endfunction

  // An injected entry comes back as a resend two cycles later
  function automatic void resend_injected(model_rq_t entry, logic [LANE_W-1:0] lane);
    int      tag;
    resend_t again;
    tag = int'(entry.op.tag);
    if (!demands[tag].live || demands[tag].state != D_QUEUED) begin
      fail($sformatf("injection of tag %0d, which is not queued", tag));
    end
    again.ready_at       = cycle + 2;
    again.req            = '0;
    again.req.valid      = 1'b1;
    again.req.op         = entry.op;
    again.req.op.retried = 1'b1;
    again.req.lane       = lane;
    again.req.write      = entry.op.kind == OP_STORE;
    demands[tag].state   = D_RESEND;
    resend.push_back(again);
  endfunction

  // Retry queue model: wake-ups, output places and pushes
  task automatic rq_edge();
    bit existing_waiter;
    bit waiters;
    bit load_loadable;
    bit store_loadable;

    // Holds for the retry queue
    waiters = 1'b0;
    foreach (rq_model[index]) begin
      waiters |= !rq_model[index].awake && rq_model[index].kind == WAIT_ENTRY;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      waiters |= rq_push[port].valid && rq_push[port].entry.wait_kind == WAIT_ENTRY;
    end
    if (entry_freed.valid) begin
      if (entries[int'(entry_freed.idx)].valid) begin
        fail($sformatf("entry %0d announced free while it is live", entry_freed.idx));
      end
      held_since[int'(entry_freed.idx)] = waiters ? cycle : -1;
    end
    if (rq_hit != '0) begin
      last_release_event = cycle;
    end

    if (int'(rq_free_cnt) != RQ_ENTRIES - rq_model.size() - rq_slots.size() - st_slots.size()) begin
      fail($sformatf(
           "retry queue free count %0d, the model %0d",
           rq_free_cnt,
           RQ_ENTRIES - rq_model.size() - rq_slots.size() - st_slots.size()
           ));
    end

    // Output places against the model: two for loads and one for a STORE. Each takes the
    // oldest awake entry of its kind whenever it was free at the start of the cycle, the
    // STORE's first, and one entry leaves the queue a cycle.
    load_loadable  = rq_slots.size() < 2;
    store_loadable = st_slots.size() == 0;
    check_injection(inj, inj_error, rq_slots, 1'b0);
    check_injection(st_inj, st_inj_error, st_slots, 1'b1);
    if (rq_slots.size() != 0 && inj_ready) resend_injected(rq_slots.pop_front(), inj.lane);
    if (st_slots.size() != 0 && st_inj_ready) resend_injected(st_slots.pop_front(), st_inj.lane);
    begin
      int store_at;
      int load_at;
      int take;
      store_at = -1;
      load_at  = -1;
      foreach (rq_model[index]) begin
        if (rq_model[index].awake) begin
          if (rq_model[index].op.kind == OP_STORE) begin
            if (store_at < 0) store_at = index;
          end else if (load_at < 0) begin
            load_at = index;
          end
        end
      end
      take = (store_loadable && store_at >= 0) ? store_at : load_loadable ? load_at : -1;
      if (take >= 0) begin
        if (rq_model[take].bad) begin
          record_t want;
          want.index = take;
          want.line  = line_of(rq_model[take].op.paddr);
          rq_records.push_back(want);
        end
        if (take == store_at) st_slots.push_back(rq_model[take]);
        else rq_slots.push_back(rq_model[take]);
        rq_model.delete(take);
      end
    end

    // Wake-ups of queued entries
    existing_waiter = 1'b0;
    foreach (rq_model[index]) begin
      if (!rq_model[index].awake) begin
        case (rq_model[index].kind)
          WAIT_ENTRY: begin
            if (entry_freed.valid && !existing_waiter) begin
              rq_model[index].awake = 1'b1;
            end
            existing_waiter = 1'b1;
          end
          WAIT_ID: begin
            rq_model[index].awake = id_done.valid && id_done.id == rq_model[index].wait_id;
          end
          // The queue sees a write-back release one cycle after it
          WAIT_LINE: begin
            rq_model[index].awake = last_release.valid &&
                last_release.line == line_of(rq_model[index].op.paddr);
          end
          default: rq_model[index].awake = 1'b1;
        endcase
      end
    end

    // Pushes of this cycle, the first of them injected when the register port asks
    if (rq_inj_done !== (rq_inj_pulse && rq_push[0].valid)) begin
      fail($sformatf("retry-queue injection done %b, armed %b, push %b", rq_inj_done,
                     rq_inj_pulse, rq_push[0].valid));
    end
    if (rq_inj_done === 1'b1) begin
      rq_inj_count++;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (rq_push[port].valid) begin
        model_rq_t entry;
        line_t     line;
        entry.op      = rq_push[port].entry.op;
        entry.kind    = rq_push[port].entry.wait_kind;
        entry.wait_id = rq_push[port].entry.wait_id;
        entry.bad     = (port == 0) && rq_inj_pulse;
        line          = line_of(entry.op.paddr);
        case (entry.kind)
          WAIT_ENTRY: begin
            entry.awake = entry_freed.valid && !existing_waiter;
            if (entry_freed.valid) existing_waiter = 1'b1;
          end
          WAIT_ID: begin
            entry.awake = (id_done.valid && id_done.id == entry.wait_id) ||
                          (last_id_done.valid && last_id_done.id == entry.wait_id);
          end
          WAIT_LINE: begin
            entry.awake = last_release.valid && last_release.line == line;
          end
          default: entry.awake = 1'b1;
        endcase
        if (^rq_push[port].entry !== 1'b0) begin
          fail("retry-queue push with bad parity");
        end
        rq_model.push_back(entry);
      end
    end
    last_id_done = id_done;
    last_release = line_release;

  endtask

  // Lane side: evictions and write-back buffer
  task automatic lane_edge();
    if (line_release.valid) begin
      wb_release_at.delete(line_release.line);
    end
    if ($urandom_range(99) < evict_percent && installed.num() > 0) begin
      line_t line;
      int    skip;
      skip = $urandom_range(installed.num() - 1);
      foreach (installed[candidate]) begin
        if (skip == 0) begin
          line = candidate;
        end
        skip--;
      end
      // A line is evicted only once its fill has finished, because the maintenance lane
      // serializes passes on a set
      if (!line_outstanding(line)) begin
        installed.delete(line);
        if ($urandom_range(1) == 0 && wb_release_at.num() < WB_ENTRIES) begin
          wb_release_at[line] = cycle + $urandom_range(5, 40);
        end
      end
    end
  endtask

  function automatic bit line_outstanding(line_t line);
    for (int id = 0; id < READ_IDS; id++) begin
      if (link_ids[id].busy && link_ids[id].line == line) begin
        return 1'b1;
      end
    end
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (entries[idx].valid && entries[idx].line == line) begin
        return 1'b1;
      end
    end
    return mshr_req.valid && mshr_req.line == line;
  endfunction

  task automatic sum_events();
    sum_full += int'(perf.mshr_full);
    sum_untracked += int'(perf.untracked_issue);
    sum_l2 += int'(perf.l2_issue);
    sum_reclaim += int'(perf.reclaim);
    sum_d2p += int'(perf.d2p_issue);
    sum_rq_retry += int'(perf.rq_retry);
    sum_pf_drop += int'(perf.pf_drop);
    if (perf.ld_hit != 0 || perf.ld_miss != 0 || perf.st_hit != 0 || perf.st_miss != 0 ||
        perf.pf_useful != 0 || perf.pf_late != 0) begin
      fail("event fields of the lanes are not zero");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Cycle, reset and test helpers
  // ---------------------------------------------------------------------------

  // The engine is the only process that drives and observes the ports, so the models are
  // compiled once and the tests only wait for its cycles
  event cycle_done;
  bit   reset_wanted;
  int   reset_cycles;

  initial begin : engine
    reset_cycles = 0;
    forever begin
      @(negedge clk);
      if (reset_wanted) begin
        reset_wanted = 1'b0;
        reset_cycles = 2;
        rst_n        = 1'b0;
        clear_inputs();
        reset_models();
      end else if (reset_cycles > 0) begin
        #1;
        if (mshr_req.valid || inj.valid || rq_push != '0 || miss_rsp != '0 ||
            entry_freed.valid || pend_st.valid) begin
          fail("a valid output during reset");
        end
        reset_cycles--;
        if (reset_cycles == 0) begin
          rst_n = 1'b1;
        end
      end else if (rst_n) begin
        drive_cycle();
        #1;
        observe_cycle();
        cycle++;
      end
      ->cycle_done;
    end
  end

  // Staged misses are searched in the first cycle and decided in the second, so a test reads
  // their answers after one call, as with any other step
  task automatic run_cycle();
    if (staged_any) begin
      @(cycle_done);
    end
    @(cycle_done);
  endtask

  task automatic run(int cycles);
    repeat (cycles) run_cycle();
  endtask

  task automatic reset_models();
    for (int id = 0; id < READ_IDS; id++) begin
      link_ids[id].busy = 1'b0;
    end
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      entries[idx] = no_entry();
    end
    for (int tag = 0; tag < NUM_TAGS; tag++) begin
      demands[tag].live = 1'b0;
    end
    eligible_next.delete();
    beat_kept_next.delete();
    last_release_event   = -1;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      held_since[idx] = -1;
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      expect_q[port]  = no_expect();
      updates_q[port] = '0;
      staged[port]    = '0;
    end
    fills.delete();
    resend.delete();
    rq_model.delete();
    installed.delete();
    wb_release_at.delete();
    rq_slots.delete();
    st_slots.delete();
    staged_any   = 1'b0;
    probe        = '0;
    demands_live = 0;
    store_live   = 1'b0;
    last_start   = -10;
    forced_id    = -1;
    forced_cycle = -1;
    forced_hold  = 0;
    last_id_done = '0;
    last_release = '0;
    inj_pending  = '0;
    inj_due      = '0;
  endtask

  task automatic reset_dut();
    reset_wanted = 1'b1;
    do begin
      @(cycle_done);
    end while (reset_wanted || reset_cycles > 0);
  endtask

  function automatic void clear_inputs();
    miss_req       = '0;
    miss_cancel    = '0;
    early_held     = '0;
    lane_line      = '0;
    lane_id_search = '0;
    lane_wb_hit    = '0;
    ack_queued     = '0;
    mshr_req_ready = 1'b0;
    req_sent       = '0;
    id_search      = '0;
    wb_hit         = '0;
    rq_hit         = '0;
    m_s3           = '0;
    view_idx       = '0;
    claim_drive    = '0;
    pass_by_search = 1'b0;
    fill_reissue   = '0;
    fill_retire    = '0;
    beat_arrive    = '0;
    beat_taken     = '0;
    beat_held      = '0;
    id_done        = '0;
    line_release   = '0;
    inj_ready      = 1'b0;
    st_inj_ready   = 1'b0;
    untracked_cnt  = '0;
    free_ids       = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      updates_q[port] = '0;
    end
  endfunction

  // Stage one miss for the next cycle
  task automatic stage(int port, miss_req_t req);
    staged[port] = req;
    staged_any   = 1'b1;
  endtask

  function automatic line_t test_line(int index);
    return line_t'({20'h5a5a5, 16'(index), 6'(index * 7)});
  endfunction

  function automatic int entry_of(line_t line);
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (entries[idx].valid && entries[idx].line == line) begin
        return idx;
      end
    end
    return -1;
  endfunction

  function automatic int count_entries(bit demand);
    int count;
    count = 0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (entries[idx].valid && entries[idx].demand == demand) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit all_sent();
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      if (entries[idx].valid && entries[idx].phase == P_UNSENT) begin
        return 1'b0;
      end
    end
    return !mshr_req.valid;
  endfunction

  task automatic wait_sent(int limit);
    for (int wait_cycles = 0; wait_cycles < limit && !all_sent(); wait_cycles++) begin
      run_cycle();
    end
    if (!all_sent()) fail("entries still unsent");
  endtask

  task automatic expect_act(int port, miss_act_e act);
    if (!miss_rsp[port].valid || miss_rsp[port].act != act) begin
      fail($sformatf(
           "port %0d answered %s, expected %s", port, miss_rsp[port].act.name(), act.name()));
    end
  endtask

  // Wait until every demand is answered and the file is empty
  task automatic drain();
    generate_on  = 1'b0;
    responses_on = 1'b1;
    for (int wait_cycles = 0; wait_cycles < DRAIN_CYCLES; wait_cycles++) begin
      if (demands_live == 0 && count_entries(
              0
          ) == 0 && count_entries(
              1
          ) == 0 && rq_model.size() == 0 && rq_slots.size() == 0 && st_slots.size() == 0 &&
              resend.size() == 0) begin
        break;
      end
      run_cycle();
    end
    if (demands_live != 0) begin
      fail($sformatf("%0d demands never answered", demands_live));
      for (int tag = 0; tag < NUM_TAGS; tag++) begin
        if (demands[tag].live && errors < 40) begin
          $display("  tag %0d %s line %h state %0d", tag, demands[tag].op.kind.name(), line_of(
                   demands[tag].op.paddr), demands[tag].state);
        end
      end
    end
    if (count_entries(0) + count_entries(1) != 0) fail("entries left after the drain");
    if (rq_model.size() != 0 || rq_slots.size() != 0 || st_slots.size() != 0)
      fail("retry queue not empty after the drain");
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // Random traffic in one mode
  // Random traffic with parity flips in live MSHR entries and queued retry-queue entries
  task automatic test_parity(int cycles);
    int flips;
    generate_on      = 1'b1;
    generate_percent = 60;
    evict_percent    = 25;
    parity_on        = 1'b1;
    parity_period    = 37;
    inject_on        = 1'b1;
    run(cycles);
    parity_on = 1'b0;
    drain();
    if (burst_count == 0) begin
      fail("no burst of MSHR parity errors");
    end
    if (mshr_inj_count == 0 || rq_inj_count == 0) begin
      fail($sformatf("%0d MSHR and %0d retry-queue injections landed", mshr_inj_count,
                     rq_inj_count));
    end
    if (mshr_records.size() != 0 || rq_records.size() != 0) begin
      fail($sformatf(
           "%0d MSHR and %0d retry-queue parity records missing",
           mshr_records.size(),
           rq_records.size()
           ));
    end
    if (mshr_record_count == 0 || rq_record_count == 0) begin
      fail("no parity record of the MSHR file or of the retry queue");
    end
    $display("tb_mshr: %0d MSHR and %0d retry-queue parity records, %0d and %0d injected, %0d demands",
             mshr_record_count, rq_record_count, mshr_inj_count, rq_inj_count, demands_done);
  endtask

  task automatic test_random(int cycles);
    int watermark;
    if ($value$plusargs("WATERMARK=%d", watermark)) begin
      cfg.watermark = 5'(watermark);
    end
    generate_on      = 1'b1;
    generate_percent = 60;
    evict_percent    = 25;
    run(cycles);
    drain();
    if (mode == MODE_RECLAIM && sum_reclaim == 0) fail("no reclaim in random traffic");
    if (mode != MODE_STANDARD && oneshot_headers == 0) fail("no one-shot request");
    $display("tb_mshr: %0d decisions, %0d headers, %0d one-shots, %0d reclaims (%0d past a first beat), %0d demands",
             decisions, header_count, oneshot_headers, sum_reclaim, beat_kept_reclaims, demands_done);
  endtask

  // Reset in the middle of random traffic, with a miss in the first cycle after it
  task automatic test_random_reset(int cycles);
    generate_on      = 1'b1;
    generate_percent = 60;
    evict_percent    = 25;
    run(cycles / 2);
    reset_dut();
    stage(0, new_demand(OP_LOAD, line_at(0)));
    stage(1, make_miss(OP_PREFETCH, line_at(1), 0, 1'b0));
    run_cycle();
    run_cycle();
    expect_act(0, MISS_ALLOCATED);
    run(cycles / 2);
    drain();
  endtask

  // A store upgrade holds its way against victim choice, and the maintenance lane finds it
  task automatic test_upgrade();
    line_t     line;
    miss_req_t req;
    int        idx;
    mode            = MODE_RECLAIM;
    responses_on    = 1'b0;
    line            = test_line(11);
    req             = new_demand(OP_STORE, line);
    req.upgrade     = 1'b1;
    req.upgrade_way = 4'd9;
    stage(1, req);
    run(2);
    expect_act(1, MISS_ALLOCATED);
    idx         = entry_of(line);

    probe       = '0;
    probe.valid = 1'b1;
    probe.kind  = MOP_SNOOP;
    probe.line  = line;
    probe.set   = line[SET_W-1:0];
    run_cycle();
    if (probe_busy != way_mask_t'(1 << 9))
      fail($sformatf("busy ways %b, expected way 9", probe_busy));
    if (!probe_hit || int'(probe_entry) != idx) fail("maintenance-lane search misses the store");
    if (!pend_st.valid || pend_st.tag != req.op.tag || int'(pend_st.entry) != idx) begin
      fail("the store is not the pending store miss");
    end
    probe.set  = line[SET_W-1:0] + 1'b1;
    probe.line = line + 1'b1;
    run_cycle();
    if (probe_busy != '0 || probe_hit) fail("another set or line sees the upgrade");
    probe = '0;
    drain();
  endtask

  // A file full of sent prefetches takes three demands in one cycle
  task automatic test_reclaim_burst(bit beat_race);
    int        first      [$];
    int        line_index;
    miss_req_t req;
    int        race_entry;

    mode          = MODE_RECLAIM;
    cfg.watermark = 5'(MSHR_ENTRIES);
    responses_on  = 1'b0;
    line_index    = 0;
    for (int round = 0; round < (MSHR_ENTRIES + 2) / 3; round++) begin
      for (int port = 0; port < NUM_MISS_PORTS && line_index < MSHR_ENTRIES; port++) begin
        req = make_miss(OP_PREFETCH, test_line(line_index), 0, 1'b0);
        stage(port, req);
        line_index++;
      end
      run_cycle();
    end
    run_cycle();
    wait_sent(200);
    if (count_entries(0) != MSHR_ENTRIES) begin
      fail($sformatf("%0d prefetch entries, expected a full file", count_entries(0)));
    end

    // The lowest prefetch entry's first beat reaches the fill buffer in the decision cycle
    race_entry = -1;
    if (beat_race) begin
      race_entry   = 0;
      forced_id    = int'(entries[0].id);
      forced_cycle = cycle;
      forced_hold  = 0;
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      stage(port, new_demand(OP_LOAD, test_line(100 + port)));
    end
    sum_reclaim = 0;
    run_cycle();
    forced_id = -1;

    // The answer in the next cycle is the allocation, two cycles after the tag result
    run_cycle();
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      int expected;
      expected = beat_race ? port + 1 : port;
      expect_act(port, MISS_ALLOCATED);
      if (int'(miss_rsp[port].entry) != expected) begin
        fail($sformatf(
             "port %0d reclaimed entry %0d, expected %0d", port, miss_rsp[port].entry, expected));
      end
    end
    if (sum_reclaim != 3) fail($sformatf("%0d reclaims counted, expected 3", sum_reclaim));
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      int idx;
      idx = beat_race ? port + 1 : port;
      if (!entries[idx].demand || entries[idx].line != test_line(100 + port)) begin
        fail($sformatf("entry %0d does not hold the demand of port %0d", idx, port));
      end
    end
    drain();
  endtask

  // A first beat meets one to three reclaiming demands. In each round one of the three lowest
  // prefetch entries has its first beat taken in the decision cycle, held by the link in it, or
  // reaching the fill buffer in it, and the demands must reclaim the lowest entries without it.
  task automatic test_reclaim_beat(int rounds);
    int seen[3];
    mode          = MODE_RECLAIM;
    cfg.watermark = 5'(MSHR_ENTRIES);
    for (int kind = 0; kind < 3; kind++) seen[kind] = 0;

    for (int round = 0; round < rounds; round++) begin
      int line_index;
      int kind;
      int race_entry;
      int demands_now;
      int ahead;
      int decision;
      int victims[$];

      // A file full of sent prefetches
      responses_on = 1'b0;
      line_index   = 0;
      while (line_index < MSHR_ENTRIES) begin
        for (int port = 0; port < NUM_MISS_PORTS && line_index < MSHR_ENTRIES; port++) begin
          stage(port, make_miss(OP_PREFETCH, test_line(1000 * round + line_index), 0, 1'b0));
          line_index++;
        end
        run_cycle();
      end
      run_cycle();
      wait_sent(200);
      if (count_entries(0) != MSHR_ENTRIES) begin
        fail($sformatf("round %0d: %0d prefetch entries, expected a full file", round,
                       count_entries(0)));
      end

      // Take, hold or arrival of the race entry's first beat against the decision cycle
      kind        = round % 3;
      race_entry  = $urandom_range(2);
      demands_now = $urandom_range(race_entry + 1, NUM_MISS_PORTS);
      ahead       = $urandom_range(1, 3);
      decision    = cycle + ahead + 1;
      forced_id   = int'(entries[race_entry].id);
      case (kind)
        0: begin
          forced_cycle = decision;
          forced_hold  = $urandom_range(3);
        end
        1: begin
          forced_cycle = decision - ahead;
          forced_hold  = ahead + $urandom_range(2);
        end
        default: begin
          forced_cycle = decision - ahead;
          forced_hold  = ahead - 1;
        end
      endcase
      seen[kind]++;
      while (cycle < decision - 1) begin
        @(cycle_done);
      end

      for (int port = 0; port < demands_now; port++) begin
        stage(port, new_demand(OP_LOAD, test_line(1000 * round + 500 + port)));
      end
      sum_reclaim = 0;
      run_cycle();
      run_cycle();
      forced_id = -1;

      for (int idx = 0; idx < MSHR_ENTRIES && victims.size() < demands_now; idx++) begin
        if (idx != race_entry) victims.push_back(idx);
      end
      for (int port = 0; port < demands_now; port++) begin
        expect_act(port, MISS_ALLOCATED);
        if (int'(miss_rsp[port].entry) != victims[port]) begin
          fail($sformatf("round %0d, beat %s of entry %0d: port %0d reclaimed entry %0d, expected %0d",
                         round, (kind == 0) ? "taken" : (kind == 1) ? "held" : "arriving",
                         race_entry, port, miss_rsp[port].entry, victims[port]));
        end
      end
      if (sum_reclaim != demands_now) begin
        fail($sformatf("round %0d: %0d reclaims counted, expected %0d", round, sum_reclaim,
                       demands_now));
      end
      drain();
    end
    if (seen[0] == 0 || seen[1] == 0 || seen[2] == 0) fail("a beat timing was never raced");
    $display("tb_mshr: %0d rounds, beats taken %0d, held %0d, arriving %0d in the decision cycle",
             rounds, seen[0], seen[1], seen[2]);
  endtask

  // The mode table with a small watermark
  task automatic test_mode_table();
    int        line_index;
    int        headers_before;
    int        oneshots_before;
    int        prefetch_entries;
    miss_req_t req;

    cfg.watermark = 5'd4;
    responses_on  = 1'b0;
    line_index    = 0;

    // Prefetches up to the watermark allocate
    for (int index = 0; index < 4; index++) begin
      stage(0, make_miss(OP_PREFETCH, test_line(line_index), 0, 1'b0));
      line_index++;
      run_cycle();
    end
    run_cycle();
    if (count_entries(0) != 4)
      fail($sformatf("%0d prefetch entries, expected 4", count_entries(0)));

    // Beyond it: dropped, READ_L2 or untracked
    oneshots_before = oneshot_headers;
    stage(0, make_miss(OP_PREFETCH, test_line(line_index), 0, 1'b0));
    line_index++;
    run_cycle();
    run_cycle();
    expect_act(0, MISS_DROPPED);
    stage(0, make_miss(OP_RFO, test_line(line_index), 0, 1'b0));
    line_index++;
    run_cycle();
    run(20);
    expect_oneshots(mode == MODE_STANDARD ? 0 : 2, oneshots_before);

    // Demands fill the rest of the file
    for (int index = 4; index < MSHR_ENTRIES; index++) begin
      stage(0, new_demand(OP_LOAD, test_line(line_index)));
      line_index++;
      run_cycle();
    end
    run(30);
    if (count_entries(1) != MSHR_ENTRIES - 4) fail("demands did not fill the file");

    // A demand with no free entry
    prefetch_entries = count_entries(0);
    oneshots_before  = oneshot_headers;
    stage(0, new_demand(OP_LOAD, test_line(line_index)));
    line_index++;
    run_cycle();
    run_cycle();
    if (mode == MODE_RECLAIM) begin
      expect_act(0, MISS_ALLOCATED);
      if (count_entries(0) != prefetch_entries - 1) fail("no prefetch entry was reclaimed");
    end else begin
      expect_act(0, MISS_QUEUED);
    end
    run(20);
    expect_oneshots(mode == MODE_HOMELESS_D2P ? 1 : 0, oneshots_before);

    // With every entry a demand, the reclaim mode sends one untracked read
    if (mode == MODE_RECLAIM) begin
      while (count_entries(
          0
      ) > 0) begin
        stage(0, new_demand(OP_LOAD, test_line(line_index)));
        line_index++;
        run(2);
      end
      run(20);
      oneshots_before = oneshot_headers;
      stage(0, new_demand(OP_LOAD, test_line(line_index)));
      line_index++;
      run(2);
      expect_act(0, MISS_QUEUED);
      run(20);
      expect_oneshots(1, oneshots_before);
    end

    // A retried demand sends nothing more
    oneshots_before = oneshot_headers;
    req = new_demand(OP_LOAD, test_line(line_index));
    req.op.retried = 1'b1;
    demands[int'(req.op.tag)].op.retried = 1'b1;
    line_index++;
    stage(0, req);
    run(2);
    expect_act(0, MISS_QUEUED);
    run(20);
    expect_oneshots(0, oneshots_before);

    drain();
    check_sums();
  endtask

  task automatic expect_oneshots(int count, int sent_before);
    if (oneshot_headers - sent_before != count) begin
      fail($sformatf(
           "%0d one-shot requests in mode %s, expected %0d",
           oneshot_headers - sent_before,
           mode.name(),
           count
           ));
    end
  endtask

  task automatic check_sums();
    if (sum_untracked + sum_l2 != oneshot_headers) begin
      fail($sformatf(
           "untracked %0d and READ_L2 %0d counted, %0d sent", sum_untracked, sum_l2, oneshot_headers
           ));
    end
    if (mode != MODE_RECLAIM && (sum_untracked != 0 || sum_reclaim != 0)) begin
      fail("untracked or reclaim events outside the reclaim mode");
    end
  endtask

  // Eight loads merge, a ninth waits for the fill and then hits
  task automatic test_merge_limit();
    line_t line;
    int    idx;
    mode         = MODE_RECLAIM;
    responses_on = 1'b0;
    line         = test_line(7);

    // Three loads to one new line in one cycle share an entry
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      stage(port, new_demand(OP_LOAD, line));
    end
    run(2);
    expect_act(0, MISS_ALLOCATED);
    expect_act(1, MISS_MERGED);
    expect_act(2, MISS_MERGED);
    wait_sent(50);

    for (int round = 0; round < 2; round++) begin
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        stage(port, new_demand(OP_LOAD, line));
      end
      run_cycle();
    end
    run_cycle();
    idx = entry_of(line);
    if (idx < 0 || entries[idx].num_tags != MAX_MERGED) begin
      fail("eight loads did not merge into one entry");
    end
    if (rq_model.size() != 1 || rq_model[0].kind != WAIT_ID ||
        rq_model[0].wait_id != entries[idx].id) begin
      fail("the ninth load does not wait for the entry's ID");
    end
    drain();
  endtask

  // Demands queue for entries and come back oldest first, one per freed entry
  task automatic test_rq_order();
    int line_index;
    mode         = MODE_STANDARD;
    responses_on = 1'b0;
    line_index   = 0;
    for (int index = 0; index < MSHR_ENTRIES + 9; index++) begin
      stage(index % NUM_MISS_PORTS, new_demand(OP_LOAD, test_line(line_index)));
      line_index++;
      if (index % NUM_MISS_PORTS == NUM_MISS_PORTS - 1) begin
        run_cycle();
      end
    end
    run(40);
    if (rq_model.size() + rq_slots.size() + st_slots.size() != 9) begin
      fail($sformatf("%0d demands queued, expected 9", rq_model.size()));
    end
    drain();
  endtask

  // A full retry queue answers RETRY
  task automatic test_rq_full();
    int line_index;
    mode         = MODE_STANDARD;
    responses_on = 1'b0;
    line_index   = 0;
    sum_rq_retry = 0;
    for (int index = 0; index < 3 * (MSHR_ENTRIES + RQ_ENTRIES + 6); index++) begin
      stage(index % NUM_MISS_PORTS, new_demand(OP_LOAD, test_line(line_index)));
      line_index++;
      if (index % NUM_MISS_PORTS == NUM_MISS_PORTS - 1) begin
        run_cycle();
      end
      if (line_index >= MSHR_ENTRIES + RQ_ENTRIES + 6) break;
    end
    run(5);
    if (rq_model.size() + rq_slots.size() + st_slots.size() != RQ_ENTRIES) begin
      fail($sformatf("%0d queued, expected a full queue of %0d", rq_model.size(), RQ_ENTRIES));
    end
    if (sum_rq_retry == 0) fail("no RETRY counted with the retry queue full");
    drain();
  endtask

  // ID limits: untracked reads stop at 32 and prefetch-class IDs at 56 - MSHR_ENTRIES
  task automatic test_id_caps();
    int line_index;
    int expected_untracked;
    expected_untracked = int'(PREFETCH_ID_CAP) - MSHR_ENTRIES;
    if (expected_untracked > UNTRACKED_MAX) begin
      expected_untracked = UNTRACKED_MAX;
    end
    mode          = MODE_RECLAIM;
    responses_on  = 1'b0;
    cfg.watermark = 5'(MSHR_ENTRIES);
    line_index    = 0;
    sum_pf_drop   = 0;
    // One prefetch every three cycles, slower than the one-shot queue drains
    ready_percent = 100;
    for (int index = 0; index < 60; index++) begin
      stage(0, make_miss(OP_PREFETCH, test_line(line_index), 0, 1'b0));
      line_index++;
      run(3);
    end
    run(60);
    if (count_entries(0) != MSHR_ENTRIES || oneshot_headers != expected_untracked) begin
      fail($sformatf(
           "%0d prefetch entries and %0d untracked reads, expected %0d and %0d",
           count_entries(
               0
           ),
           oneshot_headers,
           MSHR_ENTRIES,
           expected_untracked
           ));
    end
    if (sum_pf_drop == 0) fail("no prefetch dropped at the ID limit");

    // Demands still find entries by reclaim and IDs for their reads
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      stage(port, new_demand(OP_LOAD, test_line(200 + port)));
    end
    run(2);
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      expect_act(port, MISS_ALLOCATED);
    end
    run(20);
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      int idx;
      idx = entry_of(test_line(200 + port));
      if (idx < 0 || entries[idx].phase != P_SENT) fail("a reclaiming demand did not send");
    end
    drain();
  endtask

  // A load to a line in the write-back buffer waits for its release
  task automatic test_wb_wait();
    line_t line;
    mode                = MODE_RECLAIM;
    line                = test_line(3);
    wb_release_at[line] = cycle + 30;
    stage(0, new_demand(OP_LOAD, line));
    stage(1, make_miss(OP_PREFETCH, line, 0, 1'b0));
    run(2);
    expect_act(0, MISS_QUEUED);
    expect_act(1, MISS_DROPPED);
    if (rq_model.size() != 1 || rq_model[0].kind != WAIT_LINE)
      fail("load does not wait for the line");
    drain();
  endtask

  // A demand adopts an untracked read and a store behind a READ_SHARED reissues
  task automatic test_adopt();
    line_t line;
    int    idx;
    mode          = MODE_RECLAIM;
    cfg.watermark = 5'd0;
    responses_on  = 1'b0;
    line          = test_line(9);
    stage(0, make_miss(OP_PREFETCH, line, 0, 1'b0));
    run(2);
    run(10);
    if (oneshot_headers != 1) fail("prefetch at the watermark did not go untracked");
    stage(0, new_demand(OP_STORE, line));
    run(2);
    expect_act(0, MISS_ALLOCATED);
    idx = entry_of(line);
    if (idx < 0 || entries[idx].phase != P_SENT) fail("the store did not adopt the untracked read");
    grant_shared_percent = 100;
    run(10);
    if (header_count != 1) fail("an adopting demand sent a request");
    drain();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    int cycles;
    string mode_name;

    errors               = 0;
    decisions            = 0;
    cycle                = 0;
    header_count         = 0;
    oneshot_headers      = 0;
    ready_percent        = 80;
    inject_ready_percent = 70;
    latency_min          = 10;
    latency_max          = 60;
    responses_on         = 1'b1;
    generate_on          = 1'b0;
    generate_percent     = 0;
    evict_percent        = 0;
    grant_shared_percent = 30;
    beat_hold_percent    = 30;
    beat_kept_reclaims   = 0;
    sum_full             = 0;
    sum_untracked        = 0;
    sum_l2               = 0;
    sum_reclaim          = 0;
    sum_d2p              = 0;
    sum_rq_retry         = 0;
    sum_pf_drop          = 0;
    rst_n                = 1'b0;
    cfg                  = '0;
    cfg.watermark        = 5'((MSHR_ENTRIES * 7) / 10);
    cfg.mode             = MODE_RECLAIM;
    miss_req             = '0;
    mshr_req_ready       = 1'b0;
    req_sent             = '0;
    inj_ready            = 1'b0;
    st_inj_ready         = 1'b0;
    reset_models();

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "random";
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = 0;
    end
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 20000;
    void'($value$plusargs("BEAT_HOLD=%d", beat_hold_percent));
    if (!$value$plusargs("MODE=%s", mode_name)) mode_name = "reclaim";
    case (mode_name)
      "standard": mode = MODE_STANDARD;
      "homeless": mode = MODE_HOMELESS;
      "d2p":      mode = MODE_HOMELESS_D2P;
      default:    mode = MODE_RECLAIM;
    endcase
    for (int index = 0; index < LINE_POOL; index++) begin
      line_pool[index] = line_t'({$urandom(), $urandom()});
      line_pool[index][SET_W-1:0] = 6'(index % 5);
    end

    reset_dut();
    case (test_name)
      "random":        test_random(cycles);
      "random_reset":  test_random_reset(cycles);
      "upgrade":       test_upgrade();
      "reclaim_burst": test_reclaim_burst(1'b0);
      "reclaim_race":  test_reclaim_burst(1'b1);
      "reclaim_beat":  test_reclaim_beat(24);
      "mode_table":    test_mode_table();
      "merge_limit":   test_merge_limit();
      "rq_order":      test_rq_order();
      "rq_full":       test_rq_full();
      "id_caps":       test_id_caps();
      "wb_wait":       test_wb_wait();
      "adopt":         test_adopt();
      "parity":        test_parity(cycles);
      default:         fail({"unknown test ", test_name});
    endcase

    if (errors == 0) begin
      $display("tb_mshr %s %s: passed (MSHR_ENTRIES %0d, RQ_ENTRIES %0d, seed %0d)", test_name,
               mode.name(), MSHR_ENTRIES, RQ_ENTRIES, seed);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_mshr %s %s: %0d failures", test_name, mode.name(), errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
