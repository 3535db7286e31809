// Replay storage of one lane, a flop queue that takes several pushes a cycle
module mdl_pipe_replay_q #(
    parameter  int unsigned WIDTH      = 8,
    parameter  int unsigned DEPTH      = 6,
    parameter  int unsigned PUSH_PORTS = 5,
    localparam int unsigned PTR_W      = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W    = $clog2(DEPTH + 1)
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic [PUSH_PORTS-1:0]            push_valid_i,
    input  logic [PUSH_PORTS-1:0][WIDTH-1:0] push_data_i,
    output logic                             pop_valid_o,
    input  logic                             pop_ready_i,
    output logic [     WIDTH-1:0]            pop_data_o,
    output logic [   COUNT_W-1:0]            count_o
);

  `include "mdl_assert.svh"

  logic [  DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [  PTR_W-1:0]            head_q;
  logic [  PTR_W-1:0]            head_d;
  logic [  PTR_W-1:0]            tail_q;
  logic [  PTR_W-1:0]            tail_d;
  logic [COUNT_W-1:0]            count_q;
  logic [COUNT_W-1:0]            count_d;
  logic [COUNT_W-1:0]            num_push;
  logic                          pop;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr, logic [COUNT_W-1:0] step);
    logic [PTR_W+COUNT_W-1:0] sum;
    sum = (PTR_W + COUNT_W)'(ptr) + (PTR_W + COUNT_W)'(step);
    if (sum >= (PTR_W + COUNT_W)'(DEPTH)) begin
      sum = sum - (PTR_W + COUNT_W)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  assign pop_valid_o = (count_q != '0);
  always_comb begin
    pop_data_o = storage_q[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (head_q == PTR_W'(entry)) begin
        pop_data_o = storage_q[entry];
      end
    end
  end
  assign count_o = count_q;
  assign pop     = pop_valid_o && pop_ready_i;

  // Pushes land in port order from the tail
  always_comb begin
    num_push = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      num_push = num_push + COUNT_W'(push_valid_i[port]);
    end
  end

  assign head_d  = pop ? advance(head_q, COUNT_W'(1)) : head_q;
  assign tail_d  = advance(tail_q, num_push);
  assign count_d = count_q + num_push - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
    end else begin
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    logic [COUNT_W-1:0] offset;
    offset = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      if (push_valid_i[port]) begin
        storage_q[advance(tail_q, offset)] <= push_data_i[port];
        offset = offset + COUNT_W'(1);
      end
    end
  end

`ifndef SYNTHESIS
  `MDL_ASSERT(replay_no_overflow, 32'(count_q) + 32'(num_push) - 32'(pop) <= DEPTH)
  `MDL_ASSERT(replay_count_range, count_q <= COUNT_W'(DEPTH))
  `MDL_ASSERT(replay_pop_when_valid, pop_ready_i && pop_valid_o |-> count_q != '0)
`endif

endmodule
