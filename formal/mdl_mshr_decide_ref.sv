// Reference for the proof of the miss decision: the decision in its serial form, port by port,
// each port taking the counts that the ports before it leave. It is not part of the design.
// A reclaim of a sent prefetch counts against the untracked-ID room of the ports after it.
module mdl_mshr_decide_ref
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter  int unsigned ONESHOT_ENTRIES = 4,
    localparam int unsigned ONESHOT_CNT_W   = $clog2(ONESHOT_ENTRIES + 1),
    localparam int unsigned BUSY_W          = $clog2(MSHR_ENTRIES + 1)
) (
    input miss_mode_e       mode_i,
    input logic       [4:0] watermark_i,

    // Misses of this cycle and their searches
    input miss_req_t  [NUM_MISS_PORTS-1:0]                      miss_req_i,
    input logic       [NUM_MISS_PORTS-1:0]                      hit_i,
    input mshr_idx_t  [NUM_MISS_PORTS-1:0]                      hit_idx_i,
    input logic       [NUM_MISS_PORTS-1:0][   MERGED_CNT_W-1:0] hit_loads_i,
    input logic       [NUM_MISS_PORTS-1:0]                      hit_waiting_i,
    input id_t        [NUM_MISS_PORTS-1:0]                      hit_id_i,
    input logic       [NUM_MISS_PORTS-1:0]                      hit_no_merge_i,
    input logic       [NUM_MISS_PORTS-1:0]                      fill_race_i,
    input logic       [NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] same_line_i,
    input logic       [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] oneshot_hit_i,
    input id_search_t [NUM_MISS_PORTS-1:0]                      id_search_i,
    input logic       [NUM_MISS_PORTS-1:0]                      wb_hit_i,

    // Entries: free ones, reclaim victims in the order they are taken, and the count
    input logic      [  MSHR_ENTRIES-1:0] free_open_i,
    input logic      [  MSHR_ENTRIES-1:0] free_reserved_i,
    input logic      [NUM_MISS_PORTS-1:0] victim_found_i,
    input mshr_idx_t [NUM_MISS_PORTS-1:0] victim_idx_i,
    input logic      [NUM_MISS_PORTS-1:0] victim_sent_i,
    input id_t       [NUM_MISS_PORTS-1:0] victim_id_i,
    input logic      [        BUSY_W-1:0] busy_i,

    // IDs held by prefetch-class entries, untracked reads and READ_L2 together, and by the
    // untracked reads and READ_L2 alone
    input logic [ID_W:0] prefetch_ids_i,
    input logic [ID_W:0] untracked_ids_i,

    // One-shot queue and retry queue room
    input logic [ONESHOT_ENTRIES-1:0] oneshot_busy_i,
    input logic [  ONESHOT_CNT_W-1:0] oneshot_free_i,
    input logic [         RQ_IDX_W:0] rq_room_i,

    // Decision
    output miss_rsp_t  [ NUM_MISS_PORTS-1:0]      rsp_o,
    output logic       [ NUM_MISS_PORTS-1:0]      take_o,
    output logic       [ NUM_MISS_PORTS-1:0]      adopt_o,
    output logic       [ NUM_MISS_PORTS-1:0]      reclaim_o,
    output logic       [ NUM_MISS_PORTS-1:0]      add_load_o,
    output logic       [ NUM_MISS_PORTS-1:0][2:0] load_slot_o,
    output logic       [ NUM_MISS_PORTS-1:0]      add_store_o,
    output id_update_t [ NUM_MISS_PORTS-1:0]      id_update_o,
    output rq_push_t   [ NUM_MISS_PORTS-1:0]      rq_push_o,
    output mshr_req_t  [ NUM_MISS_PORTS-1:0]      oneshot_push_o,
    output logic       [ONESHOT_ENTRIES-1:0]      oneshot_cancel_o,
    output logic                                  release_o,

    // Events
    output logic [1:0] reclaim_cnt_o,
    output logic [1:0] pf_drop_cnt_o,
    output logic [1:0] rq_retry_cnt_o
);

  // Up to three picks, in arrays of four so that a count never runs past the end
  localparam int unsigned PICKS = NUM_MISS_PORTS;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned CAP_W = ID_W + 2;
  localparam int unsigned COUNT_W = 7;
  localparam logic [CAP_W-1:0] PREFETCH_ID_CAP = CAP_W'(WB_ID_BASE - MSHR_ENTRIES);
  localparam logic [CAP_W-1:0] UNTRACKED_ID_CAP = CAP_W'(UNTRACKED_MAX);

  typedef logic [1:0] count_t;

  // Lowest few entries of a mask
  typedef struct packed {
    logic [SLOTS-1:0]      found;
    mshr_idx_t [SLOTS-1:0] idx;
  } pick_t;

  function automatic pick_t pick_lowest(logic [MSHR_ENTRIES-1:0] mask, int unsigned picks);
    pick_t                    pick;
    logic  [MSHR_ENTRIES-1:0] rest;
    pick = '0;
    rest = mask;
    for (int n = 0; n < picks; n++) begin
      for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
        if (rest[idx]) begin
          pick.found[n] = 1'b1;
          pick.idx[n]   = mshr_idx_t'(idx);
        end
      end
      if (pick.found[n]) begin
        rest[int'(pick.idx[n])] = 1'b0;
      end
    end
    return pick;
  endfunction

  // Entries and limits, all from registered state
  pick_t             open_pick;
  pick_t             reserved_pick;
  pick_t             victim_pick;
  logic  [SLOTS-1:0] victim_sent;
  id_t   [SLOTS-1:0] victim_id;
  logic  [SLOTS-1:0] below_watermark;
  logic  [SLOTS-1:0] prefetch_id_room;
  logic  [SLOTS-1:0] untracked_id_room;
  logic  [SLOTS-1:0] untracked_id_fit;
  logic  [SLOTS-1:0] rq_slot;
  logic  [SLOTS-1:0] oneshot_slot;

  assign open_pick     = pick_lowest(free_open_i, PICKS);
  assign reserved_pick = pick_lowest(free_reserved_i, PICKS);

  // Victims, with a fourth that is never found
  always_comb begin
    victim_pick                  = '0;
    victim_sent                  = '0;
    victim_id                    = '0;
    victim_pick.found[PICKS-1:0] = victim_found_i;
    victim_pick.idx[PICKS-1:0]   = victim_idx_i;
    victim_sent[PICKS-1:0]       = victim_sent_i;
    victim_id[PICKS-1:0]         = victim_id_i;
  end

  // Entry n of each count is whether n earlier takers still leave room
  always_comb begin
    for (int n = 0; n < SLOTS; n++) begin
      below_watermark[n]   = COUNT_W'(busy_i) + COUNT_W'(n) + 1'b1 <= COUNT_W'(watermark_i);
      prefetch_id_room[n]  = CAP_W'(prefetch_ids_i) + CAP_W'(n) + 1'b1 <= PREFETCH_ID_CAP;
      untracked_id_room[n] = CAP_W'(untracked_ids_i) + CAP_W'(n) + 1'b1 <= UNTRACKED_ID_CAP;
      untracked_id_fit[n]  = CAP_W'(untracked_ids_i) + CAP_W'(n) <= UNTRACKED_ID_CAP;
      rq_slot[n]           = (RQ_IDX_W + 1)'(n) < rq_room_i;
      oneshot_slot[n]      = ONESHOT_CNT_W'(n) < oneshot_free_i;
    end
  end

  // Per-port classes that depend on no other port
  logic  [NUM_MISS_PORTS-1:0] valid;
  logic  [NUM_MISS_PORTS-1:0] demand;
  logic  [NUM_MISS_PORTS-1:0] store;
  logic  [NUM_MISS_PORTS-1:0] retried;
  logic  [NUM_MISS_PORTS-1:0] late_prefetch;
  logic  [NUM_MISS_PORTS-1:0] oneshot_waiting;
  logic  [NUM_MISS_PORTS-1:0] oneshot_held;
  line_t [NUM_MISS_PORTS-1:0] line;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      valid[port]           = miss_req_i[port].valid;
      demand[port]          = miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE};
      store[port]           = miss_req_i[port].op.kind == OP_STORE;
      retried[port]         = miss_req_i[port].op.retried;
      line[port]            = line_of(miss_req_i[port].op.paddr);
      oneshot_waiting[port] = |(oneshot_hit_i[port] & ~oneshot_busy_i);
      oneshot_held[port]    = |(oneshot_hit_i[port] & oneshot_busy_i);
      late_prefetch[port]   = 1'b0;
    end

    // A prefetch on a port below a demand would be decided out of order, so it is dropped
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      for (int other = port + 1; other < NUM_MISS_PORTS; other++) begin
        if (!demand[port] && valid[other] && demand[other]) begin
          late_prefetch[port] = 1'b1;
        end
      end
    end
  end

  // Decision, port by port
  miss_act_e                      act          [NUM_MISS_PORTS];
  logic      [NUM_MISS_PORTS-1:0] has_entry;
  logic      [NUM_MISS_PORTS-1:0] queue_wanted;
  rq_wait_e                       wait_kind    [NUM_MISS_PORTS];
  id_t                            wait_id      [NUM_MISS_PORTS];

  always_comb begin
    count_t                         used_open;
    count_t                         used_reserved;
    count_t                         used_victim;
    count_t                         used_oneshot;
    count_t                         used_rq;
    count_t                         allocated;
    count_t                         prefetch_added;
    count_t                         moved;
    logic                           leader_found;
    logic      [NUM_MISS_PORTS-1:0] leader;
    logic      [  MERGED_CNT_W-1:0] loads_before;
    logic                           entry_ready;
    mshr_idx_t                      entry_idx;
    logic                           entry_reserved;
    logic                           oneshot_wanted;
    logic                           bypassed;
    logic                           ids_ok;
    logic                           prefetch_ok;
    mshr_req_t                      oneshot;

    rsp_o            = '0;
    take_o           = '0;
    adopt_o          = '0;
    reclaim_o        = '0;
    add_load_o       = '0;
    load_slot_o      = '0;
    add_store_o      = '0;
    id_update_o      = '0;
    rq_push_o        = '0;
    oneshot_push_o   = '0;
    oneshot_cancel_o = '0;
    release_o        = 1'b0;
    reclaim_cnt_o    = '0;
    pf_drop_cnt_o    = '0;
    rq_retry_cnt_o   = '0;
    has_entry        = '0;
    queue_wanted     = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      act[port]       = MISS_REPLAY;
      wait_kind[port] = WAIT_NONE;
      wait_id[port]   = '0;
    end

    used_open      = '0;
    used_reserved  = '0;
    used_victim    = '0;
    used_oneshot   = '0;
    used_rq        = '0;
    allocated      = '0;
    prefetch_added = '0;
    moved          = '0;

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      oneshot        = '0;
      bypassed       = 1'b0;
      oneshot_wanted = 1'b0;
      leader         = '0;
      loads_before   = '0;
      entry_ready    = 1'b0;
      entry_idx      = '0;
      entry_reserved = 1'b0;

      // First earlier miss of this line, and the loads that earlier misses of it merged
      for (int other = 0; other < port; other++) begin
        if (same_line_i[port][other] && valid[other] && (demand[other] || !demand[port])) begin
          if (leader == '0) begin
            leader[other] = 1'b1;
          end
          if (add_load_o[other]) begin
            loads_before = loads_before + 1'b1;
          end
        end
      end
      leader_found = leader != '0;

      // Entry this miss could take
      if (retried[port] && reserved_pick.found[used_reserved]) begin
        entry_ready    = 1'b1;
        entry_idx      = reserved_pick.idx[used_reserved];
        entry_reserved = 1'b1;
      end else if (open_pick.found[used_open]) begin
        entry_ready = 1'b1;
        entry_idx   = open_pick.idx[used_open];
      end

      ids_ok      = prefetch_id_room[prefetch_added] && untracked_id_room[used_oneshot+moved];
      prefetch_ok = prefetch_id_room[prefetch_added] && untracked_id_fit[used_oneshot+moved];

      if (valid[port]) begin
        if (late_prefetch[port]) begin
          act[port] = MISS_DROPPED;
        end else if (fill_race_i[port] || (hit_i[port] && hit_no_merge_i[port])) begin
          // The line's fill is being claimed or installed
          act[port] = demand[port] ? MISS_REPLAY : MISS_DROPPED;
        end else if (hit_i[port]) begin
          if (!demand[port]) begin
            act[port] = MISS_DROPPED;
          end else if (store[port]) begin
            act[port]         = MISS_MERGED;
            rsp_o[port].entry = hit_idx_i[port];
            add_store_o[port] = 1'b1;
          end else if ((hit_loads_i[port] + loads_before) < MERGED_CNT_W'(MAX_MERGED)) begin
            act[port]         = MISS_MERGED;
            rsp_o[port].entry = hit_idx_i[port];
            add_load_o[port]  = 1'b1;
            load_slot_o[port] = 3'(hit_loads_i[port] + loads_before);
          end else if (hit_waiting_i[port]) begin
            // A ninth load waits for the entry's fill in the retry queue and then hits
            queue_wanted[port] = 1'b1;
            wait_kind[port]    = WAIT_ID;
            wait_id[port]      = hit_id_i[port];
          end else begin
            act[port] = MISS_REPLAY;
          end
        end else if (leader_found) begin
          if (!demand[port]) begin
            act[port] = MISS_DROPPED;
          end else begin
            for (int other = 0; other < port; other++) begin
              if (leader[other]) begin
                if (has_entry[other]) begin
                  act[port]         = MISS_MERGED;
                  rsp_o[port].entry = rsp_o[other].entry;
                  add_store_o[port] = store[port];
                  add_load_o[port]  = !store[port];
                  load_slot_o[port] = 3'(loads_before);
                end else if (queue_wanted[other]) begin
                  queue_wanted[port] = 1'b1;
                  wait_kind[port]    = wait_kind[other];
                  wait_id[port]      = wait_id[other];
                end else begin
                  act[port] = act[other];
                end
              end
            end
          end
        end else if (wb_hit_i[port]) begin
          if (demand[port]) begin
            queue_wanted[port] = 1'b1;
            wait_kind[port]    = WAIT_LINE;
          end else begin
            act[port] = MISS_DROPPED;
          end
        end else if (oneshot_held[port]) begin
          // The line's one-shot read is on the link and has no ID yet
          act[port] = demand[port] ? MISS_REPLAY : MISS_DROPPED;
        end else if (id_search_i[port].hit) begin
          if (!demand[port]) begin
            act[port] = MISS_DROPPED;
          end else if ((id_search_i[port].owner == OWNER_UNTRACKED) && entry_ready) begin
            act[port]               = MISS_ALLOCATED;
            rsp_o[port].entry       = entry_idx;
            take_o[port]            = 1'b1;
            adopt_o[port]           = 1'b1;
            add_store_o[port]       = store[port];
            add_load_o[port]        = !store[port];
            id_update_o[port].valid = 1'b1;
            id_update_o[port].id    = id_search_i[port].id;
            id_update_o[port].owner = OWNER_MSHR;
            id_update_o[port].entry = entry_idx;
            allocated               = allocated + 1'b1;
            if (entry_reserved) begin
              used_reserved = used_reserved + 1'b1;
            end else begin
              used_open = used_open + 1'b1;
            end
          end else begin
            queue_wanted[port] = 1'b1;
            wait_kind[port]    = WAIT_ID;
            wait_id[port]      = id_search_i[port].id;
          end
        end else if (!demand[port]) begin
          // Prefetch class, new line
          if (oneshot_waiting[port]) begin
            act[port] = MISS_DROPPED;
          end else if (below_watermark[allocated] && open_pick.found[used_open] && prefetch_ok) begin
            act[port]         = MISS_ALLOCATED;
            rsp_o[port].entry = open_pick.idx[used_open];
            take_o[port]      = 1'b1;
            used_open         = used_open + 1'b1;
            allocated         = allocated + 1'b1;
            prefetch_added    = prefetch_added + 1'b1;
          end else if ((mode_i != MODE_STANDARD) && ids_ok && oneshot_slot[used_oneshot]) begin
            act[port]      = MISS_DROPPED;
            bypassed       = 1'b1;
            oneshot.valid  = 1'b1;
            oneshot.line   = line[port];
            oneshot.demand = 1'b0;
            if (mode_i == MODE_RECLAIM) begin
              oneshot.op    = miss_req_i[port].write ? REQ_READ_UNIQUE : REQ_READ_SHARED;
              oneshot.owner = OWNER_UNTRACKED;
            end else begin
              oneshot.op    = REQ_READ_L2;
              oneshot.owner = OWNER_L2;
            end
          end else begin
            act[port] = MISS_DROPPED;
          end
        end else begin
          // Demand, new line
          if (entry_ready) begin
            act[port]         = MISS_ALLOCATED;
            rsp_o[port].entry = entry_idx;
            take_o[port]      = 1'b1;
            add_store_o[port] = store[port];
            add_load_o[port]  = !store[port];
            allocated         = allocated + 1'b1;
            oneshot_cancel_o  = oneshot_cancel_o | oneshot_hit_i[port];
            if (entry_reserved) begin
              used_reserved = used_reserved + 1'b1;
            end else begin
              used_open = used_open + 1'b1;
            end
          end else if ((mode_i == MODE_RECLAIM) && victim_pick.found[used_victim]) begin
            act[port]         = MISS_ALLOCATED;
            rsp_o[port].entry = victim_pick.idx[used_victim];
            take_o[port]      = 1'b1;
            reclaim_o[port]   = 1'b1;
            add_store_o[port] = store[port];
            add_load_o[port]  = !store[port];
            oneshot_cancel_o  = oneshot_cancel_o | oneshot_hit_i[port];
            reclaim_cnt_o     = reclaim_cnt_o + 1'b1;
            if (victim_sent[used_victim]) begin
              id_update_o[port].valid = 1'b1;
              id_update_o[port].id    = victim_id[used_victim];
              id_update_o[port].owner = OWNER_UNTRACKED;
              id_update_o[port].entry = victim_pick.idx[used_victim];
              moved                   = moved + 1'b1;
            end else begin
              pf_drop_cnt_o = pf_drop_cnt_o + 1'b1;
            end
            used_victim = used_victim + 1'b1;
          end else begin
            queue_wanted[port] = 1'b1;
            wait_kind[port] = WAIT_ENTRY;
            oneshot_wanted     = !retried[port] && !oneshot_waiting[port]
                              && (mode_i inside {MODE_HOMELESS_D2P, MODE_RECLAIM});
            oneshot.valid = 1'b1;
            oneshot.line = line[port];
            oneshot.demand = 1'b1;
            if (mode_i == MODE_RECLAIM) begin
              oneshot.op    = miss_req_i[port].write ? REQ_READ_UNIQUE : REQ_READ_SHARED;
              oneshot.owner = OWNER_UNTRACKED;
            end else begin
              oneshot.op    = REQ_READ_L2;
              oneshot.owner = OWNER_L2;
            end
          end
        end

        // Retry queue, when it has room, and the demand's one-shot read
        if (queue_wanted[port]) begin
          if (rq_slot[used_rq]) begin
            act[port] = MISS_QUEUED;
            rq_push_o[used_rq].valid = 1'b1;
            rq_push_o[used_rq].entry.op = miss_req_i[port].op;
            rq_push_o[used_rq].entry.wait_kind = wait_kind[port];
            rq_push_o[used_rq].entry.wait_id = wait_id[port];
            rq_push_o[used_rq].entry.par = ^{miss_req_i[port].op, wait_kind[port], wait_id[port]};
            used_rq = used_rq + 1'b1;
            if (oneshot_wanted && ids_ok && oneshot_slot[used_oneshot]) begin
              bypassed = 1'b1;
            end
          end else begin
            act[port]      = MISS_RETRY;
            rq_retry_cnt_o = rq_retry_cnt_o + 1'b1;
          end
        end

        if (bypassed) begin
          oneshot_push_o[used_oneshot] = oneshot;
          used_oneshot                 = used_oneshot + 1'b1;
          prefetch_added               = prefetch_added + 1'b1;
        end

        if (!demand[port] && (act[port] == MISS_DROPPED) && !bypassed) begin
          pf_drop_cnt_o = pf_drop_cnt_o + 1'b1;
        end

        has_entry[port]   = act[port] inside {MISS_MERGED, MISS_ALLOCATED};
        rsp_o[port].valid = 1'b1;
        rsp_o[port].act   = act[port];
        if (retried[port] && !(act[port] inside {MISS_ALLOCATED, MISS_REPLAY})) begin
          release_o = 1'b1;
        end
      end
    end
  end

endmodule
