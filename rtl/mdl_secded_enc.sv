// Hsiao (72,64) SECDED encoder
module mdl_secded_enc
  import mdl_pkg::*;
  import mdl_secded_pkg::*;
(
    input  word_t data_i,
    output code_t code_o
);

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      check[row] = ^(data_i & HSIAO_ROWS[row]);
    end
  end

  assign code_o = {check, data_i};

endmodule
