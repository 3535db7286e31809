// Miss decision of the MSHR file for the up to three misses of one cycle, in their S3.
// Every port has its class from mdl_mshr_class, and takes from each list of entries or slots
// the candidate at its rank there, the number of lower live ports that ask the same list.
// Every list and room is used from its first place, so when a lower port asked and found
// nothing, this port finds nothing either, and no port waits for a lower port's result. A
// reclaim whose victim is lost to a late exclusion goes on as a demand with no victim.
module mdl_mshr_decide
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter  int unsigned ONESHOT_ENTRIES = 4,
    localparam int unsigned ONESHOT_CNT_W   = $clog2(ONESHOT_ENTRIES + 1),
    localparam int unsigned BUSY_W          = $clog2(MSHR_ENTRIES + 1)
) (
    // Clock and reset of the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    input miss_mode_e       mode_i,
    input logic       [4:0] watermark_i,

    // Offered misses, their classes and searches, and whether the lanes' cancels leave them
    input miss_req_t   [NUM_MISS_PORTS-1:0]                      miss_req_i,
    input logic        [NUM_MISS_PORTS-1:0]                      alive_i,
    input miss_class_e [NUM_MISS_PORTS-1:0]                      class_i,
    input logic        [NUM_MISS_PORTS-1:0][ NUM_MISS_PORTS-1:0] leader_i,
    input logic        [NUM_MISS_PORTS-1:0][   MERGED_CNT_W-1:0] load_slot_i,
    input logic        [NUM_MISS_PORTS-1:0]                      oneshot_waiting_i,
    input mshr_idx_t   [NUM_MISS_PORTS-1:0]                      hit_idx_i,
    input id_t         [NUM_MISS_PORTS-1:0]                      hit_id_i,
    input logic        [NUM_MISS_PORTS-1:0][ONESHOT_ENTRIES-1:0] oneshot_hit_i,
    input id_search_t  [NUM_MISS_PORTS-1:0]                      id_search_i,

    // Free entries, and the victims left at each rank before and after the late exclusions
    input logic      [  MSHR_ENTRIES-1:0] free_open_i,
    input logic      [  MSHR_ENTRIES-1:0] free_reserved_i,
    input logic      [NUM_MISS_PORTS-1:0] victim_early_i,
    input logic      [NUM_MISS_PORTS-1:0] victim_found_i,
    input mshr_idx_t [NUM_MISS_PORTS-1:0] victim_idx_i,
    input logic      [NUM_MISS_PORTS-1:0] victim_sent_i,
    input id_t       [NUM_MISS_PORTS-1:0] victim_id_i,
    input logic      [        BUSY_W-1:0] busy_i,

    // The victims above as one-hot entries
    input logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] victim_mask_i,

    // IDs held by prefetch-class entries, untracked reads and READ_L2 together, and by the
    // untracked reads and READ_L2 alone
    input logic [ID_W:0] prefetch_ids_i,
    input logic [ID_W:0] untracked_ids_i,

    // One-shot queue and retry queue room
    input logic [ONESHOT_CNT_W-1:0] oneshot_free_i,
    input logic [   RQ_IDX_W:0] rq_room_i,

    // Decision, with the one-shot pushes by port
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

    // Entry that each live port writes if it takes one, the entry that each port's merge
    // reaches, and the ports that adopt if they take, none of which waits for the take
    output logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] take_mask_o,
    output logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] merge_mask_o,
    output logic [NUM_MISS_PORTS-1:0]                   adopt_plan_o,

    // Events
    output logic [1:0] reclaim_cnt_o,
    output logic [1:0] pf_drop_cnt_o,
    output logic [1:0] rq_retry_cnt_o
);

  `include "mdl_assert.svh"

  // Ranks run from 0 to 2, and a rank plus the lower ports that took from a neighbouring list
  // never passes 3, so every list and room has four places
  localparam int unsigned PLACES = NUM_MISS_PORTS + 1;
  localparam int unsigned RANK_W = 2;
  localparam int unsigned CAP_W = ID_W + 2;
  localparam int unsigned COUNT_W = 7;
  localparam logic [CAP_W-1:0] PREFETCH_ID_CAP = CAP_W'(WB_ID_BASE - MSHR_ENTRIES);
  localparam logic [CAP_W-1:0] UNTRACKED_ID_CAP = CAP_W'(UNTRACKED_MAX);

  typedef logic [RANK_W-1:0] rank_t;

  typedef struct packed {
    logic [PLACES-1:0]      found;
    mshr_idx_t [PLACES-1:0] idx;
  } pick_t;

  // Counts of set entries as thermometer codes, bit n set for at least n + 1, saturated at
  // PLACES. Each entry's count up to itself comes from a prefix tree of such codes, so the
  // places of a list are found side by side rather than one after another.
  typedef logic [PLACES-1:0] code_t;

  function automatic code_t code_sum(code_t low, code_t high);
    code_t sum;
    for (int n = 0; n < PLACES; n++) begin
      sum[n] = low[n] || high[n];
      for (int part = 0; part < n; part++) begin
        sum[n] = sum[n] || (low[part] && high[n-1-part]);
      end
    end
    return sum;
  endfunction

  function automatic pick_t pick_lowest(logic [MSHR_ENTRIES-1:0] mask);
    pick_t                    pick;
    code_t [MSHR_ENTRIES-1:0] upto;
    code_t [MSHR_ENTRIES-1:0] next;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      upto[idx] = code_t'(mask[idx]);
    end
    for (int span = 1; span < MSHR_ENTRIES; span = span * 2) begin
      next = upto;
      for (int idx = span; idx < MSHR_ENTRIES; idx++) begin
        next[idx] = code_sum(upto[idx-span], upto[idx]);
      end
      upto = next;
    end
    pick = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      for (int n = 0; n < NUM_MISS_PORTS; n++) begin
        if (mask[idx] && upto[idx][n] && !upto[idx][n+1]) begin
          pick.found[n] = 1'b1;
          pick.idx[n]   = pick.idx[n] | mshr_idx_t'(idx);
        end
      end
    end
    return pick;
  endfunction

  // Number of lower ports with a flag set
  function automatic rank_t lower_count(logic [NUM_MISS_PORTS-1:0] flags, int unsigned port);
    rank_t count;
    count = '0;
    for (int other = 0; other < NUM_MISS_PORTS; other++) begin
      if ((other < port) && flags[other]) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  // Lists and rooms, all from registered state
  pick_t              open_pick;
  pick_t              reserved_pick;
  logic  [PLACES-1:0] below_watermark;
  logic  [PLACES-1:0] prefetch_id_room;
  logic  [PLACES-1:0] untracked_id_room;
  logic  [PLACES-1:0] untracked_id_fit;
  logic  [PLACES-1:0] rq_slot;
  logic  [PLACES-1:0] oneshot_slot;

  assign open_pick     = pick_lowest(free_open_i);
  assign reserved_pick = pick_lowest(free_reserved_i);

  // The same places as one-hot entries
  logic [PLACES-1:0][MSHR_ENTRIES-1:0] open_mask;
  logic [PLACES-1:0][MSHR_ENTRIES-1:0] reserved_mask;

  always_comb begin
    for (int n = 0; n < PLACES; n++) begin
      open_mask[n]     = open_pick.found[n] ? MSHR_ENTRIES'(1) << open_pick.idx[n] : '0;
      reserved_mask[n] = reserved_pick.found[n] ? MSHR_ENTRIES'(1) << reserved_pick.idx[n] : '0;
    end
  end

  // One-hot entries of the demands' and the prefetches' takes, set below
  logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] entry_mask;
  logic [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] prefetch_mask;

  // Place n of each room is whether n earlier takers still leave room
  always_comb begin
    for (int n = 0; n < PLACES; n++) begin
      below_watermark[n]   = COUNT_W'(busy_i) + COUNT_W'(n) + 1'b1 <= COUNT_W'(watermark_i);
      prefetch_id_room[n]  = CAP_W'(prefetch_ids_i) + CAP_W'(n) + 1'b1 <= PREFETCH_ID_CAP;
      untracked_id_room[n] = CAP_W'(untracked_ids_i) + CAP_W'(n) + 1'b1 <= UNTRACKED_ID_CAP;
      untracked_id_fit[n]  = CAP_W'(untracked_ids_i) + CAP_W'(n) <= UNTRACKED_ID_CAP;
      rq_slot[n]           = (RQ_IDX_W + 1)'(n) < rq_room_i;
      oneshot_slot[n]      = ONESHOT_CNT_W'(n) < oneshot_free_i;
    end
  end

  logic [NUM_MISS_PORTS-1:0] valid;
  logic [NUM_MISS_PORTS-1:0] demand;
  logic [NUM_MISS_PORTS-1:0] store;
  logic [NUM_MISS_PORTS-1:0] retried;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      valid[port]   = miss_req_i[port].valid;
      demand[port]  = miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE};
      store[port]   = miss_req_i[port].op.kind == OP_STORE;
      retried[port] = miss_req_i[port].op.retried;
    end
  end

  // Entries for demands: a retried demand takes a reserved entry while one is left at its
  // rank, and every other demand that needs an entry takes an open one
  logic      [NUM_MISS_PORTS-1:0] needs_entry;
  logic      [NUM_MISS_PORTS-1:0] want_reserved;
  logic      [NUM_MISS_PORTS-1:0] want_open;
  logic      [NUM_MISS_PORTS-1:0] got_open;
  logic      [NUM_MISS_PORTS-1:0] entry_ready;
  mshr_idx_t [NUM_MISS_PORTS-1:0] entry_idx;

  always_comb begin
    logic  [NUM_MISS_PORTS-1:0] got_reserved;
    rank_t                      reserved_rank;
    rank_t                      open_rank;

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      needs_entry[port]   = class_i[port] inside {CLASS_ADOPT, CLASS_NEW_DEMAND};
      want_reserved[port] = needs_entry[port] && retried[port];
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      reserved_rank      = lower_count(want_reserved & alive_i, port);
      got_reserved[port] = want_reserved[port] && reserved_pick.found[reserved_rank];
      want_open[port]    = needs_entry[port] && !got_reserved[port];
      entry_idx[port]    = reserved_pick.idx[reserved_rank];
      entry_mask[port]   = reserved_mask[reserved_rank];
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      open_rank         = lower_count(want_open & alive_i, port);
      got_open[port]    = want_open[port] && open_pick.found[open_rank];
      entry_ready[port] = got_reserved[port] || got_open[port];
      if (!got_reserved[port]) begin
        entry_idx[port]  = open_pick.idx[open_rank];
        entry_mask[port] = open_mask[open_rank];
      end
    end
  end

  // Reclaims. A demand plans a reclaim when a victim is left at its rank after the drops by
  // this cycle's demands, and keeps it when the victim survives the late exclusions too.
  logic  [NUM_MISS_PORTS-1:0] want_victim;
  logic  [NUM_MISS_PORTS-1:0] reclaim_plan;
  logic  [NUM_MISS_PORTS-1:0] reclaimed;
  logic  [NUM_MISS_PORTS-1:0] reclaimed_sent;
  rank_t [NUM_MISS_PORTS-1:0] victim_rank;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      want_victim[port] = (class_i[port] == CLASS_NEW_DEMAND) && !entry_ready[port]
                       && (mode_i == MODE_RECLAIM);
    end
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      victim_rank[port]    = lower_count(want_victim & alive_i, port);
      reclaim_plan[port]   = want_victim[port] && victim_early_i[victim_rank[port]];
      reclaimed[port]      = reclaim_plan[port] && victim_found_i[victim_rank[port]];
      reclaimed_sent[port] = reclaimed[port] && victim_sent_i[victim_rank[port]];
    end
  end

  // Retry queue and the demands' one-shot reads
  logic     [NUM_MISS_PORTS-1:0] want_queue;
  rq_wait_e [NUM_MISS_PORTS-1:0] wait_kind;
  id_t      [NUM_MISS_PORTS-1:0] wait_id;
  logic     [NUM_MISS_PORTS-1:0] queued;
  logic     [NUM_MISS_PORTS-1:0] want_oneshot;
  logic     [NUM_MISS_PORTS-1:0] demand_oneshot;

  always_comb begin
    rank_t rq_rank;
    rank_t oneshot_rank;
    rank_t untracked_rank;

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      want_queue[port] = 1'b0;
      wait_kind[port]  = WAIT_NONE;
      wait_id[port]    = '0;
      case (class_i[port])
        CLASS_WAIT_HIT: begin
          want_queue[port] = 1'b1;
          wait_kind[port]  = WAIT_ID;
          wait_id[port]    = hit_id_i[port];
        end
        CLASS_WAIT_LINE: begin
          want_queue[port] = 1'b1;
          wait_kind[port]  = WAIT_LINE;
        end
        CLASS_WAIT_ID, CLASS_ADOPT: begin
          want_queue[port] = !entry_ready[port];
          wait_kind[port]  = WAIT_ID;
          wait_id[port]    = id_search_i[port].id;
        end
        CLASS_NEW_DEMAND: begin
          want_queue[port] = !entry_ready[port] && !reclaimed[port];
          wait_kind[port]  = WAIT_ENTRY;
        end
        CLASS_FOLLOW: begin
          // The leader is a lower port, so its wait is already known
          for (int other = 0; other < port; other++) begin
            if (leader_i[port][other]) begin
              want_queue[port] = want_queue[other];
              wait_kind[port]  = wait_kind[other];
              wait_id[port]    = wait_id[other];
            end
          end
        end
        default: ;
      endcase
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rq_rank = lower_count(want_queue & alive_i, port);
      queued[port] = want_queue[port] && rq_slot[rq_rank];
      want_oneshot[port] = (class_i[port] == CLASS_NEW_DEMAND) && !entry_ready[port]
                        && !reclaimed[port] && !retried[port] && !oneshot_waiting_i[port]
                        && (mode_i inside {MODE_HOMELESS_D2P, MODE_RECLAIM});
    end

    // A reclaim of a sent prefetch moves its ID to the untracked count, so the ports above it
    // find one untracked ID fewer
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      oneshot_rank = lower_count(want_oneshot & alive_i, port);
      untracked_rank = oneshot_rank + lower_count(reclaimed_sent & alive_i, port);
      demand_oneshot[port] = want_oneshot[port] && queued[port]
                          && prefetch_id_room[oneshot_rank] && untracked_id_room[untracked_rank]
                          && oneshot_slot[oneshot_rank];
    end
  end

  // Prefetch-class misses on new lines sit above every demand. Once one of them cannot
  // allocate, no later one can, and once one can send no one-shot read, no later one can,
  // because each limit it failed is at least as tight for the next. So a prefetch port only
  // needs the number of such ports below it.
  logic      [NUM_MISS_PORTS-1:0] alloc_prefetch;
  logic      [NUM_MISS_PORTS-1:0] oneshot_prefetch;
  mshr_idx_t [NUM_MISS_PORTS-1:0] prefetch_idx;

  always_comb begin
    logic  [NUM_MISS_PORTS-1:0] new_prefetch;
    rank_t                      allocated;
    rank_t                      opened;
    rank_t                      sent_alone;
    rank_t                      moved;
    rank_t                      lower;
    rank_t                      lower_allocs;
    rank_t                      lower_oneshots;
    logic  [NUM_MISS_PORTS-1:0] can_alloc;

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      new_prefetch[port] = class_i[port] == CLASS_NEW_PREFETCH;
    end

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      allocated  = lower_count(entry_ready & alive_i, port);
      opened     = lower_count(got_open & alive_i, port);
      sent_alone = lower_count(demand_oneshot & alive_i, port);
      moved      = lower_count(reclaimed_sent & alive_i, port);
      lower      = lower_count(new_prefetch & alive_i, port);

      // Whether the prefetch with n allocations below it would allocate
      for (int n = 0; n < NUM_MISS_PORTS; n++) begin
        can_alloc[n] = below_watermark[allocated+rank_t'(n)]
                    && open_pick.found[opened+rank_t'(n)]
                    && prefetch_id_room[sent_alone+rank_t'(n)]
                    && untracked_id_fit[sent_alone+moved];
      end
      lower_allocs = '0;
      for (int n = 0; n < NUM_MISS_PORTS; n++) begin
        if ((rank_t'(n) < lower) && can_alloc[n]) begin
          lower_allocs = lower_allocs + 1'b1;
        end
      end
      lower_oneshots = sent_alone + lower - lower_allocs;

      alloc_prefetch[port] = new_prefetch[port] && can_alloc[lower];
      prefetch_idx[port] = open_pick.idx[opened+lower];
      prefetch_mask[port] = open_mask[opened+lower];
      oneshot_prefetch[port] = new_prefetch[port] && !can_alloc[lower]
                            && (mode_i != MODE_STANDARD)
                            && prefetch_id_room[sent_alone+lower]
                            && untracked_id_room[lower_oneshots+moved]
                            && oneshot_slot[lower_oneshots];
    end
  end

  // Outcome of each port while it stays alive
  miss_act_e [NUM_MISS_PORTS-1:0] act_plan;
  logic      [NUM_MISS_PORTS-1:0] take_plan;
  logic      [NUM_MISS_PORTS-1:0] on_victim;
  mshr_idx_t [NUM_MISS_PORTS-1:0] entry_plan;
  rank_t     [NUM_MISS_PORTS-1:0] entry_rank;

  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      act_plan[port]   = MISS_REPLAY;
      take_plan[port]  = 1'b0;
      on_victim[port]  = 1'b0;
      entry_plan[port] = '0;
      entry_rank[port] = victim_rank[port];
      if (want_queue[port]) begin
        act_plan[port] = queued[port] ? MISS_QUEUED : MISS_RETRY;
      end
      case (class_i[port])
        CLASS_DROP: act_plan[port] = MISS_DROPPED;
        CLASS_MERGE: begin
          act_plan[port]   = MISS_MERGED;
          entry_plan[port] = hit_idx_i[port];
        end
        CLASS_FOLLOW: begin
          for (int other = 0; other < port; other++) begin
            if (leader_i[port][other] && (entry_ready[other] || reclaimed[other])) begin
              act_plan[port]   = MISS_MERGED;
              entry_plan[port] = entry_idx[other];
              on_victim[port]  = reclaimed[other];
              entry_rank[port] = victim_rank[other];
            end
          end
        end
        CLASS_ADOPT, CLASS_NEW_DEMAND: begin
          if (entry_ready[port] || reclaimed[port]) begin
            act_plan[port]   = MISS_ALLOCATED;
            take_plan[port]  = 1'b1;
            entry_plan[port] = entry_idx[port];
            on_victim[port]  = reclaimed[port];
          end
        end
        CLASS_NEW_PREFETCH: begin
          act_plan[port] = MISS_DROPPED;
          if (alloc_prefetch[port]) begin
            act_plan[port]   = MISS_ALLOCATED;
            take_plan[port]  = 1'b1;
            entry_plan[port] = prefetch_idx[port];
          end
        end
        default: ;
      endcase
    end
  end

  // Entries that the writes select their fields by. They come from the lists, the ranks and
  // the victims, and not from the checks that decide whether a port takes. The take entries of
  // live ports never meet, so the take then gates the write of an entry and nothing else.
  always_comb begin
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      take_mask_o[port]  = '0;
      merge_mask_o[port] = '0;
      adopt_plan_o[port] = class_i[port] == CLASS_ADOPT;
      case (class_i[port])
        CLASS_MERGE: merge_mask_o[port] = MSHR_ENTRIES'(1) << hit_idx_i[port];
        CLASS_FOLLOW: begin
          for (int other = 0; other < port; other++) begin
            if (leader_i[port][other]) begin
              merge_mask_o[port] = take_mask_o[other];
            end
          end
        end
        CLASS_ADOPT, CLASS_NEW_DEMAND: begin
          take_mask_o[port] = entry_mask[port];
          if (want_victim[port]) begin
            take_mask_o[port] = take_mask_o[port] | victim_mask_i[victim_rank[port]];
          end
        end
        CLASS_NEW_PREFETCH: take_mask_o[port] = prefetch_mask[port];
        default: ;
      endcase
      if (!alive_i[port]) begin
        take_mask_o[port] = '0;
      end
      if (class_i[port] inside {CLASS_ADOPT, CLASS_NEW_DEMAND, CLASS_NEW_PREFETCH}) begin
        merge_mask_o[port] = take_mask_o[port];
      end
    end
  end

  // Decision. A port that is not alive answers MISS_REPLAY and changes nothing.
  always_comb begin
    rank_t pushes;

    pushes           = '0;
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

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      logic merged;
      logic taken;

      if (valid[port]) begin
        rsp_o[port].valid = 1'b1;
        rsp_o[port].act   = alive_i[port] ? act_plan[port] : MISS_REPLAY;
        rsp_o[port].entry = on_victim[port] ? victim_idx_i[entry_rank[port]] : entry_plan[port];
      end

      taken = alive_i[port] && take_plan[port];
      merged            = alive_i[port] && demand[port]
                       && (act_plan[port] inside {MISS_MERGED, MISS_ALLOCATED});
      take_o[port] = taken;
      adopt_o[port] = taken && (class_i[port] == CLASS_ADOPT);
      reclaim_o[port] = taken && reclaimed[port];
      add_store_o[port] = merged && store[port];
      add_load_o[port] = merged && !store[port];
      load_slot_o[port] = 3'(load_slot_i[port]);

      if (adopt_o[port]) begin
        id_update_o[port].valid = 1'b1;
        id_update_o[port].id    = id_search_i[port].id;
        id_update_o[port].owner = OWNER_MSHR;
        id_update_o[port].entry = entry_idx[port];
      end
      if (reclaim_o[port]) begin
        reclaim_cnt_o = reclaim_cnt_o + 1'b1;
        if (reclaimed_sent[port]) begin
          id_update_o[port].valid = 1'b1;
          id_update_o[port].id    = victim_id_i[victim_rank[port]];
          id_update_o[port].owner = OWNER_UNTRACKED;
          id_update_o[port].entry = victim_idx_i[victim_rank[port]];
        end else begin
          pf_drop_cnt_o = pf_drop_cnt_o + 1'b1;
        end
      end
      if (taken && (class_i[port] == CLASS_NEW_DEMAND)) begin
        oneshot_cancel_o = oneshot_cancel_o | oneshot_hit_i[port];
      end

      // Retry queue, packed in port order, and the one-shot read of a waiting demand or of a
      // prefetch
      if (alive_i[port] && queued[port]) begin
        rq_push_o[pushes].valid           = 1'b1;
        rq_push_o[pushes].entry.op        = miss_req_i[port].op;
        rq_push_o[pushes].entry.wait_kind = wait_kind[port];
        rq_push_o[pushes].entry.wait_id   = wait_id[port];
        rq_push_o[pushes].entry.par       = ^{miss_req_i[port].op, wait_kind[port], wait_id[port]};
        pushes                            = pushes + 1'b1;
      end
      if (alive_i[port] && want_queue[port] && !queued[port]) begin
        rq_retry_cnt_o = rq_retry_cnt_o + 1'b1;
      end

      oneshot_push_o[port].valid = alive_i[port]
                                && (demand_oneshot[port] || oneshot_prefetch[port]);
      oneshot_push_o[port].line = line_of(miss_req_i[port].op.paddr);
      oneshot_push_o[port].demand = demand[port];
      if (mode_i == MODE_RECLAIM) begin
        oneshot_push_o[port].op    = miss_req_i[port].write ? REQ_READ_UNIQUE : REQ_READ_SHARED;
        oneshot_push_o[port].owner = OWNER_UNTRACKED;
      end else begin
        oneshot_push_o[port].op    = REQ_READ_L2;
        oneshot_push_o[port].owner = OWNER_L2;
      end

      if (alive_i[port] && !demand[port] && (act_plan[port] == MISS_DROPPED)
          && !oneshot_prefetch[port]) begin
        pf_drop_cnt_o = pf_drop_cnt_o + 1'b1;
      end
      if (alive_i[port] && retried[port]
          && !(act_plan[port] inside {MISS_ALLOCATED, MISS_REPLAY})) begin
        release_o = 1'b1;
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  logic [MSHR_ENTRIES-1:0] free_entry;

  assign free_entry = free_open_i | free_reserved_i;

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_checks
    `MDL_ASSERT(answer_per_offer, rsp_o[port].valid == miss_req_i[port].valid)
    `MDL_ASSERT(dead_port_replays, valid[port] && !alive_i[port] |-> rsp_o[port].act == MISS_REPLAY)
    `MDL_ASSERT(take_from_list,
                take_o[port] && !reclaim_o[port] |-> free_entry[int'(rsp_o[port].entry)])
    `MDL_ASSERT(reclaim_planned, reclaimed[port] |-> victim_early_i[victim_rank[port]])
    `MDL_ASSERT(prefetch_one_outcome, !(alloc_prefetch[port] && oneshot_prefetch[port]))
    `MDL_ASSERT(take_mask_of_entry,
                take_o[port] |-> take_mask_o[port] == MSHR_ENTRIES'(1) << rsp_o[port].entry)
    `MDL_ASSERT(merge_mask_of_entry,
                add_load_o[port] || add_store_o[port]
                |-> merge_mask_o[port] == MSHR_ENTRIES'(1) << rsp_o[port].entry)
    for (genvar other = port + 1; other < NUM_MISS_PORTS; other++) begin : g_pairs
      `MDL_ASSERT(take_masks_apart, (take_mask_o[port] & take_mask_o[other]) == '0)
    end
  end
`endif

endmodule
