// Reclaim victims of the MSHR file, lowest-numbered first, for up to three demands a cycle.
// A prefetch entry can be reclaimed until its first beat arrives, but not while its header
// waits in the issue register, a fill pass meets its line or its parity check failed. We
// rank six candidates from registered state. The entries that a live demand of this cycle
// hits are dropped first, which gives the victims a demand can plan on, and the late ones
// after that: the entries whose first beat the link has taken or passes to the fill now, and
// the entry on the line of a fill pass.
module mdl_mshr_victim
  import mdl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = MSHR_ENTRIES_DEF
) (
    // Clock and reset of the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // Entries
    input logic [MSHR_ENTRIES-1:0] valid_i,
    input logic [MSHR_ENTRIES-1:0] demand_i,
    input logic [MSHR_ENTRIES-1:0] unsent_i,
    input logic [MSHR_ENTRIES-1:0] sent_i,
    input id_t  [MSHR_ENTRIES-1:0] id_i,
    input logic [MSHR_ENTRIES-1:0] issue_held_i,
    input logic [MSHR_ENTRIES-1:0] errored_i,
    input logic [MSHR_ENTRIES-1:0] arriving_i,
    input logic [MSHR_ENTRIES-1:0] beat_seen_i,
    input logic [MSHR_ENTRIES-1:0] fill_hit_i,

    // Misses of this cycle and the entries that their lines hold
    // Only the valid bit and the kind of a miss are read
    /* verilator lint_off UNUSEDSIGNAL */
    input miss_req_t [NUM_MISS_PORTS-1:0]                   miss_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] port_entry_hit_i,
    input logic      [NUM_MISS_PORTS-1:0]                   alive_i,

    // Victims left at each rank after the drops by this cycle's demands alone, and the victims
    // after every drop, in the order the demands take them
    output logic      [NUM_MISS_PORTS-1:0] early_o,
    output logic      [NUM_MISS_PORTS-1:0] found_o,
    output mshr_idx_t [NUM_MISS_PORTS-1:0] idx_o,
    output logic      [NUM_MISS_PORTS-1:0] sent_o,
    output id_t       [NUM_MISS_PORTS-1:0] id_o
);

  `include "mdl_assert.svh"

  // A demand port either reclaims or hits, so three victims and the three single late drops
  // never need more than six candidates. The arriving entry is the one whose first beat
  // waits in the link, so it is not counted twice.
  localparam int unsigned CANDIDATES = NUM_MISS_PORTS + 3;
  localparam int unsigned RANK_W = $clog2(CANDIDATES + 1);
  localparam int unsigned COUNT_W = $clog2(MSHR_ENTRIES + 1);

  logic [MSHR_ENTRIES-1:0] reclaimable;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      reclaimable[idx] = valid_i[idx] && !demand_i[idx] && (unsent_i[idx] || sent_i[idx])
                      && !issue_held_i[idx] && !errored_i[idx];
    end
  end

  // Candidates from registered state. Each entry's rank among the reclaimable ones is counted
  // in parallel, so the candidates do not wait for each other.
  logic      [  CANDIDATES-1:0]                   cand_found;
  mshr_idx_t [  CANDIDATES-1:0]                   cand_idx;
  logic      [  CANDIDATES-1:0]                   cand_sent;
  id_t       [  CANDIDATES-1:0]                   cand_id;
  logic      [  CANDIDATES-1:0][MSHR_ENTRIES-1:0] cand_mask;

  logic      [MSHR_ENTRIES-1:0][     COUNT_W-1:0] below;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      below[idx] = '0;
      for (int other = 0; other < idx; other++) begin
        below[idx] = below[idx] + COUNT_W'(reclaimable[other]);
      end
    end

    cand_found = '0;
    cand_idx   = '0;
    cand_sent  = '0;
    cand_id    = '0;
    cand_mask  = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      for (int n = 0; n < CANDIDATES; n++) begin
        if (reclaimable[idx] && (below[idx] == COUNT_W'(n))) begin
          cand_found[n]     = 1'b1;
          cand_mask[n][idx] = 1'b1;
          cand_idx[n]       = cand_idx[n] | mshr_idx_t'(idx);
          cand_sent[n]      = cand_sent[n] | sent_i[idx];
          cand_id[n]        = cand_id[n] | id_i[idx];
        end
      end
    end
  end

  // Drops. An entry that a live demand of this cycle hits is known early, and the others come
  // late.
  logic [MSHR_ENTRIES-1:0] port_dropped;
  logic [MSHR_ENTRIES-1:0] dropped;

  always_comb begin
    port_dropped = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (alive_i[port] && (miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE})) begin
        port_dropped = port_dropped | port_entry_hit_i[port];
      end
    end
    dropped = port_dropped | arriving_i | beat_seen_i | fill_hit_i;
  end

  // A demand plans its reclaim on the candidates left after the early drops
  always_comb begin
    logic [RANK_W-1:0] early_count;
    early_count = '0;
    for (int n = 0; n < CANDIDATES; n++) begin
      if (cand_found[n] && ((cand_mask[n] & port_dropped) == '0)) begin
        early_count = early_count + 1'b1;
      end
    end
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      early_o[pick] = early_count > RANK_W'(pick);
    end
  end

  // Every candidate that is kept moves up past the dropped ones before it. The drops come
  // late, so each candidate's mask and rank are formed without adders in series.
  always_comb begin
    logic [CANDIDATES-1:0]             kept;
    logic [CANDIDATES-1:0][RANK_W-1:0] rank;

    for (int n = 0; n < CANDIDATES; n++) begin
      kept[n] = cand_found[n] && ((cand_mask[n] & dropped) == '0);
    end
    for (int n = 0; n < CANDIDATES; n++) begin
      rank[n] = '0;
      for (int earlier = 0; earlier < n; earlier++) begin
        rank[n] = rank[n] + RANK_W'(kept[earlier]);
      end
    end

    found_o = '0;
    idx_o   = '0;
    sent_o  = '0;
    id_o    = '0;
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      for (int n = pick; n < CANDIDATES; n++) begin
        if (kept[n] && (rank[n] == RANK_W'(pick))) begin
          found_o[pick] = 1'b1;
          idx_o[pick]   = cand_idx[n];
          sent_o[pick]  = cand_sent[n];
          id_o[pick]    = cand_id[n];
        end
      end
    end
  end

  // Assertions
`ifndef SYNTHESIS
  for (genvar pick = 0; pick < NUM_MISS_PORTS; pick++) begin : g_pick_checks
    `MDL_ASSERT(victim_reclaimable, found_o[pick] |-> reclaimable[int'(idx_o[pick])])
    `MDL_ASSERT(victim_not_dropped, found_o[pick] |-> !dropped[int'(idx_o[pick])])
    `MDL_ASSERT(found_planned, found_o[pick] |-> early_o[pick])
  end
  `MDL_ASSERT(one_arriving_entry, $onehot0(arriving_i))
  `MDL_ASSERT(one_fill_line, $onehot0(fill_hit_i))

  // The candidates cover every victim rank that a reclaim can use. This fails if the late
  // drops ever remove more than three candidates.
  logic [COUNT_W-1:0] left_count;
  logic [COUNT_W-1:0] hit_count;

  always_comb begin
    left_count = '0;
    hit_count  = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      left_count = left_count + COUNT_W'(reclaimable[idx] && !dropped[idx]);
      hit_count  = hit_count + COUNT_W'(port_dropped[idx]);
    end
  end

  for (genvar pick = 0; pick < NUM_MISS_PORTS; pick++) begin : g_rank_checks
    `MDL_ASSERT(
        victim_within_candidates,
        (32'(hit_count) + pick < NUM_MISS_PORTS) && (32'(left_count) > pick) |-> found_o[pick])
  end
`endif

endmodule
