// IP-stride prefetcher. Loads in S2 train a 1,024-entry stride table indexed
// by PC, and a confident stride sends up to three lines of the load's own page
// to the prefetch queue, which offers one prefetch op a cycle to the load
// lanes. Issued lines are kept in the prefetch history table, which counts
// late prefetches. Useful prefetches are counted by the pipe, not here.
module mdl_pf
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
#(
    parameter int unsigned PFQ_ENTRIES = PFQ_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    // Only the prefetch enable is read here
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Training from the load lanes in S2
    input pf_train_t [NUM_LD_PORTS-1:0] train_i,

    // Prefetch ops to the load lanes
    output logic    pf_valid_o,
    input  logic    pf_ready_i,
    output mem_op_t pf_op_o,

    // Demand misses in S3 and fill passes, for the history table
    input miss_req_t [NUM_MISS_PORTS-1:0] miss_req_i,
    input pf_fill_t                       fill_i,

    output perf_evt_t perf_o
);

  `include "mdl_assert.svh"

  pf_push_t          push;
  line_t             pf_line;
  logic        [1:0] drop;
  line_event_t       issue;
  logic              late;
  perf_evt_t         perf_d;
  perf_evt_t         perf_q;

  mdl_pf_train u_train (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .enable_i(cfg_i.pf_enable),
      .train_i (train_i),
      .push_o  (push)
  );

  mdl_pf_queue #(
      .ENTRIES(PFQ_ENTRIES)
  ) u_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enable_i   (cfg_i.pf_enable),
      .push_i     (push),
      .pop_valid_o(pf_valid_o),
      .pop_ready_i(pf_ready_i),
      .pop_line_o (pf_line),
      .drop_o     (drop)
  );

  // Prefetch op
  always_comb begin
    pf_op_o       = '0;
    pf_op_o.kind  = OP_PREFETCH;
    pf_op_o.paddr = {pf_line, {LINE_OFF_W{1'b0}}};
    pf_op_o.size  = SIZE_D;
  end

  assign issue.valid = pf_valid_o && pf_ready_i;
  assign issue.line  = pf_line;

  mdl_pf_pht u_pht (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .issue_i   (issue),
      .miss_req_i(miss_req_i),
      .fill_i    (fill_i),
      .late_o    (late)
  );

  // Events
  always_comb begin
    perf_d         = '0;
    perf_d.pf_drop = drop;
    perf_d.pf_late = late;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      perf_q <= '0;
    end else begin
      perf_q <= perf_d;
    end
  end

  assign perf_o = perf_q;

  // A prefetch offered to the lanes stays until taken, unless the prefetcher
  // is turned off, which empties the queue.
  `MDL_ASSERT(pf_held, (pf_valid_o && !pf_ready_i) |=> (!cfg_i.pf_enable || (pf_valid_o && $stable
                       (pf_op_o))))
  `MDL_ASSERT(pf_off_quiet, !cfg_i.pf_enable |-> !pf_valid_o)
  `MDL_ASSERT_KNOWN(pf_valid_known, pf_valid_o)
  `MDL_ASSERT_KNOWN(perf_known, perf_o)

endmodule
