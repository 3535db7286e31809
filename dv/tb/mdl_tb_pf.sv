// Reference model of the prefetcher: training queue, stride and delta tables, prefetch queue and forced slots
package mdl_tb_pf_pkg;
  import mdl_pkg::*;
  import mdl_tb_pkg::*;

  localparam int PF_TABLE_ENTRIES = 1024;
  localparam int PF_TRAIN_ENTRIES = 8;
  localparam int PF_DEGREE = 3;
  localparam int PF_FORCE_WAIT = 3;
  localparam int PF_FORCE_PERIOD = 2;
  localparam int PF_STALE_WAIT = 64;
  localparam int PF_HISTORY = 16;
  localparam int PF_DISTANCE_RESET = 32;
  localparam int PAGE_BYTES = 4096;
  localparam int PF_MATCH_STRIDES = 4;
  localparam int PF_BEHIND_STRIDES = 32;

  // Delta table
  localparam int PF_DELTA_ENTRIES = 128;
  localparam int PF_DELTA_HISTORY = 6;
  localparam int PF_DELTA_PERIODS = 4;
  localparam int PF_DELTA_MIN = -64;
  localparam int PF_DELTA_MAX = 63;
  localparam int PAGE_LINES = 64;
  localparam int LOW_LINES = 1024;  // a[15:6]

  // PF_CTRL.ENGINE
  localparam int PF_ENGINE_STRIDE = 0;
  localparam int PF_ENGINE_DELTA = 1;
  localparam int PF_ENGINE_BOTH = 2;

  // A port's ready falls for a forced slot at most once in this many cycles
  localparam int PF_PORT_SPACING = PF_FORCE_PERIOD * NUM_LD_PORTS;

  // Counters added with the prefetcher, by index
  localparam int CNT_INDEX_PF_TRAIN_DROP = 13;
  localparam int CNT_INDEX_PF_STALE = 14;
  localparam int CNT_INDEX_PF_ISSUE = 15;
  localparam int CNT_INDEX_PF_FORCED = 16;
  localparam int CNT_INDEX_PF_STRIDE_LINES = 17;
  localparam int CNT_INDEX_PF_DELTA_LINES = 18;

  // The engine that sent a trigger's lines
  typedef enum int {
    PF_BY_STRIDE,
    PF_BY_DELTA
  } pf_source_e;

  // Rules of the delta table, numbered as in the specification
  typedef enum int {
    DELTA_NONE,
    DELTA_ALLOCATE,
    DELTA_SAME,
    DELTA_ON_PATTERN,
    DELTA_SKIPPED,
    DELTA_PASSED,
    DELTA_OTHER
  } pf_delta_rule_e;

  typedef struct {
    bit valid;
    int tag;
    int last;
    int stride;
    int conf;
    int ahead;
    int front;
  } pf_entry_t;

  typedef struct {
    bit valid;
    int tag;
    int last;
    int history[PF_DELTA_HISTORY];  // h0 first
    int count;  // valid deltas
    int period;  // 0 for none
    int ahead;
    int front;
    int phase;
  } pf_delta_entry_t;

  typedef struct {
    logic [PC_W-1:0] pc;
    paddr_t          paddr;
    longint          accept;
    int              port;
  } pf_train_t;

  typedef struct {
    longint line;
    longint arrive;  // cycle at whose end it entered the prefetch queue
  } pf_line_t;

  // A line taken into a lane: S0 in cycle at, decided in S3 at at + 3
  typedef struct {
    longint line;
    longint at;
    int     lane;
    bit     forced;
  } pf_take_t;

  typedef struct {
    longint at;
    bit     enable;
    int     distance;
    int     engine;
  } pf_ctrl_t;

  // One update of the delta table, in its update cycle
  typedef struct {
    longint          at;
    logic [PC_W-1:0] pc;
    int              line;
    pf_delta_rule_e  rule;
    int              moved;  // r of rules 3 and 4
    int              period;  // after the update
    bit              trigger;
    bit              own_period;  // rule 3 where the new history shows a smaller period
    bit              stride_trigger;  // both engines on and the stride update a trigger
  } pf_delta_update_t;

  class mdl_tb_pf;
    int pfq_entries;
    int delta_entries;
    int delta_index_w;
    bit enable;
    int distance;
    int engine;
    pf_ctrl_t ctrl_q[$];

    pf_entry_t stride_table[PF_TABLE_ENTRIES];
    pf_delta_entry_t delta_table[];
    pf_train_t offer[longint][$];  // training loads by the cycle they are offered
    pf_train_t train_q[$];
    pf_train_t updating;  // left the training queue in the cycle before
    bit updating_valid;
    longint trigger_lines[longint][$];  // lines by the cycle they are offered to the queue
    pf_source_e trigger_source[longint];
    pf_line_t pfq[$];
    int head_wait;

    bit force_next;
    int force_port;
    longint last_forced;
    int next_port;
    longint last_forced_on[NUM_LD_PORTS];  // last forced cycle of each port
    longint last_offer_on[NUM_LD_PORTS];  // last training offer of each port's lane

    // Results
    int train_drops;
    int queue_drops;
    int stale_drops;
    int issued;
    int forced;
    pf_take_t taken[$];
    longint forced_at[$];
    int forced_port_at[longint];
    longint offered_lines[$];
    longint offered_at[$];
    pf_source_e offered_by[$];
    int stride_lines;
    int delta_lines;
    pf_delta_update_t delta_updates[$];

    // Events of the cycle that has just ended, for the bench's cover points
    bit seen_period[PF_DELTA_PERIODS+1];
    bit seen_own_period;
    bit seen_skipped[4];
    bit seen_passed;
    bit seen_stride_wins;
    bit seen_delta_wins;

    function new(int pfq_entries, int delta_entries = PF_DELTA_ENTRIES);
      this.pfq_entries = pfq_entries;
      this.delta_entries = delta_entries;
      delta_index_w = $clog2(delta_entries);
      delta_table = new[delta_entries];
      reset();
    endfunction

    // Reset of the cache: every counter, register and queue
    function void reset();
      enable = 1'b1;
      distance = PF_DISTANCE_RESET;
      engine = PF_ENGINE_STRIDE;
      ctrl_q.delete();
      last_forced = -1000;
      next_port = 0;
      foreach (last_forced_on[p]) last_forced_on[p] = -1000;
      foreach (last_offer_on[p]) last_offer_on[p] = -1000;
      force_next = 1'b0;
      clear_state();
      clear_counts();
      taken.delete();
      forced_at.delete();
      forced_port_at.delete();
      offered_lines.delete();
      offered_at.delete();
      offered_by.delete();
      delta_updates.delete();
    endfunction

    function void clear_counts();
      train_drops = 0;
      queue_drops = 0;
      stale_drops = 0;
      issued = 0;
      forced = 0;
      stride_lines = 0;
      delta_lines = 0;
    endfunction

    function void clear_state();
      clear_stride();
      clear_delta();
      offer.delete();
      train_q.delete();
      updating_valid = 1'b0;
      trigger_lines.delete();
      trigger_source.delete();
      pfq.delete();
      head_wait = 0;
    endfunction

    // An engine that is not selected: its table and its triggers in flight
    function void clear_engine_lines(pf_source_e source);
      longint cycles[$];
      foreach (trigger_source[c]) if (trigger_source[c] == source) cycles.push_back(c);
      foreach (cycles[i]) begin
        trigger_lines.delete(cycles[i]);
        trigger_source.delete(cycles[i]);
      end
    endfunction

    function void clear_stride();
      foreach (stride_table[i]) stride_table[i].valid = 1'b0;
    endfunction

    function void clear_delta();
      foreach (delta_table[i]) delta_table[i].valid = 1'b0;
    endfunction

    function bit stride_on(int setting);
      return setting != PF_ENGINE_DELTA;
    endfunction

    function bit delta_on(int setting);
      return setting != PF_ENGINE_STRIDE;
    endfunction

    // A PF_CTRL write takes effect in the cycle after its access phase
    function void write_ctrl(logic [31:0] value, longint effective);
      pf_ctrl_t ctrl;
      ctrl.at = effective;
      ctrl.enable = value[0];
      ctrl.distance = int'(value[13:8]);
      ctrl.engine = (value[17:16] == 2'd3) ? PF_ENGINE_BOTH : int'(value[17:16]);
      ctrl_q.push_back(ctrl);
    endfunction

    // A load accepted at a port; those whose translation hit train in t+2
    function void load_accepted(longint at, int port, logic [PC_W-1:0] pc, paddr_t paddr,
                                bit translated);
      pf_train_t load;
      if (!translated) return;
      load.pc = pc;
      load.paddr = paddr;
      load.accept = at;
      load.port = port;
      offer[at+2].push_back(load);
    endfunction

    function int table_index(logic [PC_W-1:0] pc);
      return int'(pc[10:1] ^ {5'b0, pc[15:11]});
    endfunction

    function int signed16(int value);
      value = value & 16'hffff;
      return (value >= 32768) ? value - 65536 : value;
    endfunction

    // One training load applied to the stride table; lines of a trigger in order
    function void train(pf_train_t load, int use_distance, output longint lines[$],
                        output bit triggered);
      int index;
      int tag;
      int offset;
      int low;
      int delta;
      int back;
      int match;
      bit behind;
      pf_entry_t entry;
      lines.delete();
      triggered = 1'b0;
      index = table_index(load.pc);
      tag = int'(load.pc[15:11]);
      offset = int'(load.paddr[PAGE_OFF_W-1:0]);
      low = int'(load.paddr[15:0]);
      entry = stride_table[index];
      if (!entry.valid || entry.tag != tag) begin
        entry.valid = 1'b1;
        entry.tag = tag;
        entry.last = low;
        entry.stride = 0;
        entry.conf = 0;
        entry.ahead = 0;
        entry.front = offset;
        stride_table[index] = entry;
        return;
      end
      delta = signed16(low - entry.last);
      back  = signed16(entry.last - low);
      if (delta == 0) return;

      // Ahead by one to four strides, the smallest that fits
      match = 0;
      if (entry.stride != 0) begin
        for (int m = PF_MATCH_STRIDES; m >= 1; m--) if (delta == signed16(m * entry.stride)) match = m;
      end

      // Behind by up to 32 strides, the product saturated to 16 bits
      behind = 1'b0;
      if (match == 0 && entry.stride != 0) begin
        int reach;
        reach = PF_BEHIND_STRIDES * entry.stride;
        if (reach > 32767) reach = 32767;
        if (reach < -32768) reach = -32768;
        behind = (entry.stride > 0) ? (back > 0 && back <= reach) : (back >= reach && back < 0);
      end

      if (match > 0) begin
        int old_last;
        old_last = entry.last;
        if (entry.conf < 3) entry.conf++;
        entry.last = low;
        if (entry.conf >= 2) begin
          triggered = 1'b1;
          trigger(entry, old_last, low, match, load.paddr, use_distance, lines);
        end else begin
          entry.ahead = 0;
        end
      end else if (behind) begin
        return;
      end else if (entry.conf > 0) begin
        entry.conf--;
        entry.last = low;
        entry.ahead = 0;
      end else begin
        entry.stride = (delta >= -2048 && delta <= 2047) ? delta : 0;
        entry.last = low;
        entry.ahead = 0;
      end
      stride_table[index] = entry;
    endfunction

    function void trigger(inout pf_entry_t entry, input int last, int low, int match,
                          paddr_t paddr, int use_distance, output longint lines[$]);
      int step;
      bit crossed;
      int moved;
      int base;
      int start;
      int sent;
      lines.delete();
      step = entry.stride;
      if (step > -64 && step < 64) step = (step < 0) ? -64 : 64;
      crossed = (low >> PAGE_OFF_W) != (last >> PAGE_OFF_W);
      if (entry.stride >= 64 || entry.stride <= -64) moved = match;
      else if (entry.stride > 0) moved = (low >> LINE_OFF_W) - (last >> LINE_OFF_W);
      else moved = (last >> LINE_OFF_W) - (low >> LINE_OFF_W);
      base  = (crossed || entry.ahead <= moved) ? 0 : entry.ahead - moved;
      start = (base > 0) ? entry.front : low % PAGE_BYTES;
      sent  = 0;
      for (int k = 1; k <= PF_DEGREE; k++) begin
        int target;
        target = start + k * step;
        if (target < 0 || target >= PAGE_BYTES || base + k > use_distance) break;
        lines.push_back(longint'(paddr[PA_W-1:PAGE_OFF_W]) * (PAGE_BYTES / 64) + longint'(target / 64));
        sent++;
      end
      entry.ahead = base + sent;
      entry.front = start + sent * step;
    endfunction

    // Delta table: index and tag from the PC, W index bits
    function int delta_index(logic [PC_W-1:0] pc);
      int low;
      int high;
      low  = (int'(pc) >> 1) & ((1 << delta_index_w) - 1);
      high = (int'(pc) >> (delta_index_w + 1)) & ((1 << delta_index_w) - 1);
      return low ^ high;
    endfunction

    function int delta_tag(logic [PC_W-1:0] pc);
      return int'(pc) >> (delta_index_w + 1);
    endfunction

    function int signed10(int value);
      value = value & (LOW_LINES - 1);
      return (value >= LOW_LINES / 2) ? value - LOW_LINES : value;
    endfunction

    function int modulo(int value, int base);
      return ((value % base) + base) % base;
    endfunction

    // h((p-k) mod p): the k-th step after last of a locked entry
    function int pattern_step(pf_delta_entry_t entry, int k);
      return entry.history[modulo(entry.period - k, entry.period)];
    endfunction

    function void shift_in(inout pf_delta_entry_t entry, input int delta);
      for (int i = PF_DELTA_HISTORY - 1; i > 0; i--) entry.history[i] = entry.history[i-1];
      entry.history[0] = delta;
      if (entry.count < PF_DELTA_HISTORY) entry.count++;
    endfunction

    function int smallest_period(pf_delta_entry_t entry);
      for (int p = 1; p <= PF_DELTA_PERIODS; p++) begin
        if (entry.count < p + 2) continue;
        if (entry.history[p+1] == entry.history[1] && entry.history[p] == entry.history[0])
          return p;
      end
      return 0;
    endfunction

    // Rule 5: one of the lines the pattern passed before last, compared on a[15:6]
    function bit passed_line(pf_delta_entry_t entry, int line);
      int passed;
      passed = entry.last;
      for (int i = 0; i < entry.count; i++) begin
        passed -= entry.history[i];
        if (modulo(passed, LOW_LINES) == line) return 1'b1;
      end
      return 1'b0;
    endfunction

    // The run of a delta trigger, with last and ahead as they were before the update
    function void delta_run(inout pf_delta_entry_t entry, input int old_last, int old_ahead,
                            int moved, bit restart, paddr_t paddr, int use_distance,
                            output longint lines[$]);
      int page_line;
      bit crossed;
      int base;
      int start;
      int target;
      int reached;
      int seen[$];
      lines.delete();
      page_line = int'(paddr[PAGE_OFF_W-1:LINE_OFF_W]);
      crossed = int'(paddr[15:PAGE_OFF_W]) != ((old_last >> 6) & 15);
      base = (crossed || restart || old_ahead <= moved) ? 0 : old_ahead - moved;
      start = (base > 0) ? entry.front : page_line;
      target = start;
      reached = 0;
      entry.front = start;
      for (int k = 1; k <= PF_DEGREE; k++) begin
        bit repeated;
        target += pattern_step(entry, base + k);
        if (target < 0 || target >= PAGE_LINES || base + k > use_distance) break;
        reached++;
        entry.front = target;
        repeated = (target == page_line);
        foreach (seen[i]) if (seen[i] == target) repeated = 1'b1;
        seen.push_back(target);
        if (!repeated)
          lines.push_back(longint'(paddr[PA_W-1:PAGE_OFF_W]) * PAGE_LINES + longint'(target));
      end
      entry.ahead = base + reached;
      entry.phase = (base + reached) % entry.period;
    endfunction

    // One training load applied to the delta table
    function void delta_train(pf_train_t load, int use_distance, output longint lines[$],
                              output pf_delta_update_t update);
      int index;
      int tag;
      int line;
      int page_line;
      int delta;
      int steps[PF_DEGREE+1];
      int moved;
      int old_last;
      int old_ahead;
      pf_delta_entry_t entry;
      lines.delete();
      index = delta_index(load.pc);
      tag = delta_tag(load.pc);
      line = int'(load.paddr[15:LINE_OFF_W]);
      page_line = int'(load.paddr[PAGE_OFF_W-1:LINE_OFF_W]);
      entry = delta_table[index];
      update.pc = load.pc;
      update.line = line;
      update.moved = 0;
      update.trigger = 1'b0;
      update.own_period = 1'b0;
      update.stride_trigger = 1'b0;

      if (!entry.valid || entry.tag != tag) begin
        entry.valid = 1'b1;
        entry.tag = tag;
        entry.last = line;
        entry.count = 0;
        foreach (entry.history[i]) entry.history[i] = 0;
        entry.period = 0;
        entry.ahead = 0;
        entry.front = page_line;
        entry.phase = 0;
        delta_table[index] = entry;
        update.rule = DELTA_ALLOCATE;
        update.period = 0;
        return;
      end
      update.period = entry.period;
      delta = signed10(line - entry.last);
      if (delta == 0) begin
        update.rule = DELTA_SAME;
        return;
      end

      // On the pattern, steps skipped, passed
      moved = 0;
      if (entry.period > 0) begin
        for (int k = 1; k <= PF_DEGREE; k++) steps[k] = pattern_step(entry, k);
        if (delta == steps[1]) moved = 1;
        else if (entry.period >= 2 && delta == signed10(steps[1] + steps[2])) moved = 2;
        else if (entry.period >= 2 && delta == signed10(steps[1] + steps[2] + steps[3])) moved = 3;
        if (moved == 0 && passed_line(entry, line)) begin
          update.rule = DELTA_PASSED;
          return;
        end
      end

      old_last  = entry.last;
      old_ahead = entry.ahead;
      entry.last = line;
      if (moved > 0) begin
        for (int k = 1; k <= moved; k++) shift_in(entry, steps[k]);
        update.rule = (moved == 1) ? DELTA_ON_PATTERN : DELTA_SKIPPED;
        update.moved = moved;
        update.own_period = moved == 1 && smallest_period(entry) != 0 &&
            smallest_period(entry) < entry.period;
        update.trigger = 1'b1;
        delta_run(entry, old_last, old_ahead, moved, 1'b0, load.paddr, use_distance, lines);
      end else begin
        update.rule = DELTA_OTHER;
        if (delta < PF_DELTA_MIN || delta > PF_DELTA_MAX) begin
          entry.count = 0;
          entry.period = 0;
        end else begin
          shift_in(entry, delta);
          entry.period = smallest_period(entry);
        end
        if (entry.period > 0) begin
          update.trigger = 1'b1;
          delta_run(entry, old_last, old_ahead, 0, 1'b1, load.paddr, use_distance, lines);
        end else begin
          entry.ahead = 0;
          entry.front = page_line;
          entry.phase = 0;
        end
      end
      update.period = entry.period;
      delta_table[index] = entry;
    endfunction

    // One load from the training queue, updated in cycle at in each selected engine
    function void update_entries(pf_train_t load, pf_ctrl_t ctrl, longint at);
      longint stride_found[$];
      longint delta_found[$];
      bit stride_trigger;
      pf_delta_update_t update;
      stride_trigger = 1'b0;
      update.trigger = 1'b0;
      if (stride_on(ctrl.engine)) train(load, ctrl.distance, stride_found, stride_trigger);
      if (delta_on(ctrl.engine)) begin
        delta_train(load, ctrl.distance, delta_found, update);
        update.at = at;
        update.stride_trigger = stride_trigger;
        delta_updates.push_back(update);
        if (update.trigger && update.period > 0) seen_period[update.period] = 1'b1;
        if (update.own_period) seen_own_period = 1'b1;
        if (update.rule == DELTA_SKIPPED) seen_skipped[update.moved] = 1'b1;
        if (update.rule == DELTA_PASSED) seen_passed = 1'b1;
      end

      // With both engines on, a stride trigger goes first, and a delta trigger
      // that loses to it restarts its run
      if (stride_trigger) begin
        if (delta_on(ctrl.engine) && update.trigger) begin
          int index;
          index = delta_index(load.pc);
          delta_table[index].ahead = 0;
          delta_table[index].front = int'(load.paddr[PAGE_OFF_W-1:LINE_OFF_W]);
          delta_table[index].phase = 0;
          seen_stride_wins = 1'b1;
        end
        if (stride_found.size() > 0) begin
          trigger_lines[at+2] = stride_found;
          trigger_source[at+2] = PF_BY_STRIDE;
        end
      end else if (update.trigger) begin
        if (stride_on(ctrl.engine)) seen_delta_wins = 1'b1;
        if (delta_found.size() > 0) begin
          trigger_lines[at+2] = delta_found;
          trigger_source[at+2] = PF_BY_DELTA;
        end
      end
    endfunction

    function void apply_ctrl(longint at);
      while (ctrl_q.size() > 0 && ctrl_q[0].at <= at) begin
        pf_ctrl_t ctrl;
        ctrl = ctrl_q.pop_front();
        enable = ctrl.enable;
        distance = ctrl.distance;
        engine = ctrl.engine;
      end
    endfunction

    // The port of a forced cycle, or -1 for none: from the port after the last
    // forced one, the first whose lane offered no load for training in the
    // 63 cycles before the decision, passing over any port forced in the
    // five cycles before. Only with no such idle port at all may a busy one be
    // forced.
    function int forced_port(longint at);
      bit any_idle;
      any_idle = 1'b0;
      for (int k = 0; k < NUM_LD_PORTS; k++) begin
        int p;
        p = (next_port + k) % NUM_LD_PORTS;
        if (at - last_offer_on[p] < 65) continue;
        any_idle = 1'b1;
        if (at - last_forced_on[p] >= PF_PORT_SPACING) return p;
      end
      if (any_idle) return -1;
      for (int k = 0; k < NUM_LD_PORTS; k++) begin
        int p;
        p = (next_port + k) % NUM_LD_PORTS;
        if (at - last_forced_on[p] >= PF_PORT_SPACING) return p;
      end
      return -1;
    endfunction

    function void note_offers(longint at);
      pf_train_t loads[$];
      if (!offer.exists(at)) return;
      loads = offer[at];
      foreach (loads[i]) last_offer_on[loads[i].port] = at;
    endfunction

    function bit held_line(longint line);
      foreach (pfq[i]) if (pfq[i].line == line) return 1'b1;
      return 1'b0;
    endfunction

    // The cycle that has just ended. valid holds the load ports' valids in it,
    // and room says whether the limits let a prefetch-class miss through.
    function void step(longint at, logic [NUM_LD_PORTS-1:0] valid, bit room);
      int train_start;
      int queue_start;
      pf_line_t held[$];
      bit head_offered;
      bit forced_now;
      int wait_now;
      apply_ctrl(at);
      foreach (seen_period[p]) seen_period[p] = 1'b0;
      foreach (seen_skipped[r]) seen_skipped[r] = 1'b0;
      seen_own_period = 1'b0;
      seen_passed = 1'b0;
      seen_stride_wins = 1'b0;
      seen_delta_wins = 1'b0;

      // Forced slot decided at the end of the cycle before
      forced_now = force_next;
      force_next = 1'b0;
      if (forced_now) begin
        forced++;
        forced_at.push_back(at);
        forced_port_at[at] = force_port;
        last_forced = at;
        last_forced_on[force_port] = at;
      end

      if (!enable) begin
        pf_train_t later[longint][$];
        note_offers(at);
        foreach (offer[c]) if (c > at) later[c] = offer[c];
        clear_state();
        offer = later;
        return;
      end

      // An engine left out by ENGINE
      if (!stride_on(engine)) begin
        clear_stride();
        clear_engine_lines(PF_BY_STRIDE);
      end
      if (!delta_on(engine)) begin
        clear_delta();
        clear_engine_lines(PF_BY_DELTA);
      end

      // Lane slots
      held = pfq;
      queue_start = pfq.size();
      head_offered = pfq.size() > 0 && pfq[0].arrive < at;
      wait_now = head_wait;
      if (head_offered) begin
        int lane;
        lane = -1;
        if (forced_now) begin
          lane = force_port;
        end else begin
          for (int p = NUM_LD_PORTS - 1; p >= 0; p--) if (!valid[p]) lane = p;
        end
        if (lane >= 0) begin
          pf_take_t take;
          take.line = pfq[0].line;
          take.at = at;
          take.lane = lane;
          take.forced = forced_now;
          taken.push_back(take);
          issued++;
          void'(pfq.pop_front());
          head_wait = 0;
        end else if (wait_now >= PF_STALE_WAIT - 1) begin
          stale_drops++;
          void'(pfq.pop_front());
          head_wait = 0;
        end else begin
          head_wait = wait_now + 1;
        end
      end

      // Forced slot for the next cycle
      if ((queue_start >= 2 || (head_offered && wait_now >= PF_FORCE_WAIT)) &&
          at - last_forced >= PF_FORCE_PERIOD - 1 && room) begin
        force_port = forced_port(at + 1);
        if (force_port >= 0) begin
          force_next = 1'b1;
          next_port  = (force_port + 1) % NUM_LD_PORTS;
        end
      end
      note_offers(at);

      // Both tables take the load that left the training queue in the cycle
      // before, under this cycle's PF_CTRL
      if (updating_valid) begin
        pf_ctrl_t ctrl;
        ctrl.at = at;
        ctrl.enable = enable;
        ctrl.distance = distance;
        ctrl.engine = engine;
        update_entries(updating, ctrl, at);
        updating_valid = 1'b0;
      end
      train_start = train_q.size();
      if (train_q.size() > 0) begin
        updating = train_q.pop_front();
        updating_valid = 1'b1;
      end

      // Training queue intake, in port order
      if (offer.exists(at)) begin
        pf_train_t loads[$];
        int count;
        loads = offer[at];
        count = 0;
        for (int p = 0; p < NUM_LD_PORTS; p++) begin
          foreach (loads[i]) begin
            if (loads[i].port != p) continue;
            if (train_start + count < PF_TRAIN_ENTRIES) train_q.push_back(loads[i]);
            else train_drops++;
            count++;
          end
        end
        offer.delete(at);
      end

      // Prefetch queue intake, nearest first
      if (trigger_lines.exists(at)) begin
        longint lines[$];
        int accepted;
        lines = trigger_lines[at];
        accepted = 0;
        foreach (lines[i]) begin
          longint line;
          bit dup;
          line = lines[i];
          offered_lines.push_back(line);
          offered_at.push_back(at);
          offered_by.push_back(trigger_source[at]);
          if (trigger_source[at] == PF_BY_STRIDE) stride_lines++;
          else delta_lines++;
          dup  = 1'b0;
          foreach (held[j]) if (held[j].line == line) dup = 1'b1;
          if (dup) continue;
          if (queue_start + accepted < pfq_entries) begin
            pf_line_t entry;
            entry.line = line;
            entry.arrive = at;
            pfq.push_back(entry);
            accepted++;
          end else begin
            queue_drops++;
          end
        end
        trigger_lines.delete(at);
        trigger_source.delete(at);
      end
    endfunction

    // Lines taken into lanes from a cycle on
    function void taken_since(longint since, output longint lines[$]);
      lines.delete();
      foreach (taken[i]) if (taken[i].at >= since) lines.push_back(taken[i].line);
    endfunction
  endclass

endpackage
