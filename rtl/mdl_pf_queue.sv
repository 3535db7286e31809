// Prefetch queue. Takes up to three lines a cycle from the training pipeline,
// drops any that an entry already holds, and counts the ones that find no free
// slot. Lines leave in arrival order, one a cycle, and the whole queue is
// emptied while the prefetcher is disabled. We also count how long the head
// has been offered: past a short wait it may ask for a forced slot, and a head
// that reaches the stale bound is dropped.
module mdl_pf_queue
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
#(
    parameter  int unsigned ENTRIES = PFQ_ENTRIES_DEF,
    localparam int unsigned PTR_W   = $clog2(ENTRIES),
    localparam int unsigned COUNT_W = $clog2(ENTRIES + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic enable_i,

    input pf_push_t push_i,

    output logic  pop_valid_o,
    input  logic  pop_ready_i,
    output line_t pop_line_o,

    output logic       head_waited_o,
    output logic       stale_o,
    output logic [1:0] drop_o
);

  `include "mdl_assert.svh"

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(ENTRIES);

  line_t [  ENTRIES-1:0] line_q;
  logic  [  ENTRIES-1:0] valid_q;
  logic  [  ENTRIES-1:0] valid_d;
  logic  [    PTR_W-1:0] head_q;
  logic  [    PTR_W-1:0] head_d;
  logic  [    PTR_W-1:0] tail_q;
  logic  [    PTR_W-1:0] tail_d;
  logic  [  COUNT_W-1:0] count_q;
  logic  [  COUNT_W-1:0] count_d;
  logic  [PF_WAIT_W-1:0] wait_q;
  logic  [PF_WAIT_W-1:0] wait_d;
  logic                  stale;
  logic                  leave;

  function automatic logic [PTR_W-1:0] advance(logic [PTR_W-1:0] ptr, logic [1:0] by);
    logic [PTR_W:0] sum;
    sum = {1'b0, ptr} + (PTR_W + 1)'(by);
    if (sum >= (PTR_W + 1)'(ENTRIES)) begin
      sum = sum - (PTR_W + 1)'(ENTRIES);
    end
    return sum[PTR_W-1:0];
  endfunction

  // Duplicate filter against every entry held at the start of the cycle
  logic [PF_DEGREE-1:0] duplicate;
  logic [PF_DEGREE-1:0] keep;

  always_comb begin
    for (int k = 0; k < PF_DEGREE; k++) begin
      duplicate[k] = 1'b0;
      for (int slot = 0; slot < ENTRIES; slot++) begin
        if (valid_q[slot] && (line_q[slot] == push_i.line[k])) begin
          duplicate[k] = 1'b1;
        end
      end
      keep[k] = push_i.valid[k] && !duplicate[k];
    end
  end

  // Slots for the kept lines, nearest first, while free slots last
  logic [  COUNT_W-1:0]            free;
  logic [PF_DEGREE-1:0][      1:0] position;
  logic [PF_DEGREE-1:0]            accept;
  logic [PF_DEGREE-1:0][PTR_W-1:0] slot_of;
  logic [          1:0]            num_accept;
  logic                            pop;

  assign free  = FULL - count_q;
  assign pop   = pop_valid_o && pop_ready_i;
  assign stale = pop_valid_o && !pop_ready_i && (wait_q == PF_WAIT_W'(PF_STALE_WAIT - 1));
  assign leave = pop || stale;

  // Lines are written even while the prefetcher is off, when the valid bits
  // are cleared anyway. This keeps the enable off the slot write path.
  logic [1:0] num_drop;

  always_comb begin
    num_accept = '0;
    num_drop   = '0;
    for (int k = 0; k < PF_DEGREE; k++) begin
      position[k] = num_accept;
      accept[k]   = keep[k] && (COUNT_W'(position[k]) < free);
      slot_of[k]  = advance(tail_q, position[k]);
      if (accept[k]) begin
        num_accept = num_accept + 1'b1;
      end else if (keep[k]) begin
        num_drop = num_drop + 1'b1;
      end
    end
  end

  assign drop_o = enable_i ? num_drop : '0;

  // Pointers, count and occupancy
  always_comb begin
    valid_d = valid_q;
    head_d  = head_q;
    tail_d  = advance(tail_q, num_accept);
    count_d = count_q + COUNT_W'(num_accept) - COUNT_W'(leave);
    if (leave) begin
      valid_d[head_q] = 1'b0;
      head_d          = advance(head_q, 2'd1);
    end
    for (int k = 0; k < PF_DEGREE; k++) begin
      if (accept[k]) begin
        valid_d[slot_of[k]] = 1'b1;
      end
    end
    if (!enable_i) begin
      valid_d = '0;
      head_d  = '0;
      tail_d  = '0;
      count_d = '0;
    end
  end

  // Head wait, from zero in the first cycle a line is offered
  always_comb begin
    wait_d = wait_q + 1'b1;
    if (leave || !pop_valid_o) begin
      wait_d = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      tail_q  <= '0;
      count_q <= '0;
      wait_q  <= '0;
    end else begin
      valid_q <= valid_d;
      head_q  <= head_d;
      tail_q  <= tail_d;
      count_q <= count_d;
      wait_q  <= wait_d;
    end
  end

  assign head_waited_o = (count_q > COUNT_W'(1)) ||
      ((count_q != '0) && (wait_q >= PF_WAIT_W'(PF_FORCE_WAIT)));
  assign stale_o = stale;

  // Lines
  always_ff @(posedge clk_i) begin
    for (int k = 0; k < PF_DEGREE; k++) begin
      if (accept[k]) begin
        line_q[slot_of[k]] <= push_i.line[k];
      end
    end
  end

  assign pop_valid_o = enable_i && (count_q != '0);
  assign pop_line_o  = line_q[head_q];

  // Queue invariants
  logic [COUNT_W-1:0] occupied;
  logic               repeated_line;

  always_comb begin
    occupied      = '0;
    repeated_line = 1'b0;
    for (int slot = 0; slot < ENTRIES; slot++) begin
      occupied = occupied + COUNT_W'(valid_q[slot]);
      for (int other = slot + 1; other < ENTRIES; other++) begin
        if (valid_q[slot] && valid_q[other] && (line_q[slot] == line_q[other])) begin
          repeated_line = 1'b1;
        end
      end
    end
  end

  `MDL_ASSERT(count_in_range, count_q <= FULL)
  `MDL_ASSERT(wait_only_with_head, (count_q == '0) |-> (wait_q == '0))
  `MDL_ASSERT(stale_not_taken, stale |-> !pop)
  `MDL_ASSERT(count_matches_slots, occupied == count_q)
  `MDL_ASSERT(head_held, (count_q != '0) |-> valid_q[head_q])
  `MDL_ASSERT(tail_free, (count_q != FULL) |-> !valid_q[tail_q])
  `MDL_ASSERT(no_repeated_line, !repeated_line)
  `MDL_ASSERT(drop_only_when_full, (num_drop != '0) |-> (count_q + COUNT_W'(num_accept) == FULL))
  `MDL_ASSERT(pop_held,
              (pop_valid_o && !pop_ready_i && !stale) |=> (!enable_i || (pop_valid_o && $stable
              (pop_line_o))))
  if (2 ** PTR_W != ENTRIES) begin : g_pointer_range
    `MDL_ASSERT(pointers_in_range, (head_q < PTR_W'(ENTRIES)) && (tail_q < PTR_W'(ENTRIES)))
  end

endmodule
