// Hsiao (72,64) SECDED decoder with poison detection
module mdl_secded_dec
  import mdl_pkg::*;
  import mdl_secded_pkg::*;
(
    input  code_t               code_i,
    output word_t               data_o,
    output logic  [CHECK_W-1:0] syndrome_o,
    output logic                ce_o,
    output logic                ue_o,
    output logic                poison_o
);

  word_t                   data;
  logic      [CHECK_W-1:0] check;
  syndrome_t               syndrome;
  word_t                   flip;

  assign data  = code_i[WORD_W-1:0];
  assign check = code_i[CODE_W-1:WORD_W];

  // Syndrome
  always_comb begin
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      syndrome[row] = ^(data & HSIAO_ROWS[row]) ^ check[row];
    end
  end

  // Locate a single-bit error
  always_comb begin
    for (int unsigned column = 0; column < WORD_W; column++) begin
      flip[column] = (syndrome == HSIAO_COLUMNS[column]);
    end
  end

  assign data_o     = data ^ flip;
  assign syndrome_o = syndrome;
  assign ce_o       = correctable(syndrome);
  assign ue_o       = (syndrome != '0) && !ce_o;
  assign poison_o   = (syndrome == POISON_FLIP);

endmodule
