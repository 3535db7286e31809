// Load answers at the ports of the cache, bound into mdl_l1d
module mdl_l1d_props
  import mdl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic     [NUM_LD_PORTS-1:0] ld_req_valid_i,
    input logic     [NUM_LD_PORTS-1:0] ld_req_ready_o,
    // Only the tags of loads and answers are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input ld_req_t  [NUM_LD_PORTS-1:0] ld_req_i,
    input logic     [NUM_LD_PORTS-1:0] ld_resp_valid_o,
    input ld_resp_t [NUM_LD_PORTS-1:0] ld_resp_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "mdl_assert.svh"

  localparam int unsigned NUM_TAGS = 2 ** LD_TAG_W;

  // Loads accepted and not yet answered, by port and tag. A tag is free again once its load
  // has been answered.
  logic [NUM_LD_PORTS-1:0][NUM_TAGS-1:0] pending_q;
  logic [NUM_LD_PORTS-1:0]               stray_answer;
  logic [NUM_LD_PORTS-1:0]               tag_reused;

  always_comb begin
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      stray_answer[port] = ld_resp_valid_o[port] && !pending_q[port][ld_resp_o[port].tag];
      tag_reused[port]   = ld_req_valid_i[port] && ld_req_ready_o[port]
                        && pending_q[port][ld_req_i[port].tag]
                        && !(ld_resp_valid_o[port] && (ld_resp_o[port].tag == ld_req_i[port].tag));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int port = 0; port < NUM_LD_PORTS; port++) begin
        if (ld_resp_valid_o[port]) begin
          pending_q[port][ld_resp_o[port].tag] <= 1'b0;
        end
        if (ld_req_valid_i[port] && ld_req_ready_o[port]) begin
          pending_q[port][ld_req_i[port].tag] <= 1'b1;
        end
      end
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      answer_for_accepted_load : assert (stray_answer == '0);
    end
  end
`else
  `MDL_ASSERT(answer_for_accepted_load, stray_answer == '0)
  // The core never reuses the tag of a load in flight
  `MDL_ASSERT(load_tag_free, tag_reused == '0)
`endif

endmodule
