// SECDED encoder and decoder against a reference code built in the testbench
module tb_secded;

  import mdl_pkg::*;

  typedef logic [CHECK_W-1:0] column_t;

  // Reference parity-check matrix: weight-3 bytes in ascending order, then
  // 8'h1F rotated left by 0 to 7
  column_t                   model_column [WORD_W];

  word_t                     enc_data;
  code_t                     enc_code;
  code_t                     dec_code;
  word_t                     dec_data;
  logic        [CHECK_W-1:0] dec_syndrome;
  logic                      dec_ce;
  logic                      dec_ue;
  logic                      dec_poison;

  int unsigned               errors;
  int unsigned               checks;

  mdl_secded_enc u_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  mdl_secded_dec u_dec (
      .code_i    (dec_code),
      .data_o    (dec_data),
      .syndrome_o(dec_syndrome),
      .ce_o      (dec_ce),
      .ue_o      (dec_ue),
      .poison_o  (dec_poison)
  );

  function automatic int unsigned popcount8(column_t value);
    int unsigned count = 0;
    for (int bit_index = 0; bit_index < CHECK_W; bit_index++) begin
      count += value[bit_index];
    end
    return count;
  endfunction

  function automatic column_t rotate_left(column_t value, int unsigned amount);
    column_t result = value;
    for (int unsigned step = 0; step < amount; step++) begin
      result = {result[CHECK_W-2:0], result[CHECK_W-1]};
    end
    return result;
  endfunction

  task automatic build_model();
    int unsigned next = 0;
    for (int value = 0; value < 256; value++) begin
      if (popcount8(column_t'(value)) == 3) begin
        model_column[next] = column_t'(value);
        next++;
      end
    end
    for (int unsigned rotation = 0; rotation < CHECK_W; rotation++) begin
      model_column[next] = rotate_left(8'h1F, rotation);
      next++;
    end
    if (next != WORD_W) begin
      $error("reference matrix has %0d data columns", next);
    end
  endtask

  // Column of code bit position (data 0 to 63, then check 0 to 7)
  function automatic column_t position_column(int unsigned position);
    if (position < WORD_W) begin
      return model_column[position];
    end
    return column_t'(1) << (position - WORD_W);
  endfunction

  function automatic code_t model_encode(word_t data);
    column_t check = '0;
    for (int unsigned position = 0; position < WORD_W; position++) begin
      if (data[position]) begin
        check ^= model_column[position];
      end
    end
    return {check, data};
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  task automatic check_matrix();
    int unsigned row_weight[CHECK_W];
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      row_weight[row] = 0;
    end
    for (int unsigned position = 0; position < CODE_W; position++) begin
      column_t column = position_column(position);
      if (popcount8(column) % 2 != 1) begin
        fail($sformatf("column %0d has even weight", position));
      end
      if (column == POISON_FLIP) begin
        fail($sformatf("column %0d equals the poison syndrome", position));
      end
      for (int unsigned other = 0; other < position; other++) begin
        if (position_column(other) == column) begin
          fail($sformatf("columns %0d and %0d are equal", other, position));
        end
      end
      for (int unsigned row = 0; row < CHECK_W; row++) begin
        row_weight[row] += column[row];
      end
    end
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      if (row_weight[row] != 27) begin
        fail($sformatf("row %0d has weight %0d", row, row_weight[row]));
      end
    end
  endtask

  task automatic expect_decode(string what, code_t code, word_t data, column_t syndrome, logic ce,
                               logic ue, logic poison);
    dec_code = code;
    #1;
    checks++;
    if (dec_syndrome !== syndrome || dec_ce !== ce || dec_ue !== ue || dec_poison !== poison) begin
      fail($sformatf(
           "%s: syndrome %h ce %b ue %b poison %b, expected %h %b %b %b",
           what,
           dec_syndrome,
           dec_ce,
           dec_ue,
           dec_poison,
           syndrome,
           ce,
           ue,
           poison
           ));
    end else if (!ue && dec_data !== data) begin
      fail($sformatf("%s: data %h, expected %h", what, dec_data, data));
    end
  endtask

  task automatic check_word(word_t data);
    code_t clean;
    code_t poisoned;

    clean    = model_encode(data);
    enc_data = data;
    #1;
    checks++;
    if (enc_code !== clean) begin
      fail($sformatf("encode %h: %h, expected %h", data, enc_code, clean));
    end

    // Clean word
    expect_decode($sformatf("clean %h", data), clean, data, '0, 1'b0, 1'b0, 1'b0);

    // Every single-bit error is corrected
    for (int unsigned position = 0; position < CODE_W; position++) begin
      expect_decode($sformatf("single %0d of %h", position, data), clean ^ (code_t'(1) << position),
                    data, position_column(position), 1'b1, 1'b0, 1'b0);
    end

    // Every double-bit error is detected
    for (int unsigned first = 0; first < CODE_W; first++) begin
      for (int unsigned second = first + 1; second < CODE_W; second++) begin
        column_t syndrome;
        syndrome = position_column(first) ^ position_column(second);
        expect_decode($sformatf("double %0d,%0d of %h", first, second, data),
                      clean ^ (code_t'(1) << first) ^ (code_t'(1) << second), data, syndrome, 1'b0,
                      1'b1, syndrome == POISON_FLIP);
      end
    end

    // Poison code
    poisoned = clean ^ {POISON_FLIP, word_t'(0)};
    expect_decode($sformatf("poison %h", data), poisoned, data, POISON_FLIP, 1'b0, 1'b1, 1'b1);

    // A poisoned word with one more flip stays uncorrectable
    for (int unsigned position = 0; position < CODE_W; position++) begin
      expect_decode($sformatf("single %0d of poisoned %h", position, data),
                    poisoned ^ (code_t'(1) << position), data,
                    POISON_FLIP ^ position_column(position), 1'b0, 1'b1, 1'b0);
    end
  endtask

  // The poison pattern must be at least three columns away from a zero syndrome,
  // so that no poisoned word, even after one flip, is within one flip of a code word.
  // The code is linear, so checking the syndromes covers every data word.
  task automatic check_poison_distance();
    if (popcount8(POISON_FLIP) % 2 != 1) begin
      fail("the poison pattern has even weight");
    end
    if (POISON_FLIP == '0) begin
      fail("the poison pattern is zero");
    end
    for (int unsigned first = 0; first < CODE_W; first++) begin
      if (position_column(first) == POISON_FLIP) begin
        fail($sformatf("the poison pattern is one flip of position %0d away", first));
      end
      for (int unsigned second = first + 1; second < CODE_W; second++) begin
        checks++;
        if ((position_column(first) ^ position_column(second)) == POISON_FLIP) begin
          fail($sformatf("the poison pattern is two flips (%0d, %0d) away", first, second));
        end
      end
    end
  endtask

  initial begin
    word_t data;
    errors = 0;
    checks = 0;
    build_model();
    check_matrix();
    check_poison_distance();

    check_word('0);
    check_word('1);
    for (int unsigned position = 0; position < WORD_W; position += 7) begin
      check_word(word_t'(1) << position);
    end
    for (int unsigned trial = 0; trial < 24; trial++) begin
      data = {$urandom(), $urandom()};
      check_word(data);
    end

    if (errors == 0) begin
      $display("tb_secded: %0d checks passed", checks);
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_secded: %0d of %0d checks failed", errors, checks);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
