// Hsiao (72,64) parity-check matrix shared by the SECDED encoder and decoder
package mdl_secded_pkg;

  import mdl_pkg::*;

  localparam int unsigned NUM_WEIGHT3 = 56;

  typedef logic [CHECK_W-1:0] syndrome_t;

  // Data columns 0 to 55 are the weight-3 bytes in ascending order. Columns 56
  // to 63 are 8'h1F rotated left by 0 to 7, which brings every check row to
  // exactly 26 ones. The check bits take the unit columns.
  function automatic syndrome_t [WORD_W-1:0] hsiao_columns();
    syndrome_t   [WORD_W-1:0] columns;
    int unsigned              column;
    column = 0;
    for (int unsigned high = 2; high < CHECK_W; high++) begin
      for (int unsigned middle = 1; middle < high; middle++) begin
        for (int unsigned low = 0; low < middle; low++) begin
          columns[column] = syndrome_t'((1 << high) | (1 << middle) | (1 << low));
          column++;
        end
      end
    end
    for (int unsigned rotation = 0; rotation < CHECK_W; rotation++) begin
      columns[NUM_WEIGHT3+rotation] = syndrome_t'({8'h1F, 8'h1F} >> (CHECK_W - rotation));
    end
    return columns;
  endfunction

  localparam syndrome_t [WORD_W-1:0] HSIAO_COLUMNS = hsiao_columns();

  function automatic logic [CHECK_W-1:0][WORD_W-1:0] hsiao_rows();
    logic [CHECK_W-1:0][WORD_W-1:0] rows;
    for (int unsigned row = 0; row < CHECK_W; row++) begin
      for (int unsigned column = 0; column < WORD_W; column++) begin
        rows[row][column] = HSIAO_COLUMNS[column][row];
      end
    end
    return rows;
  endfunction

  localparam logic [CHECK_W-1:0][WORD_W-1:0] HSIAO_ROWS = hsiao_rows();

  // A syndrome is correctable when it names one data column or one check bit
  function automatic logic correctable(syndrome_t syndrome);
    logic found;
    found = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);
    for (int column = 0; column < WORD_W; column++) begin
      found = found || (syndrome == HSIAO_COLUMNS[column]);
    end
    return found;
  endfunction

endpackage
