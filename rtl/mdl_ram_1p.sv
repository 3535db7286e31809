// One-port RAM wrapper: flops for small arrays, ASAP7 fakeram macros above
// FLOP_MAX_BITS. Read data arrive the cycle after a read and are held until the
// next read. The macros have no write mask, so every write replaces a whole row.
module mdl_ram_1p
  import mdl_ram_pkg::*;
#(
    parameter  int unsigned DEPTH  = 768,
    parameter  int unsigned WIDTH  = 72,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              en_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned WIDE_W = (WIDTH / 64) * 64;
  localparam int unsigned REMAINDER_W = WIDTH - WIDE_W;

  if (DEPTH * WIDTH <= FLOP_MAX_BITS) begin : g_flops
    logic [WIDTH-1:0] memory_q  [DEPTH];
    logic [WIDTH-1:0] rdata_q;

    logic [WIDTH-1:0] read_word;

    // Read by compare, since DEPTH need not be a power of two
    always_comb begin
      read_word = '0;
      for (int row = 0; row < DEPTH; row++) begin
        if (addr_i == ADDR_W'(row)) begin
          read_word = memory_q[row];
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && we_i) begin
        memory_q[addr_i] <= wdata_i;
      end else if (en_i) begin
        rdata_q <= read_word;
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macros
    // 64-bit columns on fakeram_256x64, the rest on the narrowest macro that
    // holds it. A 768 x 72 bank is three 256x64 and two 512x8 macros, which
    // leaves 2,048 of 57,344 macro bits unused.
    if (WIDE_W > 0) begin : g_wide
      mdl_ram_tile #(
          .DEPTH(DEPTH),
          .WIDTH(WIDE_W),
          .MACRO(MACRO_256X64)
      ) u_wide (
          .clk_i  (clk_i),
          .en_i   (en_i),
          .we_i   (we_i),
          .addr_i (addr_i),
          .wdata_i(wdata_i[WIDE_W-1:0]),
          .rdata_o(rdata_o[WIDE_W-1:0])
      );
    end

    if (REMAINDER_W > 0) begin : g_remainder
      mdl_ram_tile #(
          .DEPTH(DEPTH),
          .WIDTH(REMAINDER_W),
          .MACRO(remainder_macro(REMAINDER_W))
      ) u_remainder (
          .clk_i  (clk_i),
          .en_i   (en_i),
          .we_i   (we_i),
          .addr_i (addr_i),
          .wdata_i(wdata_i[WIDTH-1:WIDE_W]),
          .rdata_o(rdata_o[WIDTH-1:WIDE_W])
      );
    end
  end

endmodule
