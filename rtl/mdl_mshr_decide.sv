// Miss decision of the MSHR file for the up to three misses of one cycle, in their S3.
// Demands are decided before prefetch-class misses, each in port order, and each miss sees
// the entries, retry-queue slots and one-shot slots that the misses before it have taken.
// Misses to one new line share the entry of the first. The miss mode chooses what a miss
// that needs a new entry does when it cannot have one.
module mdl_mshr_decide
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter  int unsigned ONESHOT_ENTRIES = 4,
    localparam int unsigned ONESHOT_CNT_W   = $clog2(ONESHOT_ENTRIES + 1),
    localparam int unsigned BUSY_W          = $clog2(MSHR_ENTRIES + 1)
) (
    input miss_mode_e       mode_i,
    input logic       [4:0] watermark_i,

    // Misses of this cycle
    input miss_req_t  [NUM_MISS_PORTS-1:0] miss_req_i,
    input id_search_t [NUM_MISS_PORTS-1:0] id_search_i,
    input logic       [NUM_MISS_PORTS-1:0] wb_hit_i,

    // A fill of this line is in its M-lane S3
    input logic  fill_line_valid_i,
    input line_t fill_line_i,

    // Entries
    input logic  [MSHR_ENTRIES-1:0]                   entry_valid_i,
    input line_t [MSHR_ENTRIES-1:0]                   entry_line_i,
    input logic  [MSHR_ENTRIES-1:0]                   entry_sent_i,
    input logic  [MSHR_ENTRIES-1:0]                   entry_waiting_i,
    input id_t   [MSHR_ENTRIES-1:0]                   entry_id_i,
    input logic  [MSHR_ENTRIES-1:0][MERGED_CNT_W-1:0] entry_loads_i,
    input logic  [MSHR_ENTRIES-1:0]                   no_merge_i,
    input logic  [MSHR_ENTRIES-1:0]                   reclaimable_i,
    input logic  [MSHR_ENTRIES-1:0]                   free_open_i,
    input logic  [MSHR_ENTRIES-1:0]                   free_reserved_i,
    input logic  [      BUSY_W-1:0]                   busy_i,

    // IDs held by prefetch-class entries, untracked reads and READ_L2 together, and by the
    // untracked reads and READ_L2 alone
    input logic [ID_W:0] prefetch_ids_i,
    input logic [ID_W:0] untracked_ids_i,

    // One-shot queue and retry queue room
    input logic  [ONESHOT_ENTRIES-1:0] oneshot_valid_i,
    input logic  [ONESHOT_ENTRIES-1:0] oneshot_busy_i,
    input line_t [ONESHOT_ENTRIES-1:0] oneshot_line_i,
    input logic  [  ONESHOT_CNT_W-1:0] oneshot_free_i,
    input logic  [         RQ_IDX_W:0] rq_room_i,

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

  // Up to three picks, in arrays of four so that a pick counter never runs past the end
  localparam int unsigned PICKS = NUM_MISS_PORTS;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned CAP_W = ID_W + 2;
  localparam int unsigned COUNT_W = 7;
  localparam logic [CAP_W-1:0] PREFETCH_ID_CAP = CAP_W'(WB_ID_BASE - MSHR_ENTRIES);
  localparam logic [CAP_W-1:0] UNTRACKED_ID_CAP = CAP_W'(UNTRACKED_MAX);

  // Lowest few entries of a mask
  typedef struct packed {
    logic [SLOTS-1:0]      found;
    mshr_idx_t [SLOTS-1:0] idx;
  } pick_t;

  function automatic pick_t pick_lowest(logic [MSHR_ENTRIES-1:0] mask);
    pick_t                    pick;
    logic  [MSHR_ENTRIES-1:0] rest;
    pick = '0;
    rest = mask;
    for (int n = 0; n < PICKS; n++) begin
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

  // Per-port searches
  line_t     [NUM_MISS_PORTS-1:0]                      line;
  logic      [NUM_MISS_PORTS-1:0]                      demand;
  logic      [NUM_MISS_PORTS-1:0]                      store;
  logic      [NUM_MISS_PORTS-1:0][   MSHR_ENTRIES-1:0] entry_hit;
  logic      [NUM_MISS_PORTS-1:0]                      hit;
  mshr_idx_t [NUM_MISS_PORTS-1:0]                      hit_idx;
  logic      [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] oneshot_hit;
  logic      [NUM_MISS_PORTS-1:0]                      fill_race;
  logic      [NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] same_line;
  logic      [  MSHR_ENTRIES-1:0]                      hit_any;
  logic      [NUM_MISS_PORTS-1:0][   MERGED_CNT_W-1:0] hit_loads;
  logic      [NUM_MISS_PORTS-1:0]                      hit_waiting;
  id_t       [NUM_MISS_PORTS-1:0]                      hit_id;

  always_comb begin
    hit_any = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      line[port]    = line_of(miss_req_i[port].op.paddr);
      demand[port]  = miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE};
      store[port]   = miss_req_i[port].op.kind == OP_STORE;
      hit[port]     = 1'b0;
      hit_idx[port] = '0;
      for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
        entry_hit[port][idx] = miss_req_i[port].valid && entry_valid_i[idx]
                            && (entry_line_i[idx] == line[port]);
        if (entry_hit[port][idx]) begin
          hit[port]     = 1'b1;
          hit_idx[port] = mshr_idx_t'(idx);
        end
      end
      hit_any           = hit_any | entry_hit[port];
      hit_loads[port]   = '0;
      hit_waiting[port] = 1'b0;
      hit_id[port]      = '0;
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (entry_hit[port][idx]) begin
          hit_loads[port]   = hit_loads[port] | entry_loads_i[idx];
          hit_waiting[port] = hit_waiting[port] | entry_waiting_i[idx];
          hit_id[port]      = hit_id[port] | entry_id_i[idx];
        end
      end
      for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
        oneshot_hit[port][slot] = oneshot_valid_i[slot] && (oneshot_line_i[slot] == line[port]);
      end
      fill_race[port] = fill_line_valid_i && (fill_line_i == line[port]);
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      for (int other = 0; other < NUM_MISS_PORTS; other++) begin
        same_line[port][other] = (port != other) && miss_req_i[other].valid
                              && (line[port] == line[other]);
      end
    end
  end

  // Free entries and reclaim victims. An entry that a miss of this cycle hits is not
  // reclaimed, because that miss merges into it.
  pick_t open_pick;
  pick_t reserved_pick;
  pick_t victim_pick;

  assign open_pick     = pick_lowest(free_open_i);
  assign reserved_pick = pick_lowest(free_reserved_i);
  assign victim_pick   = pick_lowest(reclaimable_i & ~hit_any);

  // Whether each victim was sent, and its ID
  logic [SLOTS-1:0] victim_sent;
  id_t  [SLOTS-1:0] victim_id;

  always_comb begin
    victim_sent = '0;
    victim_id   = '0;
    for (int n = 0; n < PICKS; n++) begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (victim_pick.found[n] && (victim_pick.idx[n] == mshr_idx_t'(idx))) begin
          victim_sent[n] = entry_sent_i[idx];
          victim_id[n]   = entry_id_i[idx];
        end
      end
    end
  end

  // Decision, demands first
  miss_act_e                      act          [NUM_MISS_PORTS];
  logic      [NUM_MISS_PORTS-1:0] has_entry;
  logic      [NUM_MISS_PORTS-1:0] queue_wanted;
  rq_wait_e                       wait_kind    [NUM_MISS_PORTS];
  id_t                            wait_id      [NUM_MISS_PORTS];

  always_comb begin
    logic        [               1:0] used_open;
    logic        [               1:0] used_reserved;
    logic        [               1:0] used_victim;
    logic        [               1:0] used_oneshot;
    logic        [               1:0] used_rq;
    logic        [       COUNT_W-1:0] allocated;
    logic        [         CAP_W-1:0] prefetch_ids;
    logic        [         CAP_W-1:0] untracked_ids;
    logic        [NUM_MISS_PORTS-1:0] processed;
    logic                             retried;
    logic                             leader_found;
    int unsigned                      leader;
    logic        [  MERGED_CNT_W-1:0] loads_before;
    logic                             entry_ready;
    mshr_idx_t                        entry_idx;
    logic                             entry_reserved;
    logic                             oneshot_waiting;
    logic                             oneshot_held;
    logic                             oneshot_wanted;
    logic                             bypassed;
    logic                             ids_ok;
    logic                             prefetch_ok;
    mshr_req_t                        oneshot;
    mshr_idx_t                        hit_entry;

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

    used_open     = '0;
    used_reserved = '0;
    used_victim   = '0;
    used_oneshot  = '0;
    used_rq       = '0;
    allocated     = '0;
    prefetch_ids  = CAP_W'(prefetch_ids_i);
    untracked_ids = CAP_W'(untracked_ids_i);
    processed     = '0;

    for (int pass = 0; pass < 2; pass++) begin
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        retried         = miss_req_i[port].op.retried;
        hit_entry       = hit_idx[port];
        oneshot         = '0;
        bypassed        = 1'b0;
        oneshot_wanted  = 1'b0;
        leader_found    = 1'b0;
        leader          = 0;
        loads_before    = '0;
        entry_ready     = 1'b0;
        entry_idx       = '0;
        entry_reserved  = 1'b0;
        oneshot_waiting = 1'b0;
        oneshot_held    = 1'b0;
        ids_ok          = 1'b0;
        prefetch_ok     = 1'b0;
        if (miss_req_i[port].valid && (demand[port] == (pass == 0))) begin
          // First earlier miss of this line, and the loads it and others merged
          for (int other = 0; other < NUM_MISS_PORTS; other++) begin
            if (processed[other] && same_line[port][other]) begin
              if (!leader_found) begin
                leader_found = 1'b1;
                leader       = other;
              end
              if (add_load_o[other]) begin
                loads_before = loads_before + 1'b1;
              end
            end
          end

          // Entry this miss could take
          if (retried && reserved_pick.found[used_reserved]) begin
            entry_ready    = 1'b1;
            entry_idx      = reserved_pick.idx[used_reserved];
            entry_reserved = 1'b1;
          end else if (open_pick.found[used_open]) begin
            entry_ready = 1'b1;
            entry_idx   = open_pick.idx[used_open];
          end

          oneshot_waiting = |(oneshot_hit[port] & ~oneshot_busy_i);
          oneshot_held = |(oneshot_hit[port] & oneshot_busy_i);
          ids_ok          = ((prefetch_ids + 1'b1) <= PREFETCH_ID_CAP)
                         && ((untracked_ids + 1'b1) <= UNTRACKED_ID_CAP);
          prefetch_ok     = ((prefetch_ids + 1'b1) <= PREFETCH_ID_CAP)
                         && (untracked_ids <= UNTRACKED_ID_CAP);

          if (fill_race[port] || (hit[port] && no_merge_i[int'(hit_entry)])) begin
            // The line's fill is being claimed or installed
            act[port] = demand[port] ? MISS_REPLAY : MISS_DROPPED;
          end else if (hit[port]) begin
            if (!demand[port]) begin
              act[port] = MISS_DROPPED;
            end else if (store[port]) begin
              act[port]         = MISS_MERGED;
              rsp_o[port].entry = hit_entry;
              add_store_o[port] = 1'b1;
            end else if ((hit_loads[port] + loads_before) < MERGED_CNT_W'(MAX_MERGED)) begin
              act[port]         = MISS_MERGED;
              rsp_o[port].entry = hit_entry;
              add_load_o[port]  = 1'b1;
              load_slot_o[port] = 3'(hit_loads[port] + loads_before);
            end else if (hit_waiting[port]) begin
              // A ninth load waits for the entry's fill in the retry queue and then hits
              queue_wanted[port] = 1'b1;
              wait_kind[port]    = WAIT_ID;
              wait_id[port]      = hit_id[port];
            end else begin
              act[port] = MISS_REPLAY;
            end
          end else if (leader_found) begin
            if (!demand[port]) begin
              act[port] = MISS_DROPPED;
            end else if (has_entry[leader]) begin
              act[port]         = MISS_MERGED;
              rsp_o[port].entry = rsp_o[leader].entry;
              add_store_o[port] = store[port];
              add_load_o[port]  = !store[port];
              load_slot_o[port] = 3'(loads_before);
            end else if (queue_wanted[leader]) begin
              queue_wanted[port] = 1'b1;
              wait_kind[port]    = wait_kind[leader];
              wait_id[port]      = wait_id[leader];
            end else begin
              act[port] = act[leader];
            end
          end else if (wb_hit_i[port]) begin
            if (demand[port]) begin
              queue_wanted[port] = 1'b1;
              wait_kind[port]    = WAIT_LINE;
            end else begin
              act[port] = MISS_DROPPED;
            end
          end else if (oneshot_held) begin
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
            if (oneshot_waiting) begin
              act[port] = MISS_DROPPED;
            end else if ((COUNT_W'(busy_i) + allocated + 1'b1 <= COUNT_W'(watermark_i))
                         && open_pick.found[used_open] && prefetch_ok) begin
              act[port]         = MISS_ALLOCATED;
              rsp_o[port].entry = open_pick.idx[used_open];
              take_o[port]      = 1'b1;
              used_open         = used_open + 1'b1;
              allocated         = allocated + 1'b1;
              prefetch_ids      = prefetch_ids + 1'b1;
            end else if ((mode_i != MODE_STANDARD) && ids_ok
                         && (ONESHOT_CNT_W'(used_oneshot) < oneshot_free_i)) begin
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
              oneshot_cancel_o  = oneshot_cancel_o | oneshot_hit[port];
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
              oneshot_cancel_o  = oneshot_cancel_o | oneshot_hit[port];
              reclaim_cnt_o     = reclaim_cnt_o + 1'b1;
              if (victim_sent[used_victim]) begin
                id_update_o[port].valid = 1'b1;
                id_update_o[port].id    = victim_id[used_victim];
                id_update_o[port].owner = OWNER_UNTRACKED;
                id_update_o[port].entry = victim_pick.idx[used_victim];
              end else begin
                pf_drop_cnt_o = pf_drop_cnt_o + 1'b1;
              end
              used_victim = used_victim + 1'b1;
            end else begin
              queue_wanted[port] = 1'b1;
              wait_kind[port] = WAIT_ENTRY;
              oneshot_wanted     = !retried && !oneshot_waiting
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
            if ((RQ_IDX_W + 1)'(used_rq) < rq_room_i) begin
              act[port] = MISS_QUEUED;
              rq_push_o[used_rq].valid = 1'b1;
              rq_push_o[used_rq].entry.op = miss_req_i[port].op;
              rq_push_o[used_rq].entry.wait_kind = wait_kind[port];
              rq_push_o[used_rq].entry.wait_id = wait_id[port];
              rq_push_o[used_rq].entry.par = ^{miss_req_i[port].op, wait_kind[port], wait_id[port]};
              used_rq = used_rq + 1'b1;
              if (oneshot_wanted && ids_ok && (ONESHOT_CNT_W'(used_oneshot) < oneshot_free_i)) begin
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
            prefetch_ids                 = prefetch_ids + 1'b1;
            untracked_ids                = untracked_ids + 1'b1;
          end

          if (!demand[port] && (act[port] == MISS_DROPPED) && !bypassed) begin
            pf_drop_cnt_o = pf_drop_cnt_o + 1'b1;
          end

          has_entry[port]   = act[port] inside {MISS_MERGED, MISS_ALLOCATED};
          rsp_o[port].valid = 1'b1;
          rsp_o[port].act   = act[port];
          if (retried && !(act[port] inside {MISS_ALLOCATED, MISS_REPLAY})) begin
            release_o = 1'b1;
          end
          processed[port] = 1'b1;
        end
      end
    end
  end

endmodule
