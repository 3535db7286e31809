// A data bank of the array at two sets, under the array's row rule, for make mutant-proofs
module mdl_ram_1p_rules
  import mdl_pkg::*;
#(
    parameter  int unsigned NUM_SETS = 2,
    localparam int unsigned NUM_ROWS = NUM_SETS * NUM_WAYS,
    localparam int unsigned ADDR_W   = $clog2(NUM_ROWS)
) (
    input  logic               clk_i,
    input  logic               en_i,
    input  logic               we_i,
    input  logic  [ADDR_W-1:0] addr_i,
    input  code_t              wdata_i,
    output code_t              rdata_o
);

  // As mdl_arr builds each bank
  mdl_ram_1p #(
      .DEPTH(NUM_ROWS),
      .WIDTH(CODE_W)
  ) u_ram (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

  // bank_row_in_range of the array. Its row is at most NUM_ROWS - 1, so the
  // address the bank takes from the row's low bits is the row itself.
  always_comb begin
    if (en_i) begin
      assume (32'(addr_i) < NUM_ROWS);
    end
  end

endmodule
