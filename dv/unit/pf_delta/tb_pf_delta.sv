// Delta engine of the prefetcher against a model of its table and runs
module tb_pf_delta
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
#(
    parameter int unsigned ENTRIES       = PF_DELTA_ENTRIES_DEF,
    parameter int unsigned RANDOM_PHASES = 400
);

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned INDEX_W = $clog2(ENTRIES);
  localparam int unsigned HISTORY = 6;
  localparam int unsigned PAGE_LINES = 64;
  localparam int unsigned LAST_LINES = 1024;
  localparam int unsigned MAX_DISTANCE = (1 << PF_AHEAD_W) - 1;

  logic clk;
  logic rst_n;

  int unsigned errors;
  int unsigned checks;

  task automatic fail(string what);
    errors++;
    if (errors <= 20) begin
      $error("%s", what);
    end
  endtask

  initial begin
    clk = 1'b0;
    forever #(CLK_PERIOD / 2) clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  logic                       enable;
  logic      [PF_AHEAD_W-1:0] distance;
  pf_train_t                  next;
  pf_train_t                  head;
  logic                       stride_trigger;
  logic                       trigger;
  pf_push_t                   push;

  mdl_pf_delta #(
      .ENTRIES(ENTRIES)
  ) u_delta (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .enable_i        (enable),
      .distance_i      (distance),
      .next_i          (next),
      .head_i          (head),
      .stride_trigger_i(stride_trigger),
      .trigger_o       (trigger),
      .push_o          (push)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned tag;
    int          last;
    int          history[HISTORY];
    int          count;
    int          period;
    int          ahead;
    int          front;
  } model_entry_t;

  typedef struct {
    int unsigned due;
    pf_push_t    push;
  } model_push_t;

  model_entry_t delta_table            [int unsigned];
  model_push_t  pending                [  $];
  line_t        offered_log            [  $];
  bit           dropped_index          [int unsigned];
  int unsigned  last_update            [int unsigned];
  int unsigned  cycle;
  bit           trace;

  // Cover points of the unit
  int unsigned  num_period_triggers    [1:4];
  int unsigned  num_on_pattern;
  int unsigned  num_own_period;
  int unsigned  num_skipped            [2:3];
  int unsigned  num_passed;
  int unsigned  num_stride_restart;

  // Cases the stimulus must reach
  int unsigned  num_updates;
  int unsigned  num_new_entries;
  int unsigned  num_conflicts;
  int unsigned  num_same_line;
  int unsigned  num_out_of_range;
  int unsigned  num_no_period;
  int unsigned  num_period_change;
  int unsigned  num_crossed;
  int unsigned  num_page_cut;
  int unsigned  num_distance_cut;
  int unsigned  num_duplicates;
  int unsigned  num_lines;
  int unsigned  num_discarded;
  int unsigned  num_relearned;
  int unsigned  num_drop_before_update;
  int unsigned  num_stride_triggers;
  int unsigned  num_bypass             [1:3];
  int unsigned  num_wrap_compare;
  int unsigned  num_resets;
  int unsigned  num_full_runs;

  function automatic int unsigned model_index(logic [PC_W-1:0] pc);
    int unsigned low;
    int unsigned high;
    low  = (int'(pc) >> 1) & (ENTRIES - 1);
    high = (int'(pc) >> (INDEX_W + 1)) & (ENTRIES - 1);
    return low ^ high;
  endfunction

  function automatic int unsigned model_tag(logic [PC_W-1:0] pc);
    return int'(pc) >> (INDEX_W + 1);
  endfunction

  // A PC of the given index with a random tag
  function automatic logic [PC_W-1:0] pc_at(int unsigned index);
    int unsigned tag;
    int unsigned low;
    tag = $urandom_range(0, (1 << (PC_W - 1 - INDEX_W)) - 1);
    low = index ^ (tag & (ENTRIES - 1));
    return PC_W'((tag << (INDEX_W + 1)) | (low << 1) | $urandom_range(0, 1));
  endfunction

  function automatic int signed10(int value);
    value = value & (LAST_LINES - 1);
    return (value >= LAST_LINES / 2) ? value - LAST_LINES : value;
  endfunction

  // Step k of the pattern after the entry's last line
  function automatic int step_of(model_entry_t entry, int k);
    int place;
    place = ((entry.period - k) % entry.period + entry.period) % entry.period;
    return entry.history[place];
  endfunction

  function automatic void shift_in(ref model_entry_t entry, input int delta);
    for (int place = HISTORY - 1; place > 0; place--) begin
      entry.history[place] = entry.history[place-1];
    end
    entry.history[0] = delta;
    if (entry.count < HISTORY) begin
      entry.count++;
    end
  endfunction

  function automatic int smallest_period(model_entry_t entry);
    for (int period = 1; period <= 4; period++) begin
      if (entry.count >= period + 2 && entry.history[period+1] == entry.history[1]
          && entry.history[period] == entry.history[0]) begin
        return period;
      end
    end
    return 0;
  endfunction

  // Lines that the pattern passed before last, matched modulo 1024. The
  // cases where a match of plain integers would differ are counted, so the
  // end of the 64 KB window of last is known to be reached.
  function automatic bit is_passed(model_entry_t entry, int line);
    int passed;
    bit found;
    bit found_unwrapped;
    passed          = entry.last;
    found           = 1'b0;
    found_unwrapped = 1'b0;
    for (int place = 0; place < entry.count; place++) begin
      passed = passed - entry.history[place];
      if ((passed & (LAST_LINES - 1)) == line) begin
        found = 1'b1;
      end
      if (passed == line) begin
        found_unwrapped = 1'b1;
      end
    end
    if (found != found_unwrapped) begin
      num_wrap_compare++;
    end
    return found;
  endfunction

  // Counters start at zero also where the simulator starts every variable at
  // random
  task automatic clear_counts();
    num_period_triggers    = '{default: 0};
    num_skipped            = '{default: 0};
    num_bypass             = '{default: 0};
    num_on_pattern         = 0;
    num_own_period         = 0;
    num_passed             = 0;
    num_stride_restart     = 0;
    num_updates            = 0;
    num_new_entries        = 0;
    num_conflicts          = 0;
    num_same_line          = 0;
    num_out_of_range       = 0;
    num_no_period          = 0;
    num_period_change      = 0;
    num_crossed            = 0;
    num_page_cut           = 0;
    num_distance_cut       = 0;
    num_duplicates         = 0;
    num_lines              = 0;
    num_discarded          = 0;
    num_relearned          = 0;
    num_drop_before_update = 0;
    num_stride_triggers    = 0;
    num_wrap_compare       = 0;
    num_resets             = 0;
    num_full_runs          = 0;
  endtask

  task automatic model_reset();
    foreach (delta_table[index]) begin
      dropped_index[index] = 1'b1;
    end
    delta_table.delete();
    pending.delete();
    last_update.delete();
  endtask

  // One update cycle of a training load. Returns whether the load is a
  // trigger and the lines that it offers two cycles later.
  task automatic model_update(input pf_train_t load, input int distance_now, input bit stride_now,
                              output bit is_trigger, output pf_push_t offer);
    int unsigned  index;
    int unsigned  tag;
    int           line;
    int           page_line;
    model_entry_t entry;
    int           delta;
    int           old_last;
    int           old_ahead;
    int           old_period;
    int           moved;
    bit           restart;
    int           rule;

    index      = model_index(load.pc);
    tag        = model_tag(load.pc);
    line       = int'(load.paddr[15:6]);
    page_line  = int'(load.paddr[11:6]);
    is_trigger = 1'b0;
    restart    = 1'b0;
    moved      = 0;
    offer      = '0;
    num_updates++;

    if (last_update.exists(index) && cycle - last_update[index] <= 3) begin
      num_bypass[cycle-last_update[index]]++;
    end
    last_update[index] = cycle;

    // Allocate
    if (!delta_table.exists(index) || delta_table[index].tag != tag) begin
      if (delta_table.exists(index)) begin
        num_conflicts++;
      end else if (dropped_index.exists(index)) begin
        num_relearned++;
        dropped_index.delete(index);
      end
      num_new_entries++;
      rule = 1;
      entry.tag    = tag;
      entry.last   = line;
      entry.count  = 0;
      entry.period = 0;
      entry.ahead  = 0;
      entry.front  = page_line;
      foreach (entry.history[place]) entry.history[place] = 0;
    end else begin
      entry      = delta_table[index];
      delta      = signed10(line - entry.last);
      old_last   = entry.last;
      old_ahead  = entry.ahead;
      old_period = entry.period;

      if (delta == 0) begin
        num_same_line++;
        rule = 2;
      end else if (entry.period != 0 && delta == step_of(entry, 1)) begin
        shift_in(entry, step_of(entry, 1));
        entry.last = line;
        is_trigger = 1'b1;
        moved      = 1;
        num_on_pattern++;
        rule = 3;
        if (smallest_period(entry) != entry.period) begin
          num_own_period++;
        end
      end else if (entry.period >= 2 && (delta == step_of(
              entry, 1
          ) + step_of(
              entry, 2
          ) || delta == step_of(
              entry, 1
          ) + step_of(
              entry, 2
          ) + step_of(
              entry, 3
          ))) begin
        int steps[3];
        moved = (delta == step_of(entry, 1) + step_of(entry, 2)) ? 2 : 3;
        for (int k = 1; k <= 3; k++) begin
          steps[k-1] = step_of(entry, k);
        end
        for (int k = 1; k <= moved; k++) begin
          shift_in(entry, steps[k-1]);
        end
        entry.last = line;
        is_trigger = 1'b1;
        num_skipped[moved]++;
        rule = 4;
      end else if (entry.period != 0 && is_passed(entry, line)) begin
        num_passed++;
        rule = 5;
      end else begin
        rule       = 6;
        entry.last = line;
        if (delta < -64 || delta > 63) begin
          entry.count  = 0;
          entry.period = 0;
          num_out_of_range++;
        end else begin
          shift_in(entry, delta);
          entry.period = smallest_period(entry);
        end
        if (entry.period != 0) begin
          is_trigger = 1'b1;
          restart    = 1'b1;
          if (old_period != 0 && old_period != entry.period) begin
            num_period_change++;
          end
        end else begin
          entry.ahead = 0;
          entry.front = page_line;
          num_no_period++;
        end
      end

      // Run of the trigger
      if (is_trigger) begin
        bit crossed;
        int base;
        int front;
        int reached [3];
        int count;

        num_period_triggers[entry.period]++;
        crossed = int'(load.paddr[15:12]) != (old_last >> 6);
        if (crossed) begin
          num_crossed++;
        end
        base  = (crossed || restart || old_ahead <= moved) ? 0 : old_ahead - moved;
        front = (base > 0) ? entry.front : page_line;
        count = 0;
        for (int k = 1; k <= 3; k++) begin
          if (count == k - 1) begin
            int target;
            target = front + step_of(entry, base + k);
            if (target < 0 || target >= int'(PAGE_LINES)) begin
              num_page_cut++;
            end else if (base + k > distance_now) begin
              num_distance_cut++;
            end else begin
              bit repeated;
              repeated = (target == page_line);
              for (int earlier = 0; earlier < count; earlier++) begin
                if (reached[earlier] == target) begin
                  repeated = 1'b1;
                end
              end
              reached[count] = target;
              count++;
              front = target;
              if (repeated) begin
                num_duplicates++;
              end else begin
                offer.valid[k-1] = 1'b1;
                offer.line[k-1]  = {load.paddr[PA_W-1:PAGE_OFF_W], 6'(target)};
              end
            end
          end
        end
        entry.ahead = base + count;
        if (entry.ahead == MAX_DISTANCE) begin
          num_full_runs++;
        end
        entry.front = front;
      end
    end

    // The stride engine's trigger takes the load, and a delta trigger that
    // loses to it restarts its run
    if (stride_now) begin
      num_stride_triggers++;
      if (is_trigger) begin
        num_stride_restart++;
        entry.ahead = 0;
        entry.front = page_line;
      end
      offer = '0;
    end

    delta_table[index] = entry;
    if (trace) begin
      $display("%0d: pc %h index %0d line %0d rule %0d trigger %b stride %b history %p/%0d", cycle,
               load.pc, index, line, rule, is_trigger, stride_now, entry.history, entry.count);
      $display("%0d:   period %0d ahead %0d front %0d distance %0d offer %b %p", cycle,
               entry.period, entry.ahead, entry.front, distance_now, offer.valid, offer.line);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef struct {
    pf_train_t   load;
    int unsigned gap;
    bit          stride;
  } item_t;

  item_t       stimulus                [$];

  // Controls of the running phase
  bit          queue_enable;
  bit          selected;
  int unsigned distance_now;
  int unsigned stride_percent;
  int unsigned select_drop_percent;
  int unsigned enable_drop_percent;
  int unsigned distance_change_percent;

  int unsigned select_off_cycles;
  int unsigned queue_off_cycles;
  pf_train_t   next_last;
  pf_train_t   head_last;
  bit          next_stride;
  bit          head_stride;
  bit          next_stride_last;
  bit          head_stride_last;
  bit          enable_last;

  function automatic pf_train_t load_at(logic [PC_W-1:0] pc, longint line_number);
    pf_train_t load;
    load.valid = 1'b1;
    load.pc    = pc;
    load.paddr = {LINE_W'(line_number), 6'($urandom())};
    return load;
  endfunction

  // A random page, away from the ends of the line space
  function automatic longint some_page();
    longint page;
    page = {$urandom(), $urandom()};
    page = page & ((64'd1 << (LINE_W - 6)) - 1);
    if (page < 8) page += 8;
    return page;
  endfunction

  // Loads of one PC along a pattern. A load swapped with a later one moves by
  // one or two places either way.
  function automatic void make_stream(ref item_t loads[$], input logic [PC_W-1:0] pc,
                                      input longint start, input int pattern[$],
                                      input int unsigned count, input int unsigned swap_percent);
    longint line_number;
    line_number = start;
    loads.delete();
    for (int unsigned position = 0; position < count; position++) begin
      loads.push_back('{load: load_at(pc, line_number), gap: 0, stride: 0});
      line_number += pattern[position%pattern.size()];
    end
    for (int position = 0; position + 1 < loads.size(); position++) begin
      if ($urandom_range(0, 99) < swap_percent) begin
        int    places;
        int    other;
        item_t moved;
        places = $urandom_range(1, 2);
        other  = (position + places < loads.size()) ? position + places : loads.size() - 1;
        if ($urandom_range(0, 1) == 0) begin
          moved = loads[other];
          loads.delete(other);
          loads.insert(position, moved);
        end else begin
          moved = loads[position];
          loads.delete(position);
          loads.insert(other, moved);
        end
        position = other;
      end
    end
  endfunction

  // Streams merged in a random order that keeps each one's own order, with
  // random gaps in between
  task automatic queue_streams(ref item_t streams[$][$], input int unsigned gap_min,
                               input int unsigned gap_max);
    int unsigned left;
    left = 0;
    foreach (streams[stream]) left += streams[stream].size();
    while (left > 0) begin
      int unsigned pick;
      item_t       item;
      pick = $urandom_range(0, streams.size() - 1);
      while (streams[pick].size() == 0) pick = (pick + 1) % streams.size();
      item     = streams[pick].pop_front();
      item.gap = $urandom_range(gap_min, gap_max);
      stimulus.push_back(item);
      left--;
    end
  endtask

  task automatic queue_one(logic [PC_W-1:0] pc, longint start, int pattern[$], int unsigned count,
                           int unsigned gap_min, int unsigned gap_max, int unsigned swap_percent);
    item_t streams[$] [$];
    item_t loads  [$];
    make_stream(loads, pc, start, pattern, count, swap_percent);
    streams.push_back(loads);
    queue_streams(streams, gap_min, gap_max);
  endtask

  task automatic queue_lines(logic [PC_W-1:0] pc, longint page, int lines[$], int unsigned gap,
                             int stride_at);
    foreach (lines[position]) begin
      stimulus.push_back('{load: load_at(pc, page * PAGE_LINES + lines[position]), gap: gap,
                         stride: (position == stride_at)});
    end
  endtask

  // Inputs of one cycle. The head is the load that the training queue
  // offered as next in the cycle before, unless ENABLE is clear now.
  task automatic drive();
    if (select_off_cycles > 0) begin
      selected = 1'b0;
      select_off_cycles--;
    end else begin
      selected = 1'b1;
      if ($urandom_range(0, 999) < select_drop_percent) begin
        select_off_cycles = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 12);
        selected          = 1'b0;
        select_off_cycles--;
      end
    end
    if (queue_off_cycles > 0) begin
      queue_enable = 1'b0;
      queue_off_cycles--;
    end else begin
      queue_enable = 1'b1;
      if ($urandom_range(0, 999) < enable_drop_percent) begin
        queue_off_cycles = ($urandom_range(0, 1) == 0) ? 1 : $urandom_range(2, 12);
        queue_enable     = 1'b0;
        queue_off_cycles--;
      end
    end
    if ($urandom_range(0, 999) < distance_change_percent) begin
      distance_now = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 4) :
          $urandom_range(0, MAX_DISTANCE);
    end

    enable      = queue_enable && selected;
    distance    = PF_AHEAD_W'(distance_now);
    head        = next_last;
    head.valid  = next_last.valid && queue_enable;
    head_stride = next_stride_last;

    next        = '0;
    next_stride = 1'b0;
    next.pc     = PC_W'($urandom());
    next.paddr  = {$urandom(), $urandom()};
    if (stimulus.size() > 0) begin
      if (stimulus[0].gap > 0) begin
        stimulus[0].gap--;
      end else begin
        next_stride = stimulus[0].stride;
        next        = stimulus.pop_front().load;
        next.valid  = queue_enable;
      end
    end

    stride_trigger = head_last.valid &&
        (head_stride_last || $urandom_range(0, 99) < stride_percent);
  endtask

  // Model of the cycle: the update of last cycle's head, then the lines due
  task automatic model_cycle(output bit trigger_expected, output pf_push_t push_expected);
    trigger_expected = 1'b0;
    push_expected    = '0;
    if (enable) begin
      if (head_last.valid) begin
        bit       is_trigger;
        pf_push_t offer;
        if (!enable_last) begin
          num_drop_before_update++;
        end
        model_update(head_last, distance_now, stride_trigger, is_trigger, offer);
        trigger_expected = is_trigger;
        if (offer.valid != '0) begin
          pending.push_back('{due: cycle + 2, push: offer});
        end
      end
    end else begin
      foreach (pending[position]) begin
        if (pending[position].push.valid != '0) begin
          num_discarded++;
        end
      end
      model_reset();
    end
    if (pending.size() > 0 && pending[0].due == cycle) begin
      push_expected = pending.pop_front().push;
      for (int k = 0; k < PF_DEGREE; k++) begin
        if (push_expected.valid[k]) begin
          offered_log.push_back(push_expected.line[k]);
          num_lines++;
        end
      end
    end
  endtask

  task automatic check_outputs(bit trigger_expected, pf_push_t push_expected);
    checks++;
    if (trigger !== trigger_expected) begin
      fail($sformatf(
           "cycle %0d: trigger_o %b, model %b (head pc %h paddr %h)",
           cycle,
           trigger,
           trigger_expected,
           head_last.pc,
           head_last.paddr
           ));
    end
    checks++;
    if (push.valid !== push_expected.valid) begin
      fail($sformatf("cycle %0d: push_o.valid %b, model %b", cycle, push.valid, push_expected.valid
           ));
    end
    for (int k = 0; k < PF_DEGREE; k++) begin
      if (push_expected.valid[k]) begin
        checks++;
        if (push.line[k] !== push_expected.line[k]) begin
          fail($sformatf(
               "cycle %0d: push_o.line[%0d] %h, model %h",
               cycle,
               k,
               push.line[k],
               push_expected.line[k]
               ));
        end
      end
    end
  endtask

  // One clock cycle: drive at the falling edge, check, then step at the rising edge
  task automatic tick();
    bit       trigger_expected;
    pf_push_t push_expected;
    @(negedge clk);
    drive();
    model_cycle(trigger_expected, push_expected);
    #1;
    check_outputs(trigger_expected, push_expected);
    @(posedge clk);
    next_last        = next;
    head_last        = head;
    next_stride_last = next_stride;
    head_stride_last = head_stride;
    enable_last      = enable;
    cycle++;
  endtask

  task automatic drain();
    while (stimulus.size() > 0) tick();
    repeat (6) tick();
  endtask

  task automatic quiet_controls();
    stride_percent          = 0;
    select_drop_percent     = 0;
    enable_drop_percent     = 0;
    distance_change_percent = 0;
    select_off_cycles       = 0;
    queue_off_cycles        = 0;
  endtask

  // Reset from this falling edge for a few cycles. The stimulus goes on in
  // the first cycle after it.
  task automatic hold_reset(int unsigned cycles);
    @(negedge clk);
    rst_n          = 1'b0;
    enable         = 1'b0;
    next           = '0;
    head           = '0;
    stride_trigger = 1'b0;
    repeat (cycles) begin
      #1;
      checks++;
      if (push.valid !== '0 || trigger !== 1'b0) begin
        fail($sformatf(
             "cycle %0d: push_o.valid %b, trigger_o %b in reset", cycle, push.valid, trigger));
      end
      @(negedge clk);
      cycle++;
    end
    model_reset();
    next_last        = '0;
    head_last        = '0;
    next_stride_last = 1'b0;
    head_stride_last = 1'b0;
    enable_last      = 1'b1;
    rst_n            = 1'b1;
    num_resets++;
    if (stimulus.size() > 0) begin
      stimulus[0].gap = 0;
    end
    // The first cycle after reset is driven from this same edge
    drive();
    begin
      bit       trigger_expected;
      pf_push_t push_expected;
      model_cycle(trigger_expected, push_expected);
      #1;
      check_outputs(trigger_expected, push_expected);
    end
    @(posedge clk);
    next_last        = next;
    head_last        = head;
    next_stride_last = next_stride;
    head_stride_last = head_stride;
    enable_last      = enable;
    cycle++;
  endtask

  // ---------------------------------------------------------------------------
  // Directed streams
  // ---------------------------------------------------------------------------

  // Short streams whose lines were worked out by hand from the rules, so the
  // model is checked against figures that it did not produce. The first two
  // are the example of the specification, as written and with line 9 ahead
  // of line 7. Lines are counted from the start of a page and may run into
  // the page below it.
  typedef struct {
    string name;
    int    distance;
    int    stride_at;
    int    lines[$];
    int    wanted[$];
  } hand_case_t;

  task automatic directed_by_hand();
    hand_case_t cases[$];
    cases = '{
        '{"example", 32, -1, '{0, 1, 3, 4, 6, 7}, '{7, 9, 10, 12, 13, 15}},
        '{"example swapped", 32, -1, '{0, 1, 3, 4, 6, 9, 7}, '{7, 9, 10, 12, 13, 15}},
        '{"repeated lines", 32, -1, '{30, 31, 30, 31, 30, 31}, '{31, 30}},
        '{
            "three steps skipped",
            32,
            -1,
            '{0, 1, 2, 4, 5, 6, 10, 8, 9, 12},
            '{8, 9, 10, 12, 13, 14, 16, 17, 18}
        },
        '{"page below", 32, -1, '{9, 8, 6, 5, 3, 2, 0, -1}, '{2, 0, -3, -4, -6}},
        '{"stride restart", 32, 5, '{0, 1, 3, 4, 6, 7, 9}, '{7, 9, 10, 10, 12, 13}},
        '{"distance 2", 2, -1, '{0, 1, 3, 4, 6, 7}, '{7, 9, 10}}
    };
    foreach (cases[choice]) begin
      longint page;
      line_t  wanted[$];
      page         = some_page();
      distance_now = cases[choice].distance;
      offered_log.delete();
      queue_lines(pc_at($urandom_range(0, ENTRIES - 1)), page, cases[choice].lines, 3,
                  cases[choice].stride_at);
      drain();
      foreach (cases[choice].wanted[position]) begin
        wanted.push_back(line_t'(page * PAGE_LINES + cases[choice].wanted[position]));
      end
      checks++;
      if (offered_log != wanted) begin
        errors++;
        $error("%s: model offered %p, worked out by hand %p", cases[choice].name, offered_log,
               wanted);
      end
    end

    // Nothing at all at DISTANCE 0
    distance_now = 0;
    offered_log.delete();
    queue_lines(pc_at($urandom_range(0, ENTRIES - 1)), some_page(), '{0, 1, 3, 4, 6, 7, 9}, 3, -1);
    drain();
    checks++;
    if (offered_log.size() != 0) begin
      errors++;
      $error("distance 0: model offered %p", offered_log);
    end
  endtask

  // Each period with positive and negative steps, one load every four cycles
  // and back to back, across pages
  task automatic directed_periods();
    int patterns[$][$];
    patterns = '{
        '{1},
        '{1, 2},
        '{1, 1, 2},
        '{1, 1, 1, 2},
        '{3, -1, 2},
        '{-1},
        '{-1, -2},
        '{-2, -1, -1},
        '{-1, -1, -1, -3},
        '{5, -2, 7, 1}
    };
    foreach (patterns[pattern]) begin
      distance_now = 32;
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 20,
                patterns[pattern], 160, 3, 3, 0);
      drain();
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 40,
                patterns[pattern], 120, 0, 0, 0);
      drain();
    end
  endtask

  // Loads swapped by one and two places, so that rules 4 and 5 apply
  task automatic directed_swaps();
    int patterns[$][$];
    patterns = '{'{1, 2}, '{1, 1, 2}, '{1, 1, 1, 2}, '{3, -1, 2}, '{-2, -1}};
    foreach (patterns[pattern]) begin
      distance_now = 16;
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 8,
                patterns[pattern], 200, 0, 3, 25);
      drain();
    end
  endtask

  // A pattern that changes its period, then steps out of range
  task automatic directed_changes();
    item_t streams[$][$];
    item_t first[$];
    item_t second[$];
    item_t third[$];
    logic [PC_W-1:0] pc;
    longint start;
    pc = pc_at($urandom_range(0, ENTRIES - 1));
    start = some_page() * PAGE_LINES;
    distance_now = 24;
    make_stream(first, pc, start, '{1, 2}, 40, 0);
    make_stream(second, pc, start + 200, '{1, 1, 2}, 40, 0);
    make_stream(third, pc, start + 300, '{2, 2, 1, 3}, 40, 0);
    streams = '{first, second, third};
    foreach (streams[stream]) begin
      item_t one[$][$];
      one = '{streams[stream]};
      queue_streams(one, 1, 2);
    end
    drain();

    // Steps at the edges of the history's range, in and out
    queue_one(pc, some_page() * PAGE_LINES, '{63, -62}, 30, 1, 1, 0);
    queue_one(pc, some_page() * PAGE_LINES + 63, '{-64, 63}, 30, 1, 1, 0);
    queue_one(pc, some_page() * PAGE_LINES, '{64, 1, 1}, 30, 1, 1, 0);
    queue_one(pc, some_page() * PAGE_LINES + 63, '{-65, 2, 2}, 30, 1, 1, 0);
    queue_one(pc, some_page() * PAGE_LINES, '{100, -3, 1}, 30, 1, 1, 0);
    drain();
  endtask

  // Page edges and short distances
  task automatic directed_edges();
    int distances[$];
    distances = '{0, 1, 2, 3, 5, 63};
    foreach (distances[choice]) begin
      distance_now = distances[choice];
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 50, '{-1, -2}, 80,
                2, 2, 0);
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 10, '{1, 3}, 80,
                0, 1, 0);
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 30, '{-20, 25},
                40, 1, 1, 0);
      drain();
    end

    // DISTANCE changed under a running stream
    distance_now = 40;
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES, '{1, 2}, 150, 1, 1,
              0);
    repeat (150) begin
      tick();
      if ($urandom_range(0, 19) == 0) distance_now = $urandom_range(0, 8);
    end
    drain();
  endtask

  // Lines that repeat inside one trigger
  task automatic directed_duplicates();
    distance_now = 32;
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 30, '{1, -1}, 40, 1,
              1, 0);
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 30, '{2, -1, -1},
              40, 1, 1, 0);
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 30, '{3, -3}, 40, 0,
              2, 0);
    drain();

    // Patterns that stay in place run up to the largest DISTANCE
    distance_now = MAX_DISTANCE;
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 30, '{1, -1}, 60, 1,
              1, 0);
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES + 30, '{5, -2, -3},
              60, 0, 2, 0);
    drain();
  endtask

  // PCs that share an entry: one PC and its odd neighbour, and a tag conflict
  task automatic directed_sharing();
    item_t streams[$][$];
    item_t loads[$];
    int unsigned index;
    logic [PC_W-1:0] pc;
    logic [PC_W-1:0] other;
    index = $urandom_range(0, ENTRIES - 1);
    pc    = pc_at(index);
    do other = pc_at(index); while (model_tag(other) == model_tag(pc));
    distance_now = 20;

    make_stream(loads, pc & ~PC_W'(1), some_page() * PAGE_LINES, '{1, 2}, 60, 0);
    streams.push_back(loads);
    make_stream(loads, pc | PC_W'(1), some_page() * PAGE_LINES, '{1, 2}, 60, 0);
    streams.push_back(loads);
    queue_streams(streams, 0, 2);
    drain();

    streams.delete();
    make_stream(loads, pc, some_page() * PAGE_LINES, '{1, 1, 2}, 60, 0);
    streams.push_back(loads);
    make_stream(loads, other, some_page() * PAGE_LINES, '{2, 1}, 20, 0);
    streams.push_back(loads);
    queue_streams(streams, 0, 3);
    drain();
  endtask

  // Drops of the enable: one cycle and longer, by the engine and by ENABLE,
  // and one exactly in the cycle a trained load is at the head
  task automatic directed_drops();
    logic [PC_W-1:0] pc;
    pc = pc_at($urandom_range(0, ENTRIES - 1));
    distance_now = 32;
    for (int round = 0; round < 8; round++) begin
      queue_one(pc, some_page() * PAGE_LINES + 4, '{1, 2}, 40, 1, 1, 0);
      repeat ($urandom_range(20, 60)) tick();
      if (round % 2 == 0) select_off_cycles = (round < 4) ? 1 : $urandom_range(2, 8);
      else queue_off_cycles = (round < 4) ? 1 : $urandom_range(2, 8);
      drain();
    end

    // A drop in the head cycle, so that the update in the next cycle finds
    // the table invalid
    for (int round = 0; round < 4; round++) begin
      longint start;
      start = some_page() * PAGE_LINES + 4;
      queue_one(pc, start, '{1, 2}, 20, 2, 2, 0);
      drain();
      queue_one(pc, start + 30, '{1, 2}, 20, 2, 2, 0);
      stimulus[0].gap = 0;
      tick();
      if (round % 2 == 0) select_off_cycles = 1;
      else queue_off_cycles = 1;
      drain();
    end
  endtask

  // The stride engine's triggers take loads of a running pattern
  task automatic directed_stride();
    distance_now   = 32;
    stride_percent = 20;
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES, '{1, 2}, 120, 0, 3,
              0);
    queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES, '{1, 1, 1, 2}, 120,
              0, 3, 10);
    drain();
    stride_percent = 0;
  endtask

  // Reset in mid-training with a load in the first cycle after it
  task automatic directed_reset();
    distance_now = 32;
    for (int round = 0; round < 3; round++) begin
      queue_one(pc_at($urandom_range(0, ENTRIES - 1)), some_page() * PAGE_LINES, '{1, 2}, 60, 0, 2,
                0);
      repeat ($urandom_range(20, 80)) tick();
      hold_reset($urandom_range(1, 3));
      drain();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random training streams
  // ---------------------------------------------------------------------------

  function automatic int some_delta();
    int delta;
    case ($urandom_range(
        0, 9
    ))
      0:       delta = $urandom_range(0, 127) - 64;
      1:       delta = $urandom_range(0, 1) ? 63 : -64;
      default: delta = $urandom_range(1, 4) * ($urandom_range(0, 2) == 0 ? -1 : 1);
    endcase
    return (delta == 0) ? 1 : delta;
  endfunction

  task automatic random_phase();
    item_t       streams     [$][$];
    int unsigned num_streams;
    int unsigned index;
    int unsigned gap_max;
    num_streams = $urandom_range(1, 5);
    index = $urandom_range(0, ENTRIES - 1);
    gap_max = $urandom_range(0, 1) ? $urandom_range(0, 2) : $urandom_range(3, 8);
    distance_now = ($urandom_range(0, 3) == 0) ? $urandom_range(0, 6) : $urandom_range(8, 63);

    stride_percent = $urandom_range(0, 2) == 0 ? 0 : $urandom_range(1, 10);
    select_drop_percent = $urandom_range(0, 1) ? 0 : $urandom_range(1, 6);
    enable_drop_percent = $urandom_range(0, 1) ? 0 : $urandom_range(1, 4);
    distance_change_percent = $urandom_range(0, 1) ? 0 : $urandom_range(1, 20);

    for (int unsigned stream = 0; stream < num_streams; stream++) begin
      item_t                  loads  [$];
      int                     pattern[$];
      logic        [PC_W-1:0] pc;
      longint                 start;
      int unsigned            count;
      pattern.delete();
      repeat ($urandom_range(1, 4)) pattern.push_back(some_delta());
      // Streams of one phase often meet at one index
      pc    = ($urandom_range(0, 2) == 0) ? pc_at(index) : pc_at($urandom_range(0, ENTRIES - 1));
      start = some_page() * PAGE_LINES + $urandom_range(0, PAGE_LINES - 1);
      // Now and then a stream runs over the end of the 64 KB window of last
      if ($urandom_range(0, 7) == 0) start = (start | longint'(LAST_LINES - 1)) - 40;
      count = $urandom_range(20, 160);
      make_stream(loads, pc, start, pattern, count, $urandom_range(0, 1) ? 0 : $urandom_range(5, 30
                  ));
      // A few loads of random lines in between
      if ($urandom_range(0, 3) == 0) begin
        repeat ($urandom_range(
            1, 4
        )) begin
          loads.insert($urandom_range(0, loads.size()),
                       '{
                           load: load_at(pc, some_page() * PAGE_LINES + $urandom_range(0, 63)),
                           gap: 0,
                           stride: 0
                       });
        end
      end
      streams.push_back(loads);
    end
    queue_streams(streams, 0, gap_max);
    drain();
    quiet_controls();
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    bit          missed;

    errors = 0;
    checks = 0;
    cycle  = 0;
    clear_counts();
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
    end else begin
      seed = 0;
    end
    trace = $test$plusargs("TRACE");
    quiet_controls();
    distance_now   = 32;
    rst_n          = 1'b0;
    enable         = 1'b0;
    distance       = '0;
    next           = '0;
    head           = '0;
    stride_trigger = 1'b0;
    hold_reset(3);

    directed_by_hand();
    directed_periods();
    directed_swaps();
    directed_changes();
    directed_edges();
    directed_duplicates();
    directed_sharing();
    directed_drops();
    directed_stride();
    directed_reset();
    for (int phase = 0; phase < RANDOM_PHASES; phase++) begin
      random_phase();
      if (phase % 40 == 39) begin
        hold_reset($urandom_range(1, 3));
      end
    end

    // Cover points of the unit, then the cases the stimulus must reach
    missed = 1'b0;
    for (int period = 1; period <= 4; period++) begin
      if (num_period_triggers[period] == 0) begin
        fail($sformatf("cover point missed: trigger at period %0d", period));
      end
    end
    if (num_on_pattern == 0) fail("cover point missed: on the pattern (rule 3)");
    if (num_own_period == 0) fail("cover point missed: own period kept over a smaller one");
    if (num_skipped[2] == 0) fail("cover point missed: steps skipped, r = 2 (rule 4)");
    if (num_skipped[3] == 0) fail("cover point missed: steps skipped, r = 3 (rule 4)");
    if (num_passed == 0) fail("cover point missed: passed line (rule 5)");
    if (num_stride_restart == 0) fail("cover point missed: restart by stride_trigger_i");
    for (int gap = 1; gap <= 3; gap++) begin
      if (num_bypass[gap] == 0) missed = 1'b1;
    end
    if (num_conflicts == 0 || num_same_line == 0 || num_out_of_range == 0 || num_no_period == 0
        || num_period_change == 0 || num_crossed == 0 || num_page_cut == 0
        || num_distance_cut == 0 || num_duplicates == 0 || num_discarded == 0
        || num_relearned == 0 || num_drop_before_update == 0 || num_wrap_compare == 0
        || num_full_runs == 0
        || num_lines == 0) begin
      missed = 1'b1;
    end
    if (missed) begin
      fail("a case of the stimulus was never reached");
    end

    $display("tb_pf_delta: ENTRIES %0d, seed %0d, %0d cycles, %0d checks, %0d lines offered",
             ENTRIES, seed, cycle, checks, num_lines);
    $display("tb_pf_delta: %0d updates, %0d new entries, %0d conflicts, %0d same line",
             num_updates, num_new_entries, num_conflicts, num_same_line);
    $display("tb_pf_delta: triggers at period 1 to 4: %0d %0d %0d %0d", num_period_triggers[1],
             num_period_triggers[2], num_period_triggers[3], num_period_triggers[4]);
    $display("tb_pf_delta: %0d on the pattern, %0d own period, %0d/%0d skipped r=2/3, %0d passed",
             num_on_pattern, num_own_period, num_skipped[2], num_skipped[3], num_passed);
    $display("tb_pf_delta: %0d out of range, %0d without period, %0d period changes",
             num_out_of_range, num_no_period, num_period_change);
    $display("tb_pf_delta: %0d crossed, %0d/%0d cut by page/distance, %0d repeated lines",
             num_crossed, num_page_cut, num_distance_cut, num_duplicates);
    $display("tb_pf_delta: %0d stride triggers, %0d of them on a delta trigger",
             num_stride_triggers, num_stride_restart);
    $display("tb_pf_delta: %0d triggers discarded, %0d entries learnt again, %0d resets",
             num_discarded, num_relearned, num_resets);
    $display("tb_pf_delta: %0d updates in the cycle after a drop", num_drop_before_update);
    $display("tb_pf_delta: same index 1/2/3 cycles apart: %0d %0d %0d", num_bypass[1],
             num_bypass[2], num_bypass[3]);
    $display("tb_pf_delta: %0d passed lines found only modulo 1024, %0d runs at ahead %0d",
             num_wrap_compare, num_full_runs, MAX_DISTANCE);
    if (checks == 0) begin
      fail("nothing was checked");
    end
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_pf_delta: %0d failures", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
