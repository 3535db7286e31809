// Busy entries, ID counts and retry-queue room that the miss decision compares with its limits
module mdl_mshr_count
  import mdl_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES    = MSHR_ENTRIES_DEF,
    parameter  int unsigned ONESHOT_ENTRIES = 4,
    localparam int unsigned BUSY_W          = $clog2(MSHR_ENTRIES + 1)
) (
    // Clock and reset of the assertions
    /* verilator lint_off UNUSEDSIGNAL */
    input logic clk_i,
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // Only the mode and the watermark are read
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic [   MSHR_ENTRIES-1:0] valid_i,
    input logic [   MSHR_ENTRIES-1:0] demand_i,
    input logic [ONESHOT_ENTRIES-1:0] oneshot_valid_i,

    // The link's untracked count, and last cycle's owner changes that it does not show yet
    input logic [            ID_W:0] untracked_cnt_i,
    input logic [NUM_MISS_PORTS-1:0] reclaimed_sent_i,
    input logic [NUM_MISS_PORTS-1:0] adopted_i,

    // Retry queue count and the pushes it does not hold yet
    input logic [        RQ_IDX_W:0] rq_free_cnt_i,
    input logic [NUM_MISS_PORTS-1:0] rq_pushed_i,

    output logic [BUSY_W-1:0] busy_o,
    output logic [    ID_W:0] prefetch_ids_o,
    output logic [    ID_W:0] untracked_ids_o,
    output logic [RQ_IDX_W:0] rq_room_o,
    output logic              pf_room_o
);

  `include "mdl_assert.svh"

  // Busy entries and those of the prefetch class
  logic [ID_W:0] prefetch_entries;

  always_comb begin
    busy_o           = '0;
    prefetch_entries = '0;
    for (int idx = 0; idx < MSHR_ENTRIES; idx++) begin
      busy_o           = busy_o + BUSY_W'(valid_i[idx]);
      prefetch_entries = prefetch_entries + (ID_W + 1)'(valid_i[idx] && !demand_i[idx]);
    end
  end

  // IDs held outside demand entries, counting one-shots still in the queue. The link counts an
  // owner change a cycle after the decision, so last cycle's reclaims are added here and its
  // adoptions taken off.
  logic [ID_W:0] oneshot_count;

  always_comb begin
    oneshot_count = '0;
    for (int slot = 0; slot < ONESHOT_ENTRIES; slot++) begin
      oneshot_count = oneshot_count + (ID_W + 1)'(oneshot_valid_i[slot]);
    end
    untracked_ids_o = untracked_cnt_i + oneshot_count;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      untracked_ids_o = untracked_ids_o + (ID_W + 1)'(reclaimed_sent_i[port])
                      - (ID_W + 1)'(adopted_i[port]);
    end
    prefetch_ids_o = untracked_ids_o + prefetch_entries;

    rq_room_o = rq_free_cnt_i;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      rq_room_o = rq_room_o - (RQ_IDX_W + 1)'(rq_pushed_i[port]);
    end
  end

  // A prefetch-class miss decided now would be allocated or bypass the file
  localparam int unsigned ROOM_W = ID_W + 2;

  assign pf_room_o = (ROOM_W'(prefetch_ids_o) < ROOM_W'(WB_ID_BASE - MSHR_ENTRIES)) &&
      ((ROOM_W'(busy_o) < ROOM_W'(cfg_i.watermark)) ||
       ((cfg_i.mode != MODE_STANDARD) && (ROOM_W'(untracked_ids_o) < ROOM_W'(UNTRACKED_MAX))));

  // Assertions
`ifndef SYNTHESIS
  logic [ID_W:0] adopted_last;

  always_comb begin
    adopted_last = '0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      adopted_last = adopted_last + (ID_W + 1)'(adopted_i[port]);
    end
  end

  // The link still counts an ID adopted in the previous cycle as untracked
  `MDL_ASSERT(adoption_still_counted, adopted_last <= untracked_cnt_i)
  `MDL_ASSERT(rq_pushes_counted, rq_room_o <= rq_free_cnt_i)
`endif

endmodule
