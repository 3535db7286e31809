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
    output logic      [NUM_MISS_PORTS-1:0]                   early_o,
    output logic      [NUM_MISS_PORTS-1:0]                   found_o,
    output mshr_idx_t [NUM_MISS_PORTS-1:0]                   idx_o,
    output logic      [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] mask_o,
    output logic      [NUM_MISS_PORTS-1:0]                   sent_o,
    output id_t       [NUM_MISS_PORTS-1:0]                   id_o
);

  `include "mdl_assert.svh"

  // A demand port either reclaims or hits, so three victims and the three single late drops
  // never need more than six candidates. The arriving entry is the one whose first beat
  // waits in the link, so it is not counted twice.
  localparam int unsigned CANDIDATES = NUM_MISS_PORTS + 3;
  localparam int unsigned COUNT_W = $clog2(MSHR_ENTRIES + 1);
  localparam int unsigned ENTRY_LEVELS = $clog2(MSHR_ENTRIES);
  localparam int unsigned CAND_LEVELS = $clog2(CANDIDATES);

  // Counts are summed as thermometer codes, bit k set for at least k + 1, saturated at
  // CANDIDATES. Two codes add in two gate levels, so a prefix tree of them stays a few gates
  // deep, which binary adders over the entries do not.
  typedef logic [CANDIDATES-1:0] thermo_t;

  function automatic thermo_t thermo_sum(thermo_t low, thermo_t high);
    thermo_t sum;
    for (int k = 0; k < CANDIDATES; k++) begin
      sum[k] = low[k] || high[k];
      for (int part = 0; part < k; part++) begin
        sum[k] = sum[k] || (low[part] && high[k-1-part]);
      end
    end
    return sum;
  endfunction

  // Codes of the flags up to and including each place, by a prefix tree
  typedef thermo_t [MSHR_ENTRIES-1:0] entry_codes_t;
  typedef thermo_t [CANDIDATES-1:0] cand_codes_t;

  function automatic entry_codes_t entry_prefix(logic [MSHR_ENTRIES-1:0] flags);
    entry_codes_t codes;
    entry_codes_t next;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      codes[idx] = thermo_t'(flags[idx]);
    end
    for (int level = 0; level < ENTRY_LEVELS; level++) begin
      next = codes;
      for (int idx = 1 << level; idx < MSHR_ENTRIES; idx++) begin
        next[idx] = thermo_sum(codes[idx-(1<<level)], codes[idx]);
      end
      codes = next;
    end
    return codes;
  endfunction

  function automatic cand_codes_t cand_prefix(logic [CANDIDATES-1:0] flags);
    cand_codes_t codes;
    cand_codes_t next;
    for (int n = 0; n < CANDIDATES; n++) begin
      codes[n] = thermo_t'(flags[n]);
    end
    for (int level = 0; level < CAND_LEVELS; level++) begin
      next = codes;
      for (int n = 1 << level; n < CANDIDATES; n++) begin
        next[n] = thermo_sum(codes[n-(1<<level)], codes[n]);
      end
      codes = next;
    end
    return codes;
  endfunction

  logic [MSHR_ENTRIES-1:0] reclaimable;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      reclaimable[idx] = valid_i[idx] && !demand_i[idx] && (unsent_i[idx] || sent_i[idx])
                      && !issue_held_i[idx] && !errored_i[idx];
    end
  end

  // Candidates from registered state. Each entry's rank among the reclaimable ones is counted
  // in a prefix tree, so the candidates do not wait for each other.
  logic         [  CANDIDATES-1:0]                   cand_found;
  mshr_idx_t    [  CANDIDATES-1:0]                   cand_idx;
  logic         [  CANDIDATES-1:0]                   cand_sent;
  id_t          [  CANDIDATES-1:0]                   cand_id;
  logic         [  CANDIDATES-1:0][MSHR_ENTRIES-1:0] cand_mask;

  logic         [MSHR_ENTRIES-1:0][     COUNT_W-1:0] below;

  entry_codes_t                                      upto;

  always_comb begin
    // The count below an entry is the code of the entries up to the one before it
    upto  = entry_prefix(reclaimable);
    below = '0;
    for (int idx = 1; idx < MSHR_ENTRIES; idx++) begin
      thermo_t code;
      code = upto[idx-1];
      for (int k = 0; k < CANDIDATES; k++) begin
        if (code[k] && ((k == CANDIDATES - 1) || !code[k+1])) begin
          below[idx] = below[idx] | COUNT_W'(k + 1);
        end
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
    logic        [CANDIDATES-1:0] left;
    cand_codes_t                  left_upto;

    for (int n = 0; n < CANDIDATES; n++) begin
      left[n] = cand_found[n] && ((cand_mask[n] & port_dropped) == '0);
    end
    left_upto = cand_prefix(left);
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      early_o[pick] = left_upto[CANDIDATES-1][pick];
    end
  end

  // Every candidate that is kept moves up past the dropped ones before it. The drops come
  // late, so the kept candidates before each one are counted in a prefix tree of codes.
  always_comb begin
    logic        [CANDIDATES-1:0] kept;
    cand_codes_t                  kept_upto;
    cand_codes_t                  rank;

    for (int n = 0; n < CANDIDATES; n++) begin
      kept[n] = cand_found[n] && ((cand_mask[n] & dropped) == '0);
    end
    kept_upto = cand_prefix(kept);
    rank[0]   = '0;
    for (int n = 1; n < CANDIDATES; n++) begin
      rank[n] = kept_upto[n-1];
    end

    found_o = '0;
    idx_o   = '0;
    mask_o  = '0;
    sent_o  = '0;
    id_o    = '0;
    for (int pick = 0; pick < NUM_MISS_PORTS; pick++) begin
      for (int n = pick; n < CANDIDATES; n++) begin
        if (kept[n] && ((pick == 0) || rank[n][pick-1]) && !rank[n][pick]) begin
          found_o[pick] = 1'b1;
          idx_o[pick]   = cand_idx[n];
          mask_o[pick]  = cand_mask[n];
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
    `MDL_ASSERT(mask_of_victim,
                mask_o[pick] == (found_o[pick] ? (MSHR_ENTRIES'(1) << idx_o[pick]) : '0))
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
