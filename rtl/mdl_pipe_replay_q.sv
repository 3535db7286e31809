// Replay storage of one lane, a flop queue that takes several pushes a cycle.
// Pushes land in a register of one place per push port and are packed into the
// storage in the next cycle, so the packing never waits on the late replay
// decisions of the lane. The landing places count as queued and are popped
// directly while the storage is empty, so a replay is not delayed by the extra
// register.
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

  localparam int unsigned PORT_W = (PUSH_PORTS > 1) ? $clog2(PUSH_PORTS) : 1;

  logic [     DEPTH-1:0][WIDTH-1:0] storage_q;
  logic [     PTR_W-1:0]            head_q;
  logic [     PTR_W-1:0]            head_d;
  logic [     PTR_W-1:0]            tail_q;
  logic [     PTR_W-1:0]            tail_d;
  logic [   COUNT_W-1:0]            count_q;
  logic [   COUNT_W-1:0]            count_d;
  logic [   COUNT_W-1:0]            land_count;
  logic [PUSH_PORTS-1:0]            land_valid_q;
  logic [PUSH_PORTS-1:0][WIDTH-1:0] land_data_q;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr, logic [COUNT_W-1:0] step);
    logic [PTR_W+COUNT_W-1:0] sum;
    sum = (PTR_W + COUNT_W)'(ptr) + (PTR_W + COUNT_W)'(step);
    if (sum >= (PTR_W + COUNT_W)'(DEPTH)) begin
      sum = sum - (PTR_W + COUNT_W)'(DEPTH);
    end
    return sum[PTR_W-1:0];
  endfunction

  // Oldest landing place, which is the head while the storage is empty
  logic              stored;
  logic [PORT_W-1:0] land_first;
  logic [ WIDTH-1:0] head_data;

  always_comb begin
    land_first = '0;
    for (int port = PUSH_PORTS - 1; port >= 0; port--) begin
      if (land_valid_q[port]) begin
        land_first = PORT_W'(port);
      end
    end
  end

  always_comb begin
    head_data = storage_q[0];
    for (int entry = 1; entry < DEPTH; entry++) begin
      if (head_q == PTR_W'(entry)) begin
        head_data = storage_q[entry];
      end
    end
  end

  // The count covers the storage and the landing places, both from flops, so
  // it never waits on the late pushes
  always_comb begin
    land_count = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      land_count = land_count + COUNT_W'(land_valid_q[port]);
    end
  end

  assign stored      = count_q != '0;
  assign pop_valid_o = stored || (land_valid_q != '0);
  assign pop_data_o  = stored ? head_data : land_data_q[land_first];
  assign count_o     = count_q + land_count;

  // Every landing place moves to the storage. One popped directly lands at the
  // head, which the pop then passes, so the storage write never waits on the
  // pop.
  logic                  pop;
  logic [PUSH_PORTS-1:0] move_valid;
  logic [   COUNT_W-1:0] num_move;

  assign pop        = pop_valid_o && pop_ready_i;
  assign move_valid = land_valid_q;

  always_comb begin
    num_move = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      num_move = num_move + COUNT_W'(move_valid[port]);
    end
  end

  assign head_d  = pop ? advance(head_q, COUNT_W'(1)) : head_q;
  assign tail_d  = advance(tail_q, num_move);
  assign count_d = count_q + num_move - COUNT_W'(pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      count_q      <= '0;
      land_valid_q <= '0;
    end else begin
      head_q       <= head_d;
      tail_q       <= tail_d;
      count_q      <= count_d;
      land_valid_q <= push_valid_i;
    end
  end

  // Landing places take every port's data, valid or not
  always_ff @(posedge clk_i) begin
    land_data_q <= push_data_i;
  end

  // Moves land in port order from the tail
  always_ff @(posedge clk_i) begin
    logic [COUNT_W-1:0] offset;
    offset = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      if (move_valid[port]) begin
        storage_q[advance(tail_q, offset)] <= land_data_q[port];
        offset = offset + COUNT_W'(1);
      end
    end
  end

`ifndef SYNTHESIS
  logic [COUNT_W+2:0] num_push;

  always_comb begin
    num_push = '0;
    for (int port = 0; port < PUSH_PORTS; port++) begin
      num_push = num_push + (COUNT_W + 3)'(push_valid_i[port]);
    end
  end

  `MDL_ASSERT(replay_no_overflow, 32'(count_o) + 32'(num_push) - 32'(pop) <= DEPTH)
  `MDL_ASSERT(replay_storage_range, 32'(count_q) + 32'(num_move) <= DEPTH)
  `MDL_ASSERT(replay_direct_pop_at_head, pop && !stored |-> head_q == tail_q)
  `MDL_ASSERT(replay_count_range, count_o <= COUNT_W'(DEPTH))
`endif

endmodule
