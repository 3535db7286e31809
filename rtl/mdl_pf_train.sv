// IP-stride training. The loads of the three lanes enter an eight-entry
// training queue in port order, and the stride table is read for the load that
// will be at the head in the next cycle. The delta engine takes the same loads
// from the queue. In the cycle after it leaves the head
// we update its entry and work out the lines of a trigger, up to the
// programmed distance ahead, and in the cycle after that we write the entry
// back and register the lines for the prefetch queue. A read misses the three
// writes made since, which are taken from the write pipeline instead.
module mdl_pf_train
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
(
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  enable_i,
    input logic                  stride_enable_i,
    input logic [PF_AHEAD_W-1:0] distance_i,

    input pf_train_t [NUM_LD_PORTS-1:0] train_i,

    // The queue's next and leaving loads, for the delta engine
    output pf_train_t next_o,
    output pf_train_t head_o,

    // Trigger of the stride update, for the selection with both engines on
    output logic stride_trigger_o,

    output pf_push_t push_o,
    output logic [1:0] drop_o
);

  `include "mdl_assert.svh"

  localparam int unsigned TARGET_W = PAGE_OFF_W + 3;
  localparam int unsigned TQ_PTR_W = $clog2(PF_TRAIN_ENTRIES);
  localparam int unsigned TQ_COUNT_W = $clog2(PF_TRAIN_ENTRIES + 1);
  localparam logic [TQ_COUNT_W-1:0] TQ_FULL = TQ_COUNT_W'(PF_TRAIN_ENTRIES);
  localparam logic signed [TARGET_W-1:0] LINE_BYTES = TARGET_W'(1 << LINE_OFF_W);

  typedef logic signed [TARGET_W-1:0] target_t;

  typedef struct packed {
    logic      valid;
    pf_index_t index;
    pf_tag_t   tag;
    paddr_t    paddr;
  } lookup_t;

  typedef struct packed {
    logic      valid;
    pf_index_t index;
    pf_entry_t entry;
    pf_push_t  push;
  } update_t;

  typedef struct packed {
    logic      valid;
    pf_index_t index;
    pf_entry_t entry;
  } written_t;

  // ---------------------------------------------------------------------------
  // Training queue
  // ---------------------------------------------------------------------------

  lookup_t [PF_TRAIN_ENTRIES-1:0] tq_entry_q;
  logic    [        TQ_PTR_W-1:0] tq_head_q;
  logic    [        TQ_PTR_W-1:0] tq_tail_q;
  logic    [      TQ_COUNT_W-1:0] tq_count_q;
  logic    [      TQ_COUNT_W-1:0] tq_count_d;
  logic    [    NUM_LD_PORTS-1:0] tq_take;
  logic    [        TQ_PTR_W-1:0] tq_slot     [NUM_LD_PORTS];
  logic    [                 1:0] tq_num_take;
  logic    [                 1:0] tq_num_drop;
  logic                           tq_pop;
  lookup_t                        head;

  // The free count is taken from the start of the cycle, so the pop of this
  // cycle makes no room and the push side does not wait on the table
  always_comb begin
    tq_num_take = '0;
    tq_num_drop = '0;
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      tq_slot[lane] = tq_tail_q + TQ_PTR_W'(tq_num_take);
      tq_take[lane] = 1'b0;
      if (enable_i && train_i[lane].valid) begin
        if (tq_count_q + TQ_COUNT_W'(tq_num_take) < TQ_FULL) begin
          tq_take[lane] = 1'b1;
          tq_num_take   = tq_num_take + 1'b1;
        end else begin
          tq_num_drop = tq_num_drop + 1'b1;
        end
      end
    end
  end

  assign tq_pop     = enable_i && (tq_count_q != '0);
  assign tq_count_d = enable_i ? tq_count_q + TQ_COUNT_W'(tq_num_take) - TQ_COUNT_W'(tq_pop) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tq_head_q  <= '0;
      tq_tail_q  <= '0;
      tq_count_q <= '0;
    end else if (!enable_i) begin
      tq_head_q  <= '0;
      tq_tail_q  <= '0;
      tq_count_q <= '0;
    end else begin
      tq_head_q  <= tq_head_q + TQ_PTR_W'(tq_pop);
      tq_tail_q  <= tq_tail_q + TQ_PTR_W'(tq_num_take);
      tq_count_q <= tq_count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      if (tq_take[lane]) begin
        tq_entry_q[tq_slot[lane]] <= lookup_t'{
            valid: 1'b1,
            index: pf_index_of(train_i[lane].pc),
            tag: pf_tag_of(train_i[lane].pc),
            paddr: train_i[lane].paddr
        };
      end
    end
  end

  always_comb begin
    head       = tq_entry_q[tq_head_q];
    head.valid = tq_pop;
  end

  assign drop_o = tq_num_drop;

  // The index and tag hold every PC bit above bit 0, which no engine uses
  function automatic logic [PC_W-1:0] pc_of(pf_index_t index, pf_tag_t tag);
    return {tag, index ^ PF_INDEX_W'(tag), 1'b0};
  endfunction

  // ---------------------------------------------------------------------------
  // Stride table
  // ---------------------------------------------------------------------------

  lookup_t                          lookup_q;
  update_t                          write_d;
  update_t                          write_q;
  written_t                         last_write_q;
  written_t                         older_write_q;
  pf_push_t                         push_d;
  pf_push_t                         push_q;
  pf_entry_t                        table_rdata;
  pf_entry_t                        table_rdata_q;
  logic      [PF_TABLE_ENTRIES-1:0] table_valid_q;
  logic      [PF_TABLE_ENTRIES-1:0] table_valid_d;

  // Read ahead. The macro is read in the cycle before a load reaches the head
  // of the training queue and its data are registered, so the update in the
  // lookup cycle starts from flops and not from the macros' output mux.
  localparam int unsigned GROUP_W = 5;
  localparam int unsigned GROUP_BITS = 1 << GROUP_W;

  logic                       next_read;
  pf_index_t                  next_index;
  pf_train_t                  next_load;
  pf_index_t                  read_index_q;
  logic      [GROUP_BITS-1:0] valid_group_d;
  logic      [GROUP_BITS-1:0] valid_group_q;

  always_comb begin
    next_read       = 1'b0;
    next_index      = tq_entry_q[tq_head_q+TQ_PTR_W'(1)].index;
    next_load.pc    = pc_of(next_index, tq_entry_q[tq_head_q+TQ_PTR_W'(1)].tag);
    next_load.paddr = tq_entry_q[tq_head_q+TQ_PTR_W'(1)].paddr;
    if (tq_count_q > TQ_COUNT_W'(1)) begin
      next_read = enable_i;
    end else begin
      for (int lane = NUM_LD_PORTS - 1; lane >= 0; lane--) begin
        if (tq_take[lane]) begin
          next_read       = 1'b1;
          next_index      = pf_index_of(train_i[lane].pc);
          next_load.pc    = {train_i[lane].pc[PC_W-1:1], 1'b0};
          next_load.paddr = train_i[lane].paddr;
        end
      end
    end
    next_load.valid = next_read;
  end

  assign next_o = next_load;

  always_comb begin
    head_o.valid = head.valid;
    head_o.pc    = pc_of(head.index, head.tag);
    head_o.paddr = head.paddr;
  end

  mdl_ram_2p #(
      .DEPTH(PF_TABLE_ENTRIES),
      .WIDTH(PF_ENTRY_W)
  ) u_table (
      .clk_i  (clk_i),
      .ren_i  (next_read),
      .raddr_i(next_index),
      .rdata_o(table_rdata),
      .wen_i  (write_q.valid),
      .waddr_i(write_q.index),
      .wdata_i(write_q.entry)
  );

  always_ff @(posedge clk_i) begin
    if (head.valid) begin
      table_rdata_q <= table_rdata;
    end
  end

  // The macros are not cleared at reset, so a flop per entry says whether it
  // has been written since reset or since the stride engine was last turned on
  always_comb begin
    table_valid_d = table_valid_q;
    if (write_q.valid) begin
      table_valid_d[write_q.index] = 1'b1;
    end
    if (!stride_enable_i) begin
      table_valid_d = '0;
    end
  end

  // Entry bypass. A read made two cycles before the lookup misses the three
  // writes made since, which are taken from the write pipeline instead. The
  // valid flops are read in two steps, a group of 32 with the macro and the
  // bit in the next cycle, to keep the 1,024-way pick out of one cycle. The
  // training queue may run on while the stride engine is off, so every step
  // of the read is cleared with its enable.
  logic      bypass_write_d;
  logic      bypass_write_q;
  logic      bypass_last_write_d;
  logic      bypass_last_write_q;
  logic      bypass_older_write_d;
  logic      bypass_older_write_q;
  logic      stored_valid_q;
  logic      entry_valid;
  pf_entry_t entry;

  assign valid_group_d = stride_enable_i ?
      table_valid_q[next_index[PF_INDEX_W-1:GROUP_W]*GROUP_BITS+:GROUP_BITS] : '0;

  assign bypass_write_d = stride_enable_i && lookup_q.valid && (lookup_q.index == head.index);
  assign bypass_last_write_d = stride_enable_i && write_q.valid && (write_q.index == head.index);
  assign bypass_older_write_d = stride_enable_i && last_write_q.valid &&
      (last_write_q.index == head.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q         <= '0;
      valid_group_q        <= '0;
      bypass_write_q       <= 1'b0;
      bypass_last_write_q  <= 1'b0;
      bypass_older_write_q <= 1'b0;
      stored_valid_q       <= 1'b0;
    end else begin
      read_index_q <= next_index;
      valid_group_q <= valid_group_d;
      bypass_write_q <= bypass_write_d;
      bypass_last_write_q <= bypass_last_write_d;
      bypass_older_write_q <= bypass_older_write_d;
      stored_valid_q <= stride_enable_i && valid_group_q[read_index_q[GROUP_W-1:0]];
    end
  end

  assign entry_valid = bypass_write_q || bypass_last_write_q || bypass_older_write_q ||
      stored_valid_q;

  always_comb begin
    if (bypass_write_q) begin
      entry = write_q.entry;
    end else if (bypass_last_write_q) begin
      entry = last_write_q.entry;
    end else if (bypass_older_write_q) begin
      entry = older_write_q.entry;
    end else begin
      entry = table_rdata_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  localparam int unsigned MULTIPLES = 4;

  pf_offset_t                 offset;
  pf_last_t                   address;
  pf_delta_t                  delta;
  pf_delta_t                  back;
  pf_stride_t                 stride;
  pf_delta_t  [MULTIPLES-1:0] multiple;
  logic       [MULTIPLES-1:0] ahead_by;
  pf_delta_t                  window;
  logic                       stride_fits;
  logic                       behind;
  logic                       entry_hit;
  logic                       match;
  logic                       late_load;
  pf_conf_t                   conf_up;
  logic                       trigger;

  // Loads of one PC reach the table out of order when their ports stall
  // unevenly. A load up to four strides ahead of the last one still follows
  // the stride, and one up to 32 strides behind is left out.
  assign offset      = lookup_q.paddr[PAGE_OFF_W-1:0];
  assign address     = lookup_q.paddr[PF_LAST_W-1:0];
  assign delta       = pf_delta_t'(address - entry.last);
  assign back        = pf_delta_t'(entry.last - address);
  assign stride      = entry.stride;
  assign multiple[0] = PF_LAST_W'(stride);
  assign multiple[1] = PF_LAST_W'(stride) <<< 1;
  assign multiple[2] = PF_LAST_W'(stride) + (PF_LAST_W'(stride) <<< 1);
  assign multiple[3] = PF_LAST_W'(stride) <<< 2;

  for (genvar k = 0; k < MULTIPLES; k++) begin : g_multiple
    assign ahead_by[k] = (delta == multiple[k]);
  end

  // The window saturates at the largest distance the delta can hold
  always_comb begin
    if (stride[PF_STRIDE_W-1] == stride[PF_STRIDE_W-2]) begin
      window = PF_LAST_W'(stride) <<< 5;
    end else if (stride[PF_STRIDE_W-1]) begin
      window = {1'b1, {(PF_LAST_W - 1) {1'b0}}};
    end else begin
      window = {1'b0, {(PF_LAST_W - 1) {1'b1}}};
    end
  end

  assign behind = stride[PF_STRIDE_W-1] ? ((back < 0) && (back >= window)) :
      ((back > 0) && (back <= window));
  assign stride_fits = (delta[PF_LAST_W-1:PF_STRIDE_W-1] == '0)
      || (delta[PF_LAST_W-1:PF_STRIDE_W-1] == '1);

  assign entry_hit = entry_valid && (entry.tag == lookup_q.tag);
  assign match = entry_hit && (delta != '0) && (ahead_by != '0);
  assign late_load = entry_hit && (delta != '0) && (ahead_by == '0) && behind;
  assign conf_up = (entry.conf == PF_CONF_MAX) ? entry.conf : entry.conf + 1'b1;
  assign trigger = match && (conf_up >= PF_CONF_TRIGGER);

  // Step and run base. A stride under a line steps one line, so every
  // candidate is a line other than the trigger's.
  logic                                 stride_small;
  target_t                              step;
  target_t                              step_twice;
  logic                                 crossed;
  logic      [PF_LAST_W-LINE_OFF_W-1:0] lines_moved;
  pf_ahead_t                            base_ahead;

  assign stride_small = (stride[PF_STRIDE_W-1:LINE_OFF_W] == '0)
      || (stride[PF_STRIDE_W-1:LINE_OFF_W] == '1);

  always_comb begin
    if (!stride_small) begin
      step = {{(TARGET_W - PF_STRIDE_W) {stride[PF_STRIDE_W-1]}}, stride};
    end else if (stride[PF_STRIDE_W-1]) begin
      step = -LINE_BYTES;
    end else begin
      step = LINE_BYTES;
    end
  end

  assign step_twice = step <<< 1;

  // A large stride moves the run by its multiple, a small one by the lines
  // it crossed
  assign crossed = (address[PF_LAST_W-1:PAGE_OFF_W] != entry.last[PF_LAST_W-1:PAGE_OFF_W]);
  assign lines_moved = stride[PF_STRIDE_W-1] ?
      entry.last[PF_LAST_W-1:LINE_OFF_W] - address[PF_LAST_W-1:LINE_OFF_W] :
      address[PF_LAST_W-1:LINE_OFF_W] - entry.last[PF_LAST_W-1:LINE_OFF_W];

  // Candidates from both starts are formed while the compares settle
  target_t                 front_start;
  target_t                 own_start;
  target_t [PF_DEGREE-1:0] from_front;
  target_t [PF_DEGREE-1:0] from_own;
  logic    [PF_DEGREE-1:0] front_in_page;
  logic    [PF_DEGREE-1:0] own_in_page;

  assign front_start   = target_t'({3'b000, entry.front});
  assign own_start     = target_t'({3'b000, offset});
  assign from_front[0] = front_start + step;
  assign from_front[1] = front_start + step_twice;
  assign from_front[2] = front_start + step + step_twice;
  assign from_own[0]   = own_start + step;
  assign from_own[1]   = own_start + step_twice;
  assign from_own[2]   = own_start + step + step_twice;

  for (genvar k = 0; k < PF_DEGREE; k++) begin : g_in_page
    assign front_in_page[k] = (from_front[k][TARGET_W-1:PAGE_OFF_W] == '0);
    assign own_in_page[k]   = (from_own[k][TARGET_W-1:PAGE_OFF_W] == '0);
  end

  // The run after each possible move, one to four steps for a large stride
  // and the lines moved for a small one, so that the stride compare only
  // selects. The loop from an entry to its next update stays in one cycle.
  localparam int unsigned MOVES = MULTIPLES + 1;
  localparam int unsigned SMALL_MOVE = MULTIPLES;

  logic       [MOVES-1:0][          2:0] move_steps;
  pf_ahead_t  [MOVES-1:0]                move_base;
  logic       [MOVES-1:0][PF_DEGREE-1:0] move_send;
  pf_ahead_t  [MOVES-1:0]                move_ahead;
  pf_offset_t [MOVES-1:0]                move_front;
  logic       [MOVES-1:0]                move_pick;

  always_comb begin
    for (int move = 0; move < MULTIPLES; move++) begin
      move_steps[move] = 3'(move + 1);
    end
    move_steps[SMALL_MOVE] = lines_moved[2:0];
  end

  for (genvar move = 0; move < MOVES; move++) begin : g_move
    always_comb begin
      logic [PF_AHEAD_W:0] run;
      logic                earlier;
      logic                in_page;
      if (crossed || (entry.ahead <= PF_AHEAD_W'(move_steps[move]))) begin
        move_base[move] = '0;
      end else begin
        move_base[move] = entry.ahead - PF_AHEAD_W'(move_steps[move]);
      end
      earlier          = 1'b1;
      move_ahead[move] = move_base[move];
      move_front[move] = (move_base[move] != '0) ? entry.front : offset;
      for (int k = 0; k < PF_DEGREE; k++) begin
        run                = {1'b0, move_base[move]} + (PF_AHEAD_W + 1)'(k + 1);
        in_page            = (move_base[move] != '0) ? front_in_page[k] : own_in_page[k];
        move_send[move][k] = earlier && in_page && (run <= {1'b0, distance_i});
        if (move_send[move][k]) begin
          move_ahead[move] = run[PF_AHEAD_W-1:0];
          move_front[move] = (move_base[move] != '0) ? from_front[k][PAGE_OFF_W-1:0] :
              from_own[k][PAGE_OFF_W-1:0];
        end
        earlier = move_send[move][k];
      end
    end
  end

  // The smallest matching multiple picks the move
  always_comb begin
    move_pick = '0;
    if (stride_small) begin
      move_pick[SMALL_MOVE] = 1'b1;
    end else if (ahead_by[0]) begin
      move_pick[0] = 1'b1;
    end else if (ahead_by[1]) begin
      move_pick[1] = 1'b1;
    end else if (ahead_by[2]) begin
      move_pick[2] = 1'b1;
    end else begin
      move_pick[3] = 1'b1;
    end
  end

  logic       [PF_DEGREE-1:0] send;
  pf_offset_t                 last_sent;
  pf_ahead_t                  ahead_after;
  target_t    [PF_DEGREE-1:0] target;

  always_comb begin
    send        = '0;
    last_sent   = '0;
    ahead_after = '0;
    base_ahead  = '0;
    for (int move = 0; move < MOVES; move++) begin
      if (move_pick[move]) begin
        send        = trigger ? move_send[move] : '0;
        last_sent   = move_front[move];
        ahead_after = move_ahead[move];
        base_ahead  = move_base[move];
      end
    end
    target = (base_ahead != '0) ? from_front : from_own;
  end

  always_comb begin
    write_d       = '0;
    write_d.valid = stride_enable_i && lookup_q.valid;
    write_d.index = lookup_q.index;
    write_d.entry = entry;

    if (!entry_hit) begin
      write_d.entry.tag    = lookup_q.tag;
      write_d.entry.last   = address;
      write_d.entry.stride = '0;
      write_d.entry.conf   = '0;
      write_d.entry.ahead  = '0;
      write_d.entry.front  = offset;
    end else if (match) begin
      write_d.entry.last = address;
      write_d.entry.conf = conf_up;
      if (trigger) begin
        write_d.entry.ahead = ahead_after;
        write_d.entry.front = last_sent;
      end else begin
        write_d.entry.ahead = '0;
      end
    end else if ((delta != '0) && !late_load) begin
      write_d.entry.last  = address;
      write_d.entry.ahead = '0;
      if (entry.conf != '0) begin
        // A stray access costs confidence before it replaces the stride
        write_d.entry.conf = entry.conf - 1'b1;
      end else if (stride_fits) begin
        write_d.entry.stride = delta[PF_STRIDE_W-1:0];
      end else begin
        write_d.entry.stride = '0;
      end
    end

    for (int k = 0; k < PF_DEGREE; k++) begin
      write_d.push.valid[k] = stride_enable_i && lookup_q.valid && send[k];
      write_d.push.line[k] = {
        lookup_q.paddr[PA_W-1:PAGE_OFF_W], target[k][PAGE_OFF_W-1:LINE_OFF_W]
      };
    end
  end

  // ---------------------------------------------------------------------------
  // Pipeline registers
  // ---------------------------------------------------------------------------

  assign stride_trigger_o = write_d.valid && trigger;

  always_comb begin
    push_d       = write_q.push;
    push_d.valid = stride_enable_i ? write_q.push.valid : '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q      <= '0;
      write_q       <= '0;
      last_write_q  <= '0;
      older_write_q <= '0;
      push_q        <= '0;
      table_valid_q <= '0;
    end else begin
      lookup_q <= head;
      write_q <= write_d;
      last_write_q <= written_t'{
          valid: stride_enable_i && write_q.valid,
          index: write_q.index,
          entry: write_q.entry
      };
      older_write_q <= written_t'{
          valid: stride_enable_i && last_write_q.valid,
          index: last_write_q.index,
          entry: last_write_q.entry
      };
      push_q <= push_d;
      table_valid_q <= table_valid_d;
    end
  end

  // The engine may be deselected in the cycle the lines go out
  always_comb begin
    push_o       = push_q;
    push_o.valid = stride_enable_i ? push_q.valid : '0;
  end

  // Queue, bypass and push invariants
  `MDL_ASSERT(train_count_in_range, tq_count_q <= TQ_FULL)
  `MDL_ASSERT(train_drop_only_when_full,
              (tq_num_drop != '0) |-> (tq_count_q + TQ_COUNT_W'(tq_num_take) == TQ_FULL))
  `MDL_ASSERT(train_queue_order, (tq_tail_q - tq_head_q) == TQ_PTR_W'(tq_count_q))
  `MDL_ASSERT(read_ahead_matches_head, head.valid |-> (read_index_q == head.index))
  // A deselected stride engine takes no bypass, and its lookup finds no entry
  `MDL_ASSERT(
      read_write_race_bypassed,
      (head.valid && write_q.valid && (head.index == write_q.index)) |=> (!lookup_q.valid || ($past(stride_enable_i) ? bypass_last_write_q : !entry_valid)))
  `MDL_ASSERT(
      bypass_older_write_matches,
      lookup_q.valid |-> (bypass_older_write_q == (older_write_q.valid && (older_write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      bypass_write_matches,
      lookup_q.valid |-> (bypass_write_q == (write_q.valid && (write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      bypass_last_write_matches,
      lookup_q.valid |-> (bypass_last_write_q == (last_write_q.valid && (last_write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      macro_read_known,
      (lookup_q.valid && entry_valid && !bypass_write_q && !bypass_last_write_q && !bypass_older_write_q) |-> !$isunknown
      (table_rdata_q))
  `MDL_ASSERT(push_nearest_first,
              (!push_q.valid[2] || push_q.valid[1]) && (!push_q.valid[1] || push_q.valid[0]))
  `MDL_ASSERT(
      push_lines_distinct,
      (!push_q.valid[1] || (push_q.line[1] != push_q.line[0])) && (!push_q.valid[2] || ((push_q.line[2] != push_q.line[1]) && (push_q.line[2] != push_q.line[0]))))
  `MDL_ASSERT(trigger_confident, trigger |-> (conf_up >= PF_CONF_TRIGGER) && (entry.stride != '0))
  `MDL_ASSERT(small_stride_moves_few_lines,
              (match && stride_small && !crossed) |-> (lines_moved <= (PF_LAST_W - LINE_OFF_W)'(4)))
  `MDL_ASSERT(
      ahead_within_distance,
      (write_d.valid && trigger) |-> (write_d.entry.ahead <= distance_i) || (write_d.entry.ahead == base_ahead))
  `MDL_ASSERT(next_becomes_head, head.valid |-> $past(next_read))
  `MDL_ASSERT(stride_off_quiet, !stride_enable_i |-> !stride_trigger_o && (push_o.valid == '0))
  `MDL_ASSERT_KNOWN(push_valid_known, push_q.valid)
  `MDL_ASSERT_KNOWN(train_count_known, tq_count_q)

endmodule
