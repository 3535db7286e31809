// First-word fall-through FIFO in flops
module mdl_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 4,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  logic [  WIDTH-1:0] push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output logic [  WIDTH-1:0] pop_data_o,
    output logic [COUNT_W-1:0] count_o
);

  `include "mdl_assert.svh"

  localparam logic [PTR_W-1:0] LAST = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic [  DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [  PTR_W-1:0]            write_ptr_q;
  logic [  PTR_W-1:0]            write_ptr_d;
  logic [  PTR_W-1:0]            read_ptr_q;
  logic [  PTR_W-1:0]            read_ptr_d;
  logic [COUNT_W-1:0]            count_q;
  logic [COUNT_W-1:0]            count_d;
  logic                          push;
  logic                          pop;

  assign push_ready_o = (count_q != FULL);
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = storage_q[read_ptr_q];
  assign count_o      = count_q;

  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  // Pointers and count
  always_comb begin
    write_ptr_d = write_ptr_q;
    read_ptr_d  = read_ptr_q;
    count_d     = count_q;
    if (push) begin
      write_ptr_d = (write_ptr_q == LAST) ? '0 : write_ptr_q + 1'b1;
    end
    if (pop) begin
      read_ptr_d = (read_ptr_q == LAST) ? '0 : read_ptr_q + 1'b1;
    end
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      write_ptr_q <= write_ptr_d;
      read_ptr_q  <= read_ptr_d;
      count_q     <= count_d;
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= push_data_i;
    end
  end

  // Invariants
  if (2 ** COUNT_W - 1 != DEPTH) begin : g_count_range
    `MDL_ASSERT(count_in_range, count_q <= FULL)
  end
  if (2 ** PTR_W != DEPTH) begin : g_pointer_range
    `MDL_ASSERT(pointers_in_range, (write_ptr_q <= LAST) && (read_ptr_q <= LAST))
  end
  `MDL_ASSERT(pointers_match_count,
              (count_q == '0 || count_q == FULL) == (write_ptr_q == read_ptr_q))
  `MDL_ASSERT_HANDSHAKE(pop_held, pop_valid_o, pop_ready_i, pop_data_o)

endmodule
