// Round-robin arbiter with a combinational one-hot grant
module mdl_arb_rr #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic [N-1:0] req_i,
    input  logic         take_i,
    output logic [N-1:0] gnt_o
);

  `include "mdl_assert.svh"

  // Requesters above the last one taken go first
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] masked_gnt;
  logic [N-1:0] plain_gnt;

  assign masked_req = req_i & mask_q;
  assign masked_gnt = masked_req & (~masked_req + 1'b1);
  assign plain_gnt  = req_i & (~req_i + 1'b1);
  assign gnt_o      = (masked_req != '0) ? masked_gnt : plain_gnt;

  always_comb begin
    mask_d = mask_q;
    if (take_i && (gnt_o != '0)) begin
      mask_d = ~(gnt_o | (gnt_o - 1'b1));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else begin
      mask_q <= mask_d;
    end
  end

  `MDL_ASSERT(grant_onehot, $onehot0(gnt_o))
  `MDL_ASSERT(grant_requested, (gnt_o & ~req_i) == '0)
  `MDL_ASSERT(grant_when_request, (req_i != '0) == (gnt_o != '0))

endmodule
