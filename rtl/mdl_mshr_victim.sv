// Reclaim victims of the MSHR file, lowest-numbered first, for up to three demands a cycle.
// A prefetch entry can be reclaimed until its first beat arrives, but not while its header is
// in the issue register, a fill pass views it or its parity check failed. We pick four
// candidates from registered state and drop late the entry whose first beat arrives now and
// the entries that a demand of this cycle hits, so that neither waits for the other.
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
    input logic [MSHR_ENTRIES-1:0] fill_pass_i,
    input logic [MSHR_ENTRIES-1:0] issue_busy_i,
    input logic [MSHR_ENTRIES-1:0] errored_i,
    input logic [MSHR_ENTRIES-1:0] arriving_i,

    // Misses of this cycle and the entries that their lines hold
    // Only the valid bit and the kind of a miss are read
    /* verilator lint_off UNUSEDSIGNAL */
    input miss_req_t [NUM_MISS_PORTS-1:0]                   miss_req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [NUM_MISS_PORTS-1:0][MSHR_ENTRIES-1:0] port_entry_hit_i,

    // Victims in the order the demands take them
    output logic      [NUM_MISS_PORTS-1:0] found_o,
    output mshr_idx_t [NUM_MISS_PORTS-1:0] idx_o,
    output logic      [NUM_MISS_PORTS-1:0] sent_o,
    output id_t       [NUM_MISS_PORTS-1:0] id_o
);

  `include "mdl_assert.svh"

  // A demand port either reclaims or hits, so three victims and one arriving entry never need
  // more than four candidates
  localparam int unsigned CANDIDATES = NUM_MISS_PORTS + 1;
  localparam int unsigned RANK_W = $clog2(CANDIDATES + 1);

  logic [MSHR_ENTRIES-1:0] reclaimable;

  always_comb begin
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      reclaimable[idx] = valid_i[idx] && !demand_i[idx] && (unsent_i[idx] || sent_i[idx])
                      && !fill_pass_i[idx] && !issue_busy_i[idx] && !errored_i[idx];
    end
  end

  // Candidates from registered state
  logic      [CANDIDATES-1:0] cand_found;
  mshr_idx_t [CANDIDATES-1:0] cand_idx;
  logic      [CANDIDATES-1:0] cand_sent;
  id_t       [CANDIDATES-1:0] cand_id;

  always_comb begin
    logic [MSHR_ENTRIES-1:0] rest;
    rest       = reclaimable;
    cand_found = '0;
    cand_idx   = '0;
    for (int n = 0; n < CANDIDATES; n++) begin
      for (int idx = MSHR_ENTRIES - 1; idx >= 0; idx--) begin
        if (rest[idx]) begin
          cand_found[n] = 1'b1;
          cand_idx[n]   = mshr_idx_t'(idx);
        end
      end
      if (cand_found[n]) begin
        rest[int'(cand_idx[n])] = 1'b0;
      end
    end

    cand_sent = '0;
    cand_id   = '0;
    for (int n = 0; n < CANDIDATES; n++) begin
      for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
        if (cand_found[n] && (cand_idx[n] == mshr_idx_t'(idx))) begin
          cand_sent[n] = sent_i[idx];
          cand_id[n]   = id_i[idx];
        end
      end
    end
  end

  // Late drops
  logic [MSHR_ENTRIES-1:0] dropped;

  always_comb begin
    dropped = arriving_i;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (miss_req_i[port].valid && (miss_req_i[port].op.kind inside {OP_LOAD, OP_STORE})) begin
        dropped = dropped | port_entry_hit_i[port];
      end
    end
  end

  // Every candidate that is kept moves up past the dropped ones before it
  always_comb begin
    logic [CANDIDATES-1:0]             kept;
    logic [CANDIDATES-1:0][RANK_W-1:0] rank;
    logic [    RANK_W-1:0]             seen;

    seen = '0;
    for (int n = 0; n < CANDIDATES; n++) begin
      kept[n] = cand_found[n] && !dropped[int'(cand_idx[n])];
      rank[n] = seen;
      seen    = seen + RANK_W'(kept[n]);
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
  end
  `MDL_ASSERT(one_arriving_entry, $onehot0(arriving_i))
`endif

endmodule
