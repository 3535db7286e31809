// One-port array tiled from a single kind of SRAM macro
module mdl_ram_tile
  import mdl_ram_pkg::*;
#(
    parameter  int unsigned DEPTH        = 768,
    parameter  int unsigned WIDTH        = 64,
    parameter  ram_macro_e  MACRO        = MACRO_256X64,
    localparam int unsigned ADDR_W       = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned MACRO_DEPTH  = macro_depth(MACRO),
    localparam int unsigned MACRO_WIDTH  = macro_width(MACRO),
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH),
    localparam int unsigned NUM_ROWS     = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH,
    localparam int unsigned NUM_COLUMNS  = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH,
    localparam int unsigned ROW_SEL_W    = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned PADDED_W = NUM_COLUMNS * MACRO_WIDTH;

  logic [MACRO_ADDR_W-1:0]                                   macro_addr;
  logic [   ROW_SEL_W-1:0]                                   row_sel;
  logic [    PADDED_W-1:0]                                   padded_wdata;
  logic [    NUM_ROWS-1:0][NUM_COLUMNS-1:0][MACRO_WIDTH-1:0] macro_rdata;
  logic [   ROW_SEL_W-1:0]                                   read_row_q;

  // Columns past WIDTH in the last macro are written as zero and never read
  /* verilator lint_off UNUSEDSIGNAL */
  logic [    PADDED_W-1:0]                                   padded_rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  // Row select and address split
  if (NUM_ROWS > 1) begin : g_rows
    assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    assign row_sel    = addr_i[ADDR_W-1:MACRO_ADDR_W];
  end else if (ADDR_W < MACRO_ADDR_W) begin : g_short_addr
    assign macro_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr_i};
    assign row_sel    = '0;
  end else begin : g_full_addr
    assign macro_addr = addr_i;
    assign row_sel    = '0;
  end

  if (PADDED_W > WIDTH) begin : g_pad
    assign padded_wdata = {{(PADDED_W - WIDTH) {1'b0}}, wdata_i};
  end else begin : g_no_pad
    assign padded_wdata = wdata_i;
  end

  // Macro array
  for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
    logic row_ce;
    assign row_ce = en_i && (row_sel == ROW_SEL_W'(row));

    for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
      if (MACRO == MACRO_512X8) begin : g_512x8
        fakeram_512x8 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][column])
        );
      end else if (MACRO == MACRO_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][column])
        );
      end else begin : g_256x64
        fakeram_256x64 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (macro_rdata[row][column])
        );
      end
    end
  end

  // The row register only steers read data, which mean nothing before the
  // first read, so it has no reset and the wrapper needs no reset port.
  always_ff @(posedge clk_i) begin
    if (en_i && !we_i) begin
      read_row_q <= row_sel;
    end
  end

  // Row pick by compare, since a three-row tile leaves one select code unused
  always_comb begin
    padded_rdata = '0;
    for (int row = 0; row < NUM_ROWS; row++) begin
      if (read_row_q == ROW_SEL_W'(row)) begin
        padded_rdata = macro_rdata[row];
      end
    end
  end

  assign rdata_o = padded_rdata[WIDTH-1:0];

endmodule
