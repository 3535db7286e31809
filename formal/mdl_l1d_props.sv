// Load answers at the ports of the cache, bound into mdl_l1d
module mdl_l1d_props
  import mdl_pkg::*;
#(
    // The formal top watches one symbolic tag on each port, the simulation every tag
    parameter bit ALL_TAGS = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [LD_TAG_W-1:0] watch_tag_i,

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

  localparam int unsigned NUM_WATCH = ALL_TAGS ? 2 ** LD_TAG_W : 1;

  // Loads accepted and not yet answered, by port and tag. A tag is free again once its load
  // has been answered.
  logic [NUM_LD_PORTS-1:0][NUM_WATCH-1:0] stray_answer;
  logic [NUM_LD_PORTS-1:0][NUM_WATCH-1:0] tag_reused;

  for (genvar port = 0; port < NUM_LD_PORTS; port++) begin : g_port
    for (genvar watch = 0; watch < NUM_WATCH; watch++) begin : g_watch
      logic [LD_TAG_W-1:0] watch_tag;
      logic                pending_q;
      logic                accepted;
      logic                answered;

      assign watch_tag = ALL_TAGS ? LD_TAG_W'(watch) : watch_tag_i;
      assign accepted  = ld_req_valid_i[port] && ld_req_ready_o[port]
                      && (ld_req_i[port].tag == watch_tag);
      assign answered = ld_resp_valid_o[port] && (ld_resp_o[port].tag == watch_tag);

      assign stray_answer[port][watch] = answered && !pending_q;
      assign tag_reused[port][watch] = accepted && pending_q && !answered;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pending_q <= 1'b0;
        end else if (accepted) begin
          pending_q <= 1'b1;
        end else if (answered) begin
          pending_q <= 1'b0;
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
