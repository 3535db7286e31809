// Prefetch history table. Every issued prefetch line is written over the
// oldest of 16 entries, every demand miss marks the entries of its line as
// touched, and a fill pass clears the entries of its line. A prefetch fill
// that finds a touched entry is a late prefetch. Events are registered on the
// way in and take effect in the next cycle, fill first, then demands, then
// the issued line, which already sees the demands of its own cycle.
module mdl_pf_pht
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input line_event_t                      issue_i,
    input miss_req_t   [NUM_MISS_PORTS-1:0] miss_req_i,
    input pf_fill_t                         fill_i,

    output logic late_o
);

  `include "mdl_assert.svh"

  // Registered events
  line_event_t                      issue_q;
  line_event_t [NUM_MISS_PORTS-1:0] demand_d;
  line_event_t [NUM_MISS_PORTS-1:0] demand_q;
  pf_fill_t                         fill_q;

  for (genvar port = 0; port < NUM_MISS_PORTS; port++) begin : g_demand
    assign demand_d[port].valid = miss_req_i[port].valid
        && ((miss_req_i[port].op.kind == OP_LOAD) || (miss_req_i[port].op.kind == OP_STORE));
    assign demand_d[port].line = line_of(miss_req_i[port].op.paddr);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q  <= '0;
      demand_q <= '0;
      fill_q   <= '0;
    end else begin
      issue_q  <= issue_i;
      demand_q <= demand_d;
      fill_q   <= fill_i;
    end
  end

  // Entries
  line_t [PF_PHT_ENTRIES-1:0] line_q;
  logic  [PF_PHT_ENTRIES-1:0] valid_q;
  logic  [PF_PHT_ENTRIES-1:0] valid_d;
  logic  [PF_PHT_ENTRIES-1:0] touched_q;
  logic  [PF_PHT_ENTRIES-1:0] touched_d;
  logic  [  PF_PHT_IDX_W-1:0] insert_q;

  // Fill and demand searches
  logic  [PF_PHT_ENTRIES-1:0] fill_match;
  logic  [PF_PHT_ENTRIES-1:0] demand_match;
  logic                       issue_touched;

  always_comb begin
    for (int entry = 0; entry < PF_PHT_ENTRIES; entry++) begin
      fill_match[entry]   = valid_q[entry] && fill_q.valid && (line_q[entry] == fill_q.line);
      demand_match[entry] = 1'b0;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (valid_q[entry] && demand_q[port].valid && (line_q[entry] == demand_q[port].line)) begin
          demand_match[entry] = 1'b1;
        end
      end
    end

    issue_touched = 1'b0;
    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      if (demand_q[port].valid && (demand_q[port].line == issue_q.line)) begin
        issue_touched = 1'b1;
      end
    end
  end

  assign late_o = fill_q.prefetch && ((fill_match & touched_q) != '0);

  always_comb begin
    valid_d   = valid_q & ~fill_match;
    touched_d = touched_q | demand_match;
    if (issue_q.valid) begin
      valid_d[insert_q]   = 1'b1;
      touched_d[insert_q] = issue_touched;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      touched_q <= '0;
      insert_q  <= '0;
    end else begin
      valid_q   <= valid_d;
      touched_q <= touched_d;
      insert_q  <= insert_q + PF_PHT_IDX_W'(issue_q.valid);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_q.valid) begin
      line_q[insert_q] <= issue_q.line;
    end
  end

  `MDL_ASSERT(late_needs_fill, late_o |-> (fill_q.valid && fill_q.prefetch))
  `MDL_ASSERT(
      touched_needs_demand,
      ((touched_d & ~touched_q & valid_d) != '0) |-> (demand_q[0].valid || demand_q[1].valid || demand_q[2].valid))
  `MDL_ASSERT_KNOWN(late_known, late_o)

endmodule
