// Two-port (one read, one write) RAM wrapper: flops for small arrays, ASAP7
// fakeregfile_128x64 macros above FLOP_MAX_BITS. Read data arrive the cycle
// after a read and are held until the next read. A read of an address that is
// written in the same cycle returns undefined data, so callers bypass it.
module mdl_ram_2p
  import mdl_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 1024,
    parameter  int unsigned WIDTH  = 31,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              ren_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o,
    input  logic              wen_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = 7;

  // Narrow entries share a macro row, written under the macro's bit mask
  function automatic int unsigned fold_of(int unsigned width);
    if (width <= MACRO_WIDTH / 8) begin
      return 8;
    end else if (width <= MACRO_WIDTH / 4) begin
      return 4;
    end else if (width <= MACRO_WIDTH / 2) begin
      return 2;
    end
    return 1;
  endfunction

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] rdata_q;
    logic [WIDTH-1:0] read_word;

    // Read by compare, since DEPTH need not be a power of two
    always_comb begin
      read_word = '0;
      for (int row = 0; row < DEPTH; row++) begin
        if (raddr_i == ADDR_W'(row)) begin
          read_word = memory_q[row];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (wen_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
      if (ren_i) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    localparam int unsigned FOLD = fold_of(WIDTH);
    localparam int unsigned FOLD_W = (FOLD > 1) ? $clog2(FOLD) : 1;
    localparam int unsigned ROW_W = FOLD * WIDTH;
    localparam int unsigned NUM_COLUMNS = (ROW_W + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned PADDED_W = NUM_COLUMNS * MACRO_WIDTH;
    localparam int unsigned NUM_LINES = (DEPTH + FOLD - 1) / FOLD;
    localparam int unsigned NUM_ROWS = (NUM_LINES + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_SEL_W = (NUM_ROWS > 1) ? $clog2(NUM_ROWS) : 1;
    localparam int unsigned LINE_W = ADDR_W - ((FOLD > 1) ? FOLD_W : 0);

    logic [      LINE_W-1:0]                                   read_line;
    logic [      LINE_W-1:0]                                   write_line;
    logic [      FOLD_W-1:0]                                   read_fold;
    logic [      FOLD_W-1:0]                                   write_fold;
    logic [MACRO_ADDR_W-1:0]                                   read_macro_addr;
    logic [MACRO_ADDR_W-1:0]                                   write_macro_addr;
    logic [   ROW_SEL_W-1:0]                                   read_row;
    logic [   ROW_SEL_W-1:0]                                   write_row;
    logic [    PADDED_W-1:0]                                   padded_wdata;
    logic [    PADDED_W-1:0]                                   padded_wmask;
    logic [    NUM_ROWS-1:0][NUM_COLUMNS-1:0][MACRO_WIDTH-1:0] macro_rdata;
    // Macro columns past the last fold slot are written as zero and never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [    PADDED_W-1:0]                                   row_rdata;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [   ROW_SEL_W-1:0]                                   read_row_q;
    logic [      FOLD_W-1:0]                                   read_fold_q;
    logic [        FOLD-1:0][      WIDTH-1:0]                  fold_rdata;

    // Entry position: fold slot in the low address bits, then macro line
    if (FOLD > 1) begin : g_fold
      assign read_fold  = raddr_i[FOLD_W-1:0];
      assign write_fold = waddr_i[FOLD_W-1:0];
      assign read_line  = raddr_i[ADDR_W-1:FOLD_W];
      assign write_line = waddr_i[ADDR_W-1:FOLD_W];
    end else begin : g_no_fold
      assign read_fold  = '0;
      assign write_fold = '0;
      assign read_line  = raddr_i;
      assign write_line = waddr_i;
    end

    if (NUM_ROWS > 1) begin : g_rows
      assign read_macro_addr  = read_line[MACRO_ADDR_W-1:0];
      assign write_macro_addr = write_line[MACRO_ADDR_W-1:0];
      assign read_row         = read_line[LINE_W-1:MACRO_ADDR_W];
      assign write_row        = write_line[LINE_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      // Zero-extended by part select, since the line may already be as wide
      always_comb begin
        read_macro_addr              = '0;
        write_macro_addr             = '0;
        read_macro_addr[LINE_W-1:0]  = read_line;
        write_macro_addr[LINE_W-1:0] = write_line;
      end
      assign read_row  = '0;
      assign write_row = '0;
    end

    // Write data in every fold slot, mask on the addressed one
    always_comb begin
      padded_wdata = '0;
      padded_wmask = '0;
      for (int slot = 0; slot < FOLD; slot++) begin
        padded_wdata[slot*WIDTH+:WIDTH] = wdata_i;
        padded_wmask[slot*WIDTH+:WIDTH] = {WIDTH{write_fold == FOLD_W'(slot)}};
      end
    end

    // Macro array
    for (genvar row = 0; row < NUM_ROWS; row++) begin : g_row
      logic row_ren;
      logic row_wen;
      assign row_ren = ren_i && (read_row == ROW_SEL_W'(row));
      assign row_wen = wen_i && (write_row == ROW_SEL_W'(row));

      for (genvar column = 0; column < NUM_COLUMNS; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_ren),
            .raddr_in (read_macro_addr),
            .rdata_out(macro_rdata[row][column]),
            .wclk     (clk_i),
            .wen_in   (row_wen),
            .waddr_in (write_macro_addr),
            .wdata_in (padded_wdata[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in (padded_wmask[column*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // The read steering registers only pick read data, which mean nothing
    // before the first read, so they have no reset.
    always_ff @(posedge clk_i) begin
      if (ren_i) begin
        read_row_q  <= read_row;
        read_fold_q <= read_fold;
      end
    end

    // Row and fold slot pick by compare, since their counts need not be powers of two
    always_comb begin
      row_rdata = '0;
      for (int row = 0; row < NUM_ROWS; row++) begin
        if (read_row_q == ROW_SEL_W'(row)) begin
          row_rdata = macro_rdata[row];
        end
      end
    end

    for (genvar slot = 0; slot < FOLD; slot++) begin : g_slot
      assign fold_rdata[slot] = row_rdata[slot*WIDTH+:WIDTH];
    end

    always_comb begin
      rdata_o = fold_rdata[0];
      for (int slot = 1; slot < FOLD; slot++) begin
        if (read_fold_q == FOLD_W'(slot)) begin
          rdata_o = fold_rdata[slot];
        end
      end
    end
  end

endmodule
