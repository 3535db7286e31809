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
  import mdl_pf_delta_pkg::*;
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
  localparam int unsigned PAGE_W = PA_W - PAGE_OFF_W;
  localparam int unsigned RUN_W = PF_AHEAD_W + 1;

  typedef logic [INDEX_W-1:0] index_t;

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
    derived_t        derived;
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

  // ---------------------------------------------------------------------------
  // Table and read ahead
  // ---------------------------------------------------------------------------

  lookup_t                       head;
  lookup_t                       lookup_q;
  written_t                      write_d;
  written_t                      write_q;
  written_t                      last_write_q;
  run_t                          run_d;
  run_t                          run_q;
  pf_push_t                      push_d;
  pf_push_t                      push_q;
  pf_delta_entry_t               table_rdata;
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
  // three updates since, which come from the write pipeline instead: the
  // update of this cycle, the write and the write before it. We pick the
  // source in the head cycle and register the entry, so the next update
  // starts from flops and the wide pick stays off its loop. Every flag is
  // cleared with the enable, because the table is invalid from then on.
  logic            bypass_write_d;
  logic            bypass_last_write_d;
  logic            bypass_older_write_d;
  logic            stored_valid_d;
  logic            entry_valid_d;
  logic            entry_valid_q;
  pf_delta_entry_t entry_d;
  pf_delta_entry_t entry_q;
  derived_t        entry_derived_d;
  derived_t        entry_derived_q;
  logic            entry_valid;
  pf_delta_entry_t entry;
  derived_t        entry_derived;
  place_sums_t     entry_sums;

  assign bypass_write_d = enable_i && lookup_q.valid && (lookup_q.index == head.index);
  assign bypass_last_write_d = enable_i && write_q.valid && (write_q.index == head.index);
  assign bypass_older_write_d = enable_i && last_write_q.valid && (last_write_q.index == head.index);
  assign stored_valid_d = enable_i && table_valid_q[head.index];
  assign entry_valid_d = bypass_write_d || bypass_last_write_d || bypass_older_write_d ||
      stored_valid_d;

  // What travels beside a stored entry is formed in the head cycle as well
  always_comb begin
    if (bypass_write_d) begin
      entry_d         = write_d.entry;
      entry_derived_d = write_d.derived;
    end else if (bypass_last_write_d) begin
      entry_d         = write_q.entry;
      entry_derived_d = write_q.derived;
    end else if (bypass_older_write_d) begin
      entry_d         = last_write_q.entry;
      entry_derived_d = last_write_q.derived;
    end else begin
      entry_d         = table_rdata;
      entry_derived_d = derived_of(table_rdata);
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_i.valid) begin
      entry_q         <= entry_d;
      entry_derived_q <= entry_derived_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_index_q  <= '0;
      entry_valid_q <= 1'b0;
    end else begin
      if (next_i.valid) begin
        read_index_q <= next_index;
      end
      entry_valid_q <= entry_valid_d;
    end
  end

  assign entry         = entry_q;
  assign entry_derived = entry_derived_q;
  assign entry_sums    = entry_derived.sums;
  assign entry_valid   = entry_valid_q;

  // ---------------------------------------------------------------------------
  // Pattern compares
  // ---------------------------------------------------------------------------

  // Every compare with the load is made against its line, from sums of the
  // entry alone, so that no adder waits for the delta.
  pf_line_t                        line;
  pf_page_line_t                   own_line;
  line_delta_t                     delta;
  pf_step_t                        delta_step;
  logic                            delta_fits;
  pf_period_t                      period;
  logic          [PF_PERIOD_MAX:1] period_is;
  logic                            locked;
  logic                            entry_hit;
  logic                            crossed;
  pf_step_t      [   PF_HISTORY:1] pattern;
  logic          [   PF_HISTORY:1] passed_by;
  logic          [PF_PERIOD_MAX:1] period_found;
  pf_period_t                      new_period;

  assign line = lookup_q.paddr[PF_LAST_W-1:LINE_OFF_W];
  assign own_line = lookup_q.paddr[PAGE_OFF_W-1:LINE_OFF_W];
  assign delta = line_delta_t'(fast_add(line, ~entry.last, 1'b1));
  assign delta_step = delta[PF_STEP_W-1:0];
  assign delta_fits = (delta[PF_LINE_W-1:PF_STEP_W-1] == '0) || (delta[PF_LINE_W-1:PF_STEP_W-1] == '1);
  assign period = entry.period;
  assign period_is = entry_derived.period_is;
  assign locked = (period_is != '0);
  assign entry_hit = entry_valid && (entry.tag == lookup_q.tag);
  assign crossed    = (lookup_q.paddr[PF_LAST_W-1:PAGE_OFF_W] != entry.last[PF_LINE_W-1:PF_PAGE_LINE_W]);

  // The steps after last, s1 to s6
  always_comb begin
    for (int k = 1; k <= PF_HISTORY; k++) begin
      pattern[k] = entry.history[0].step;
      for (int p = 2; p <= PF_PERIOD_MAX; p++) begin
        if (period_is[p]) begin
          pattern[k] = entry.history[place_after(p, k)].step;
        end
      end
    end
  end

  // Lines the pattern passed
  for (genvar place = 1; place <= PF_HISTORY; place++) begin : g_passed
    assign passed_by[place] = entry.history[place-1].valid && (line == entry_derived.passed[place]);
  end

  // Periods of the history with the delta shifted in
  always_comb begin
    new_period = PF_PERIOD_NONE;
    for (int p = PF_PERIOD_MAX; p >= 1; p--) begin
      period_found[p] = entry.history[p].valid && (entry.history[p].step == entry.history[0].step) &&
          sum_equals(entry.last, pf_line_t'(widen(entry.history[p-1].step)), line);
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

  assign moved = entry_hit && (line != entry.last);
  assign on_pattern = locked && (line == entry_derived.ahead[1]);
  assign skip_two = (period_is[PF_PERIOD_MAX:2] != '0) && (line == entry_derived.ahead[2]);
  assign skip_three = (period_is[PF_PERIOD_MAX:2] != '0) && (line == entry_derived.ahead[3]);
  assign rule_on = moved && on_pattern;
  assign rule_skip = moved && !on_pattern && (skip_two || skip_three);
  assign rule_passed = moved && !on_pattern && !skip_two && !skip_three && locked && (passed_by != '0);
  assign rule_new = moved && !on_pattern && !skip_two && !skip_three && !rule_passed;
  assign new_locked = (new_period != PF_PERIOD_NONE);
  assign trigger = rule_on || rule_skip || (rule_new && new_locked);

  // ---------------------------------------------------------------------------
  // Runs
  // ---------------------------------------------------------------------------

  // Every way a trigger can go is worked out from the entry while the compares
  // settle, and the rule only picks one. Moves 1 to 3 are rules 3 and 4 with
  // r steps, moves 4 to 7 a new lock on period 1 to 4. A kept run goes on from
  // the front with the pattern's steps after ahead, whatever r is, so one set
  // of sums from the front serves the three.
  localparam int unsigned MOVES = SKIPS + PF_PERIOD_MAX;

  target_t                                    front_start;
  target_t                                    own_start;
  place_sums_t [PF_PERIOD_MAX:1]              lock_table;
  step_sums_t                                 front_sums;
  step_sums_t  [        MOVES:1]              own_sums;
  target_t     [        MOVES:1][PF_DEGREE:1] from_own;
  target_t     [    PF_DEGREE:1]              from_front;

  assign front_start = target_t'({1'b0, entry.front});
  assign own_start   = target_t'({1'b0, own_line});

  for (genvar p = 1; p <= PF_PERIOD_MAX; p++) begin : g_lock_table
    assign lock_table[p] = lock_sums(entry.history, p);
  end

  // A kept run goes on from the front at its phase. Without one, the steps
  // after r steps moved start at place r of the pattern.
  always_comb begin
    front_sums = entry_sums[entry.phase];
    for (int r = 1; r <= SKIPS; r++) begin
      own_sums[r] = entry_sums[0];
      for (int p = 2; p <= PF_PERIOD_MAX; p++) begin
        if (period_is[p]) begin
          own_sums[r] = entry_sums[wrap(r, p)];
        end
      end
    end
    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      own_sums[SKIPS+p] = lock_table[p][0];
    end
  end

  always_comb begin
    for (int k = 1; k <= PF_DEGREE; k++) begin
      from_front[k] = target_t'(fast_add(pf_line_t'(front_start), pf_line_t'(front_sums[k]), 1'b0));
      for (int move = 1; move <= MOVES; move++) begin
        from_own[move][k] =
            target_t'(fast_add(pf_line_t'(own_start), pf_line_t'(own_sums[move][k]), 1'b0));
      end
    end
  end

  logic          [MOVES:1]              keep_run;
  pf_ahead_t     [MOVES:1]              move_base;
  target_t       [MOVES:1][PF_DEGREE:1] move_target;
  logic          [MOVES:1][PF_DEGREE:1] move_reached;
  pf_ahead_t     [MOVES:1]              move_ahead;
  pf_page_line_t [MOVES:1]              move_front;
  pf_phase_t     [MOVES:1]              move_phase;
  pf_phase_t     [MOVES:1][PF_DEGREE:0] phase_after_n;

  // Phase after n lines, for each move. The place of the base count is the
  // stored phase moved back r places.
  always_comb begin
    for (int move = 1; move <= MOVES; move++) begin
      for (int n = 0; n <= PF_DEGREE; n++) begin
        phase_after_n[move][n] = '0;
        if (move > SKIPS) begin
          phase_after_n[move][n] = PF_PHASE_W'(wrap(n, move - SKIPS));
        end else begin
          for (int p = 2; p <= PF_PERIOD_MAX; p++) begin
            if (period_is[p]) begin
              phase_after_n[move][n] = PF_PHASE_W'(wrap(n, p));
              if (keep_run[move]) begin
                for (int phase = 0; phase < p; phase++) begin
                  if (entry.phase == PF_PHASE_W'(phase)) begin
                    phase_after_n[move][n] = PF_PHASE_W'(wrap(phase - move + n, p));
                  end
                end
              end
            end
          end
        end
      end
    end
  end

  // A kept run of base ahead - r may send step k while ahead <= DISTANCE + r - k.
  // The right-hand sides come from the register alone.
  logic [2*SKIPS-2:0] ahead_near;

  for (genvar offset = 0; offset <= 2 * SKIPS - 2; offset++) begin : g_ahead_near
    line_delta_t bound;
    line_delta_t margin;
    assign bound = line_delta_t'({1'b0, distance_i}) + line_delta_t'(offset - (SKIPS - 1));
    assign margin = line_delta_t'(fast_add(pf_line_t'(bound), ~pf_line_t'(entry.ahead), 1'b1));
    assign ahead_near[offset] = !margin[PF_LINE_W-1];
  end

  for (genvar move = 1; move <= MOVES; move++) begin : g_move
    // A run is kept when the load moved fewer steps than the run was ahead
    if (move <= SKIPS) begin : g_skip
      assign keep_run[move]  = !crossed && (entry.ahead > PF_AHEAD_W'(move));
      assign move_base[move] = keep_run[move] ? entry.ahead - PF_AHEAD_W'(move) : '0;
    end else begin : g_lock
      assign keep_run[move]  = 1'b0;
      assign move_base[move] = '0;
    end

    // Reach, nearest first
    always_comb begin
      logic                 earlier;
      logic                 in_page;
      logic                 near;
      logic [PF_DEGREE+1:1] extended;

      earlier = 1'b1;
      for (int k = 1; k <= PF_DEGREE; k++) begin
        move_target[move][k] = keep_run[move] ? from_front[k] : from_own[move][k];
        in_page = (move_target[move][k][TARGET_W-1:PF_PAGE_LINE_W] == '0);
        if (move <= SKIPS) begin
          near = keep_run[move] ? ahead_near[move-k+SKIPS-1] : (RUN_W'(k) <= {1'b0, distance_i});
        end else begin
          near = (RUN_W'(k) <= {1'b0, distance_i});
        end
        move_reached[move][k] = earlier && in_page && near;
        earlier = move_reached[move][k];
      end

      // Run after the last line reached, picked one-hot
      extended = {1'b0, move_reached[move]};
      move_ahead[move] = '0;
      move_front[move] = '0;
      move_phase[move] = '0;
      if (!extended[1]) begin
        move_ahead[move] = move_base[move];
        move_front[move] = keep_run[move] ? entry.front : own_line;
        move_phase[move] = phase_after_n[move][0];
      end
      for (int k = 1; k <= PF_DEGREE; k++) begin
        if (extended[k] && !extended[k+1]) begin
          move_ahead[move] = move_ahead[move] | (move_base[move] + PF_AHEAD_W'(k));
          move_front[move] = move_front[move] | move_target[move][k][PF_PAGE_LINE_W-1:0];
          move_phase[move] = move_phase[move] | phase_after_n[move][k];
        end
      end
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

  // The pick is one-hot, so it is an AND-OR rather than a row of choices
  always_comb begin
    reached     = '0;
    target      = '0;
    ahead_after = '0;
    front_after = '0;
    phase_after = '0;
    for (int move = 1; move <= MOVES; move++) begin
      if (move_pick[move]) begin
        reached     = reached | move_reached[move];
        ahead_after = ahead_after | move_ahead[move];
        front_after = front_after | move_front[move];
        phase_after = phase_after | move_phase[move];
        for (int k = 1; k <= PF_DEGREE; k++) begin
          target[k] = target[k] | move_target[move][k][PF_PAGE_LINE_W-1:0];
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

  // The turns and the lock sums are picked by the period ahead of the rule,
  // which then chooses among five words only
  place_sums_t [SKIPS:1] turned_sums;
  place_sums_t           new_lock_sums;

  always_comb begin
    turned_sums   = '0;
    new_lock_sums = '0;
    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      for (int r = 1; r <= SKIPS; r++) begin
        if (period_is[p]) begin
          for (int place = 0; place < p; place++) begin
            turned_sums[r][place] = turned_sums[r][place] | entry_sums[wrap(place+r, p)];
          end
        end
      end
      if (new_period == PF_PERIOD_W'(p)) begin
        new_lock_sums = new_lock_sums | lock_table[p];
      end
    end
  end

  // Step sums of the new entry. Moving r steps along the pattern turns its
  // places by r, and a new lock takes the sums formed for it.
  place_sums_t written_sums;

  always_comb begin
    written_sums = '0;
    if (entry_hit && !rule_on && !rule_skip && !rule_new) begin
      written_sums = entry_sums;
    end
    for (int r = 1; r <= SKIPS; r++) begin
      if ((rule_on || rule_skip) && skip_pick[r]) begin
        written_sums = written_sums | turned_sums[r];
      end
    end
    if (rule_new) begin
      written_sums = written_sums | new_lock_sums;
    end
  end

  // Lines ahead of the new last are the load's line plus the sums of the way
  // it went. The passed lines move down by the steps shifted in, and the lines
  // between the old last and the load's own, which are the old lines ahead,
  // come in on top.
  pf_line_t [SKIPS:1]          written_ahead;
  pf_line_t [MOVES:1][SKIPS:1] move_ahead_line;

  pf_line_t [SKIPS:1]          lock_ahead_line;

  always_comb begin
    lock_ahead_line = '0;
    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      if (new_period == PF_PERIOD_W'(p)) begin
        lock_ahead_line = lock_ahead_line | move_ahead_line[SKIPS+p];
      end
    end
  end

  // A new lock adds its three steps to the line at once, rather than to the
  // sums of the lock table, to keep one adder on the path
  always_comb begin
    for (int k = 1; k <= SKIPS; k++) begin
      for (int r = 1; r <= SKIPS; r++) begin
        move_ahead_line[r][k] = fast_add(line, pf_line_t'(line_delta_t'(own_sums[r][k])), 1'b0);
      end
      for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
        move_ahead_line[SKIPS+p][k] = line_plus_steps(
          line,
          locked_step(
            entry.history, p, place_after(p, 1)
          ),
          (k >= 2) ? locked_step(
            entry.history, p, place_after(p, 2)
          ) : '0,
          (k >= 3) ? locked_step(
            entry.history, p, place_after(p, 3)) : '0
        );
      end
    end
  end
  pf_line_t [PF_HISTORY:1] written_passed;

  always_comb begin
    written_ahead  = '0;
    written_passed = '0;
    if (entry_hit && !rule_on && !rule_skip && !rule_new) begin
      written_ahead  = entry_derived.ahead;
      written_passed = entry_derived.passed;
    end
    for (int r = 1; r <= SKIPS; r++) begin
      if ((rule_on || rule_skip) && skip_pick[r]) begin
        written_ahead = written_ahead | move_ahead_line[r];
      end
    end
    if (rule_new) begin
      written_ahead = written_ahead | lock_ahead_line;
    end
    for (int r = 1; r <= SKIPS; r++) begin
      if ((rule_on || rule_skip) && skip_pick[r]) begin
        for (int place = 1; place <= PF_HISTORY; place++) begin
          if (place < r) begin
            written_passed[place] = written_passed[place] | entry_derived.ahead[r-place];
          end else if (place == r) begin
            written_passed[place] = written_passed[place] | entry.last;
          end else begin
            written_passed[place] = written_passed[place] | entry_derived.passed[place-r];
          end
        end
      end
    end
    if (rule_new && delta_fits) begin
      written_passed[1] = written_passed[1] | entry.last;
      for (int place = 2; place <= PF_HISTORY; place++) begin
        written_passed[place] = written_passed[place] | entry_derived.passed[place-1];
      end
    end
  end

  always_comb begin
    write_d                = '0;
    write_d.valid          = enable_i && lookup_q.valid;
    write_d.index          = lookup_q.index;
    write_d.entry          = entry;
    write_d.derived.sums   = written_sums;
    write_d.derived.ahead  = written_ahead;
    write_d.derived.passed = written_passed;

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

    // A stride trigger sends for this load. Our own trigger then counted lines
    // that are never offered, so its run starts again.
    if (stride_trigger_i && trigger) begin
      write_d.entry.ahead = '0;
      write_d.entry.front = own_line;
      write_d.entry.phase = '0;
    end

    for (int p = 1; p <= PF_PERIOD_MAX; p++) begin
      write_d.derived.period_is[p] = (write_d.entry.period == PF_PERIOD_W'(p));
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
      run_q         <= '0;
      push_q        <= '0;
      table_valid_q <= '0;
    end else begin
      lookup_q <= head;
      write_q <= write_d;
      last_write_q <= written_t'{
          valid: enable_i && write_q.valid,
          index: write_q.index,
          entry: write_q.entry,
          derived: write_q.derived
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

  logic     [PF_HISTORY-1:0] written_valid;
  logic     [PF_HISTORY-1:0] entry_history_valid;
  derived_t                  derived_check;
  logic                      derived_match;

  // What the update passes on must be what a read of the written entry gives
  always_comb begin
    derived_check = derived_of(write_d.entry);
    derived_match = (write_d.derived.period_is == derived_check.period_is) &&
        ((write_d.entry.period == PF_PERIOD_NONE) ||
         ((write_d.derived.sums == derived_check.sums) &&
          (write_d.derived.ahead == derived_check.ahead)));
    for (int place = 1; place <= PF_HISTORY; place++) begin
      if (write_d.entry.history[place-1].valid &&
          (write_d.derived.passed[place] != derived_check.passed[place])) begin
        derived_match = 1'b0;
      end
    end
  end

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
      bypass_newest_first,
      (head_i.valid && bypass_write_d) |-> (entry_d == write_d.entry) && (entry_derived_d == write_d.derived))
  `MDL_ASSERT(
      bypass_older_write,
      (head_i.valid && !bypass_write_d && !bypass_last_write_d && bypass_older_write_d) |-> (entry_d == last_write_q.entry))
  `MDL_ASSERT(
      macro_read_known,
      (head_i.valid && stored_valid_d && !bypass_write_d && !bypass_last_write_d && !bypass_older_write_d) |-> !$isunknown
      (table_rdata))
  `MDL_ASSERT(history_prefix, write_d.valid |-> ((written_valid & (written_valid + 1'b1)) == '0))
  `MDL_ASSERT(written_derived_match, write_d.valid |-> derived_match)
  `MDL_ASSERT(period_in_range,
              write_d.valid |-> (write_d.entry.period <= PF_PERIOD_W'(PF_PERIOD_MAX)))
  `MDL_ASSERT(locked_history_long_enough,
              (lookup_q.valid && entry_hit && locked) |-> entry_history_valid[period+1'b1])
  `MDL_ASSERT(phase_below_period,
              (lookup_q.valid && entry_hit && locked) |-> (PF_PERIOD_W'(entry.phase) < period))
  `MDL_ASSERT(trigger_needs_enable, trigger_o |-> enable_i)
  `MDL_ASSERT(stride_trigger_sends_alone, stride_trigger_i |-> !run_d.valid)
  `MDL_ASSERT(move_pick_one_hot, $onehot0(move_pick))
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
