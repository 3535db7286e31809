// Delta prefetcher. Each load PC has an entry with its last line and its six
// newest line deltas, and an entry whose newest pair of deltas also stands one
// to four places earlier is locked on that period. A load that follows the
// locked pattern, or skips one or two of its steps, is a trigger and carries
// the run up to three steps further along the pattern inside its own page. We
// update an entry in the cycle after its load leaves the training queue, write
// it back in the next, and offer the lines a cycle later.
module mdl_pf_delta
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
#(
    parameter int unsigned ENTRIES = PF_DELTA_ENTRIES_DEF
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                  enable_i,
    input logic [PF_AHEAD_W-1:0] distance_i,

    input pf_train_t next_i,
    input pf_train_t head_i,

    input  logic stride_trigger_i,
    output logic trigger_o,

    output pf_push_t push_o
);

  `include "mdl_assert.svh"

  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned TARGET_W = PF_PAGE_LINE_W + 3;
  localparam int unsigned SKIPS = 3;
  localparam int unsigned PAGE_W = PA_W - PAGE_OFF_W;
  localparam int unsigned RUN_W = PF_AHEAD_W + 1;

  typedef logic [INDEX_W-1:0] index_t;
  typedef logic signed [TARGET_W-1:0] target_t;
  typedef logic signed [PF_LINE_W-1:0] line_delta_t;

  typedef struct packed {
    logic          valid;
    index_t        index;
    pf_delta_tag_t tag;
    paddr_t        paddr;
  } lookup_t;

  typedef struct packed {
    logic            valid;
    index_t          index;
    pf_delta_entry_t entry;
  } written_t;

  typedef struct packed {
    logic                          valid;
    logic [PF_DEGREE-1:0]          reached;
    pf_page_line_t [PF_DEGREE-1:0] target;
    pf_page_line_t                 own;
    logic [PAGE_W-1:0]             page;
  } run_t;

  if ((ENTRIES < PF_DELTA_ENTRIES_MIN) || (ENTRIES > PF_DELTA_ENTRIES_MAX) ||
      ((ENTRIES & (ENTRIES - 1)) != 0)) begin : g_bad_entries
    $error("mdl_pf_delta: ENTRIES must be 64, 128 or 256");
  end

  // Index and tag. Only PC bits 15:1 are used.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic index_t index_of(logic [PC_W-1:0] pc);
    logic [PC_W-1:0] high;
    high = PC_W'(pc[PC_W-1:INDEX_W+1]);
    return pc[INDEX_W:1] ^ high[INDEX_W-1:0];
  endfunction

  function automatic pf_delta_tag_t tag_of(logic [PC_W-1:0] pc);
    return pf_delta_tag_t'(pc[PC_W-1:INDEX_W+1]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Places in the pattern, counted modulo the period
  function automatic pf_phase_t phase_up(pf_phase_t phase, pf_period_t length);
    return (PF_PERIOD_W'(phase) + 1'b1 >= length) ? '0 : phase + 1'b1;
  endfunction

  function automatic pf_phase_t phase_down(pf_phase_t phase, pf_period_t length);
    return (phase == '0) ? PF_PHASE_W'(length - 1'b1) : phase - 1'b1;
  endfunction

  // The step at a place of the pattern. Place 1 is the step after the entry's
  // last line, and place 0 is the newest delta.
  function automatic pf_step_t step_at(pf_history_t [PF_HISTORY-1:0] history, pf_period_t length,
                                       pf_phase_t place);
    logic [1:0] position;
    position = (place == '0) ? 2'd0 : 2'(length - PF_PERIOD_W'(place));
    return history[position].step;
  endfunction

  function automatic line_delta_t widen(pf_step_t step);
    return line_delta_t'(step);
  endfunction

  function automatic target_t to_target(pf_step_t step);
    return target_t'(step);
  endfunction

  // ---------------------------------------------------------------------------
  // Table and read ahead
  // ---------------------------------------------------------------------------

  lookup_t                       head;
  lookup_t                       lookup_q;
  written_t                      write_d;
  written_t                      write_q;
  written_t                      last_write_q;
  written_t                      older_write_q;
  run_t                          run_d;
  run_t                          run_q;
  pf_push_t                      push_d;
  pf_push_t                      push_q;
  pf_delta_entry_t               table_rdata;
  pf_delta_entry_t               table_rdata_q;
  logic            [ENTRIES-1:0] table_valid_q;
  logic            [ENTRIES-1:0] table_valid_d;
  index_t                        next_index;
  index_t                        read_index_q;

  assign next_index = index_of(next_i.pc);

  // The macro is read for the load that will be at the head of the training
  // queue in the next cycle, so the update starts from flops
  mdl_ram_2p #(
      .DEPTH(ENTRIES),
      .WIDTH(PF_DELTA_ENTRY_W)
  ) u_table (
      .clk_i  (clk_i),
      .ren_i  (next_i.valid),
      .raddr_i(next_index),
      .rdata_o(table_rdata),
      .wen_i  (write_q.valid),
      .waddr_i(write_q.index),
      .wdata_i(write_q.entry)
  );

  always_comb begin
    head.valid = head_i.valid;
    head.index = index_of(head_i.pc);
    head.tag   = tag_of(head_i.pc);
    head.paddr = head_i.paddr;
  end

  always_ff @(posedge clk_i) begin
    if (head_i.valid) begin
      table_rdata_q <= table_rdata;
    end
  end

  // Valid bits
  always_comb begin
    table_valid_d = table_valid_q;
    if (write_q.valid) begin
      table_valid_d[write_q.index] = 1'b1;
    end
    if (!enable_i) begin
      table_valid_d = '0;
    end
  end

  // Entry bypass. The read made before the head cycle misses the writes of the
  // three updates since, which come from the write pipeline instead. Every
  // flag is cleared with the enable, because the table is invalid from then on.
  logic            bypass_write_d;
  logic            bypass_write_q;
  logic            bypass_last_write_d;
  logic            bypass_last_write_q;
  logic            bypass_older_write_d;
  logic            bypass_older_write_q;
  logic            stored_valid_d;
  logic            stored_valid_q;
  logic            entry_valid;
  pf_delta_entry_t entry;

  assign bypass_write_d = enable_i && lookup_q.valid && (lookup_q.index == head.index);
  assign bypass_last_write_d = enable_i && write_q.valid && (write_q.index == head.index);
  assign bypass_older_write_d = enable_i && last_write_q.valid && (last_write_q.index == head.index);
  assign stored_valid_d = enable_i && table_valid_q[head.index];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q         <= '0;
      bypass_write_q       <= 1'b0;
      bypass_last_write_q  <= 1'b0;
      bypass_older_write_q <= 1'b0;
      stored_valid_q       <= 1'b0;
    end else begin
      if (next_i.valid) begin
        read_index_q <= next_index;
      end
      bypass_write_q       <= bypass_write_d;
      bypass_last_write_q  <= bypass_last_write_d;
      bypass_older_write_q <= bypass_older_write_d;
      stored_valid_q       <= stored_valid_d;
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
  // Pattern compares
  // ---------------------------------------------------------------------------

  pf_line_t                        line;
  pf_page_line_t                   own_line;
  line_delta_t                     delta;
  pf_step_t                        delta_step;
  logic                            delta_fits;
  pf_period_t                      period;
  logic                            locked;
  logic                            entry_hit;
  logic                            crossed;
  pf_step_t      [   PF_HISTORY:1] pattern;
  line_delta_t   [        SKIPS:1] skip_sum;
  line_delta_t   [   PF_HISTORY:1] passed_sum;
  logic          [   PF_HISTORY:1] passed_by;
  logic          [PF_PERIOD_MAX:1] period_found;
  pf_period_t                      new_period;

  assign line = lookup_q.paddr[PF_LAST_W-1:LINE_OFF_W];
  assign own_line = lookup_q.paddr[PAGE_OFF_W-1:LINE_OFF_W];
  assign delta = line_delta_t'(line - entry.last);
  assign delta_step = delta[PF_STEP_W-1:0];
  assign delta_fits = (delta[PF_LINE_W-1:PF_STEP_W-1] == '0) || (delta[PF_LINE_W-1:PF_STEP_W-1] == '1);
  assign period = entry.period;
  assign locked = (period != PF_PERIOD_NONE);
  assign entry_hit = entry_valid && (entry.tag == lookup_q.tag);
  assign crossed    = (lookup_q.paddr[PF_LAST_W-1:PAGE_OFF_W] != entry.last[PF_LINE_W-1:PF_PAGE_LINE_W]);

  // The steps after last, s1 to s6, repeat with the period
  always_comb begin
    pf_phase_t place;
    place = '0;
    for (int k = 1; k <= PF_HISTORY; k++) begin
      place      = phase_up(place, period);
      pattern[k] = step_at(entry.history, period, place);
    end
  end

  assign skip_sum[1] = widen(pattern[1]);
  assign skip_sum[2] = skip_sum[1] + widen(pattern[2]);
  assign skip_sum[3] = skip_sum[2] + widen(pattern[3]);

  // Lines the pattern passed, as distances back from last
  always_comb begin
    line_delta_t sum;
    sum = '0;
    for (int place = 1; place <= PF_HISTORY; place++) begin
      sum               = sum + widen(entry.history[place-1].step);
      passed_sum[place] = sum;
      passed_by[place]  = entry.history[place-1].valid && (delta + passed_sum[place] == '0);
    end
  end

  // Periods of the history with the delta shifted in
  always_comb begin
    new_period = PF_PERIOD_NONE;
    for (int p = PF_PERIOD_MAX; p >= 1; p--) begin
      period_found[p] = entry.history[p].valid && (entry.history[p].step == entry.history[0].step) &&
          (entry.history[p-1].step == delta_step);
      if (period_found[p]) begin
        new_period = PF_PERIOD_W'(p);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  logic moved;
  logic on_pattern;
  logic skip_two;
  logic skip_three;
  logic rule_on;
  logic rule_skip;
  logic rule_passed;
  logic rule_new;
  logic new_locked;
  logic trigger;

  assign moved = entry_hit && (delta != '0);
  assign on_pattern = locked && (delta == skip_sum[1]);
  assign skip_two = locked && (period >= PF_PERIOD_W'(2)) && (delta == skip_sum[2]);
  assign skip_three = locked && (period >= PF_PERIOD_W'(2)) && (delta == skip_sum[3]);
  assign rule_on = moved && on_pattern;
  assign rule_skip = moved && !on_pattern && (skip_two || skip_three);
  assign rule_passed = moved && !on_pattern && !skip_two && !skip_three && locked && (passed_by != '0);
  assign rule_new = moved && !on_pattern && !skip_two && !skip_three && !rule_passed;
  assign new_locked = delta_fits && (new_period != PF_PERIOD_NONE);
  assign trigger = rule_on || rule_skip || (rule_new && new_locked);

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------

  // Every way a trigger can go is worked out from the entry while the compares
  // settle, and the rule only picks one. Moves 1 to 3 are rules 3 and 4 with
  // r steps, moves 4 to 7 a new lock on period 1 to 4.
  localparam int unsigned MOVES = SKIPS + PF_PERIOD_MAX;

  target_t [PF_DEGREE:1] from_front;
  logic    [PF_DEGREE:1] front_in_page;

  always_comb begin
    target_t   sum;
    pf_phase_t place;
    sum   = target_t'({1'b0, entry.front});
    place = entry.phase;
    for (int k = 1; k <= PF_DEGREE; k++) begin
      place            = phase_up(place, period);
      sum              = sum + to_target(step_at(entry.history, period, place));
      from_front[k]    = sum;
      front_in_page[k] = (sum[TARGET_W-1:PF_PAGE_LINE_W] == '0);
    end
  end

  // Candidates from the load's own line, for r steps moved and for a new
  // lock on period p. The history with the delta shifted in has the delta at
  // place 0 and h(j-1) at place j.
  function automatic pf_step_t new_step(pf_history_t [PF_HISTORY-1:0] history, pf_step_t step,
                                        int p, int k);
    int place;
    place = p - k;
    for (int turn = 0; turn < PF_DEGREE; turn++) begin
      if (place < 0) begin
        place = place + p;
      end
    end
    return (place == 0) ? step : history[place-1].step;
  endfunction

  target_t [MOVES:1][PF_DEGREE:1] from_own;

  always_comb begin
    target_t sum;
    for (int r = 1; r <= SKIPS; r++) begin
      sum = target_t'({1'b0, own_line});
      for (int k = 1; k <= PF_DEGREE; k++) begin
        sum            = sum + to_target(pattern[r+k]);
        from_own[r][k] = sum;
      end
    end
    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      sum = target_t'({1'b0, own_line});
      for (int k = 1; k <= PF_DEGREE; k++) begin
        sum                  = sum + to_target(new_step(entry.history, delta_step, p, k));
        from_own[SKIPS+p][k] = sum;
      end
    end
  end

  logic          [MOVES:1]              keep_run;
  pf_period_t    [MOVES:1]              move_period;
  pf_ahead_t     [MOVES:1]              move_base;
  target_t       [MOVES:1][PF_DEGREE:1] move_target;
  logic          [MOVES:1][PF_DEGREE:1] move_reached;
  pf_ahead_t     [MOVES:1]              move_ahead;
  pf_page_line_t [MOVES:1]              move_front;
  pf_phase_t     [MOVES:1]              move_phase;

  for (genvar move = 1; move <= MOVES; move++) begin : g_move
    // A run is kept when the load moved fewer steps than the run was ahead
    if (move <= SKIPS) begin : g_skip
      assign move_period[move] = period;
      assign keep_run[move]    = !crossed && (entry.ahead > PF_AHEAD_W'(move));
      assign move_base[move]   = keep_run[move] ? entry.ahead - PF_AHEAD_W'(move) : '0;
    end else begin : g_lock
      assign move_period[move] = PF_PERIOD_W'(move - SKIPS);
      assign keep_run[move]    = 1'b0;
      assign move_base[move]   = '0;
    end

    always_comb begin
      pf_phase_t             phase;
      logic                  earlier;
      logic                  in_page;
      logic      [RUN_W-1:0] run;

      phase = '0;
      if (keep_run[move]) begin
        phase = entry.phase;
        for (int r = 0; r < move; r++) begin
          phase = phase_down(phase, move_period[move]);
        end
      end

      // Reach, nearest first
      earlier          = 1'b1;
      move_ahead[move] = move_base[move];
      move_front[move] = keep_run[move] ? entry.front : own_line;
      for (int k = 1; k <= PF_DEGREE; k++) begin
        move_target[move][k] = keep_run[move] ? from_front[k] : from_own[move][k];
        run = {1'b0, move_base[move]} + RUN_W'(k);
        in_page = keep_run[move] ? front_in_page[k] :
            (from_own[move][k][TARGET_W-1:PF_PAGE_LINE_W] == '0);
        move_reached[move][k] = earlier && in_page && (run <= {1'b0, distance_i});
        if (move_reached[move][k]) begin
          move_ahead[move] = run[PF_AHEAD_W-1:0];
          move_front[move] = move_target[move][k][PF_PAGE_LINE_W-1:0];
          phase            = phase_up(phase, move_period[move]);
        end
        earlier = move_reached[move][k];
      end
      move_phase[move] = phase;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry update
  // ---------------------------------------------------------------------------

  logic [MOVES:1] move_pick;
  logic [SKIPS:1] skip_pick;

  always_comb begin
    skip_pick = '0;
    if (rule_on) begin
      skip_pick[1] = 1'b1;
    end else if (skip_two) begin
      skip_pick[2] = 1'b1;
    end else begin
      skip_pick[3] = 1'b1;
    end
    move_pick = '0;
    if (rule_on || rule_skip) begin
      move_pick[SKIPS:1] = skip_pick;
    end else begin
      for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
        move_pick[SKIPS+p] = (new_period == PF_PERIOD_W'(p));
      end
    end
  end

  logic          [PF_DEGREE:1] reached;
  pf_page_line_t [PF_DEGREE:1] target;
  pf_ahead_t                   ahead_after;
  pf_page_line_t               front_after;
  pf_phase_t                   phase_after;

  always_comb begin
    reached     = '0;
    target      = '0;
    ahead_after = '0;
    front_after = own_line;
    phase_after = '0;
    for (int move = 1; move <= MOVES; move++) begin
      if (move_pick[move]) begin
        reached     = move_reached[move];
        ahead_after = move_ahead[move];
        front_after = move_front[move];
        phase_after = move_phase[move];
        for (int k = 1; k <= PF_DEGREE; k++) begin
          target[k] = move_target[move][k][PF_PAGE_LINE_W-1:0];
        end
      end
    end
  end

  // Skipped steps are shifted in as if their loads had been seen
  pf_history_t [       SKIPS:1][PF_HISTORY-1:0] skipped_history;
  pf_history_t [PF_HISTORY-1:0]                 shifted_history;

  always_comb begin
    for (int r = 1; r <= SKIPS; r++) begin
      for (int place = 0; place < PF_HISTORY; place++) begin
        if (place < r) begin
          skipped_history[r][place] = pf_history_t'{valid: 1'b1, step: pattern[r-place]};
        end else begin
          skipped_history[r][place] = entry.history[place-r];
        end
      end
    end
    shifted_history[0] = pf_history_t'{valid: 1'b1, step: delta_step};
    for (int place = 1; place < PF_HISTORY; place++) begin
      shifted_history[place] = entry.history[place-1];
    end
  end

  always_comb begin
    write_d       = '0;
    write_d.valid = enable_i && lookup_q.valid;
    write_d.index = lookup_q.index;
    write_d.entry = entry;

    if (!entry_hit) begin
      write_d.entry       = '0;
      write_d.entry.tag   = lookup_q.tag;
      write_d.entry.last  = line;
      write_d.entry.front = own_line;
    end else if (rule_on || rule_skip) begin
      write_d.entry.last  = line;
      write_d.entry.ahead = ahead_after;
      write_d.entry.front = front_after;
      write_d.entry.phase = phase_after;
      for (int r = 1; r <= SKIPS; r++) begin
        if (skip_pick[r]) begin
          write_d.entry.history = skipped_history[r];
        end
      end
    end else if (rule_new) begin
      write_d.entry.last    = line;
      write_d.entry.history = delta_fits ? shifted_history : '0;
      write_d.entry.period  = delta_fits ? new_period : PF_PERIOD_NONE;
      if (new_locked) begin
        write_d.entry.ahead = ahead_after;
        write_d.entry.front = front_after;
        write_d.entry.phase = phase_after;
      end else begin
        write_d.entry.ahead = '0;
        write_d.entry.front = own_line;
        write_d.entry.phase = '0;
      end
    end

    // A stride trigger sends for this load, and our run starts again
    if (stride_trigger_i) begin
      write_d.entry.ahead = '0;
      write_d.entry.front = own_line;
      write_d.entry.phase = '0;
    end
  end

  always_comb begin
    run_d         = '0;
    run_d.valid   = write_d.valid && trigger && !stride_trigger_i;
    run_d.reached = reached;
    run_d.target  = target;
    run_d.own     = own_line;
    run_d.page    = lookup_q.paddr[PA_W-1:PAGE_OFF_W];
  end

  assign trigger_o = write_d.valid && trigger;

  // ---------------------------------------------------------------------------
  // Lines offered
  // ---------------------------------------------------------------------------

  // A line already offered by this trigger, or the load's own, is left out
  always_comb begin
    push_d = '0;
    for (int k = 0; k < PF_DEGREE; k++) begin
      logic repeated;
      repeated = (run_q.target[k] == run_q.own);
      for (int j = 0; j < k; j++) begin
        repeated = repeated || (run_q.target[k] == run_q.target[j]);
      end
      push_d.valid[k] = enable_i && run_q.valid && run_q.reached[k] && !repeated;
      push_d.line[k]  = {run_q.page, run_q.target[k]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_q      <= '0;
      write_q       <= '0;
      last_write_q  <= '0;
      older_write_q <= '0;
      run_q         <= '0;
      push_q        <= '0;
      table_valid_q <= '0;
    end else begin
      lookup_q <= head;
      write_q <= write_d;
      last_write_q <= written_t'{
          valid: enable_i && write_q.valid,
          index: write_q.index,
          entry: write_q.entry
      };
      older_write_q <= written_t'{
          valid: enable_i && last_write_q.valid,
          index: last_write_q.index,
          entry: last_write_q.entry
      };
      run_q <= run_d;
      push_q <= push_d;
      table_valid_q <= table_valid_d;
    end
  end

  // The engine may be deselected in the cycle the lines go out
  always_comb begin
    push_o       = push_q;
    push_o.valid = enable_i ? push_q.valid : '0;
  end

  // ---------------------------------------------------------------------------
  // Assertions and cover points
  // ---------------------------------------------------------------------------

  logic [PF_HISTORY-1:0] written_valid;
  logic [PF_HISTORY-1:0] entry_history_valid;

  always_comb begin
    for (int place = 0; place < PF_HISTORY; place++) begin
      written_valid[place]       = write_d.entry.history[place].valid;
      entry_history_valid[place] = entry.history[place].valid;
    end
  end

  `MDL_ASSERT(head_follows_next, head_i.valid |-> $past(next_i.valid) && (head_i.pc == $past
                                 (next_i.pc)) && (head_i.paddr == $past(next_i.paddr)))
  `MDL_ASSERT(read_ahead_matches_head, head_i.valid |-> (read_index_q == head.index))
  `MDL_ASSERT(
      bypass_write_matches,
      lookup_q.valid |-> (bypass_write_q == (write_q.valid && (write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      bypass_last_write_matches,
      lookup_q.valid |-> (bypass_last_write_q == (last_write_q.valid && (last_write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      bypass_older_write_matches,
      lookup_q.valid |-> (bypass_older_write_q == (older_write_q.valid && (older_write_q.index == lookup_q.index))))
  `MDL_ASSERT(
      macro_read_known,
      (lookup_q.valid && entry_valid && !bypass_write_q && !bypass_last_write_q && !bypass_older_write_q) |-> !$isunknown
      (table_rdata_q))
  `MDL_ASSERT(history_prefix, write_d.valid |-> ((written_valid & (written_valid + 1'b1)) == '0))
  `MDL_ASSERT(period_in_range,
              write_d.valid |-> (write_d.entry.period <= PF_PERIOD_W'(PF_PERIOD_MAX)))
  `MDL_ASSERT(locked_history_long_enough,
              (lookup_q.valid && entry_hit && locked) |-> entry_history_valid[period+1'b1])
  `MDL_ASSERT(phase_below_period,
              (lookup_q.valid && entry_hit && locked) |-> (PF_PERIOD_W'(entry.phase) < period))
  `MDL_ASSERT(trigger_needs_enable, trigger_o |-> enable_i)
  `MDL_ASSERT(stride_trigger_sends_alone, stride_trigger_i |-> !run_d.valid)
  `MDL_ASSERT(reached_nearest_first, (!reached[3] || reached[2]) && (!reached[2] || reached[1]))
  `MDL_ASSERT(
      ahead_within_distance,
      (write_d.valid && trigger && !stride_trigger_i) |-> (write_d.entry.ahead <= distance_i) || (reached == '0))
  `MDL_ASSERT(
      push_lines_distinct,
      (!push_q.valid[1] || !push_q.valid[0] || (push_q.line[1] != push_q.line[0])) && (!push_q.valid[2] || !push_q.valid[0] || (push_q.line[2] != push_q.line[0])) && (!push_q.valid[2] || !push_q.valid[1] || (push_q.line[2] != push_q.line[1])))
  `MDL_ASSERT(push_off_quiet, !enable_i |-> (push_o.valid == '0))
  `MDL_ASSERT_KNOWN(push_valid_known, push_o.valid)
  `MDL_ASSERT_KNOWN(trigger_known, trigger_o)

  `MDL_COVER(delta_on_pattern_period1, write_d.valid && rule_on && (period == 3'd1))
  `MDL_COVER(delta_on_pattern_period2, write_d.valid && rule_on && (period == 3'd2))
  `MDL_COVER(delta_on_pattern_period3, write_d.valid && rule_on && (period == 3'd3))
  `MDL_COVER(delta_on_pattern_period4, write_d.valid && rule_on && (period == 3'd4))
  `MDL_COVER(delta_own_period_kept,
             write_d.valid && rule_on && (new_period != PF_PERIOD_NONE) && (new_period < period))
  `MDL_COVER(delta_skip_two, write_d.valid && rule_skip && skip_two)
  `MDL_COVER(delta_skip_three, write_d.valid && rule_skip && !skip_two)
  `MDL_COVER(delta_passed, write_d.valid && rule_passed)
  `MDL_COVER(delta_new_lock, write_d.valid && rule_new && new_locked)
  `MDL_COVER(delta_run_kept, run_d.valid && (move_pick[SKIPS:1] & keep_run[SKIPS:1]) != '0)
  `MDL_COVER(delta_repeat_dropped, run_q.valid && enable_i && (push_d.valid != run_q.reached))
  `MDL_COVER(delta_yields_to_stride, write_d.valid && trigger && stride_trigger_i)

endmodule
