// Properties of the snoop queue, bound into mdl_snp
module mdl_snp_props
  import mdl_pkg::*;
#(
    // The formal top watches one symbolic snoop ID, the simulation every ID
    parameter bit ALL_IDS = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [SNP_ID_W-1:0] watch_sid_i,

    // Only the IDs, beats and valid bits of the flits are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input logic       snp_valid_i,
    input logic       snp_ready_o,
    input snp_flit_t  snp_i,
    input logic       snp_credit_o,
    input logic       srsp_valid_o,
    input logic       srsp_ready_i,
    input srsp_flit_t srsp_o
    /* verilator lint_on UNUSEDSIGNAL */
);

  `include "mdl_assert.svh"

  localparam int unsigned NUM_WATCH = ALL_IDS ? SNPQ_ENTRIES : 1;
  localparam int unsigned COUNT_W = 5;

  logic snp_fire;
  logic srsp_fire;
  logic srsp_first;
  logic srsp_last;

  assign snp_fire   = snp_valid_i && snp_ready_o;
  assign srsp_fire  = srsp_valid_o && srsp_ready_i;
  assign srsp_first = srsp_fire && !srsp_o.beat;
  assign srsp_last  = srsp_fire && (srsp_o.beat || !srsp_o.has_data);

  // Each snoop ID is answered once while it is outstanding, and dirty data end with beat 1
  logic [NUM_WATCH-1:0] stray_response;
  logic [NUM_WATCH-1:0] beat_out_of_order;

  for (genvar watch = 0; watch < NUM_WATCH; watch++) begin : g_watch
    logic [SNP_ID_W-1:0] watch_sid;
    logic                open_q;
    logic                beat1_due_q;

    assign watch_sid = ALL_IDS ? SNP_ID_W'(watch) : watch_sid_i;

    assign stray_response[watch] = srsp_first && (srsp_o.sid == watch_sid)
                                && (!open_q || beat1_due_q);
    assign beat_out_of_order[watch] = srsp_fire && (srsp_o.sid == watch_sid)
                                   && (srsp_o.beat != beat1_due_q);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        open_q      <= 1'b0;
        beat1_due_q <= 1'b0;
      end else begin
        if (srsp_fire && (srsp_o.sid == watch_sid)) begin
          beat1_due_q <= srsp_first && srsp_o.has_data;
          if (srsp_last) begin
            open_q <= 1'b0;
          end
        end
        if (snp_fire && (snp_i.sid == watch_sid)) begin
          open_q <= 1'b1;
        end
      end
    end
  end

  // Credits granted and not yet returned by a response: held by the home node or spent on
  // a snoop still in the queue
  logic [COUNT_W-1:0] credits_out_q;
  logic [COUNT_W-1:0] credits_out_d;

  assign credits_out_d = credits_out_q + COUNT_W'(snp_credit_o) - COUNT_W'(srsp_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credits_out_q <= '0;
    end else begin
      credits_out_q <= credits_out_d;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (rst_ni) begin
      one_response_per_snoop : assert (stray_response == '0);
      response_beats_in_order : assert (beat_out_of_order == '0);
      credits_within_queue : assert (credits_out_q <= COUNT_W'(SNPQ_ENTRIES));
    end
  end
`else
  `MDL_ASSERT(one_response_per_snoop, stray_response == '0)
  `MDL_ASSERT(response_beats_in_order, beat_out_of_order == '0)
  `MDL_ASSERT(credits_within_queue, credits_out_q <= COUNT_W'(SNPQ_ENTRIES))
`endif

endmodule
