// Reference model of the prefetcher: training queue, stride table, prefetch queue and forced slots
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

  // A port's ready falls for a forced slot at most once in this many cycles
  localparam int PF_PORT_SPACING = PF_FORCE_PERIOD * NUM_LD_PORTS;

  // Counters added with the prefetcher, by index
  localparam int CNT_INDEX_PF_TRAIN_DROP = 13;
  localparam int CNT_INDEX_PF_STALE = 14;
  localparam int CNT_INDEX_PF_ISSUE = 15;
  localparam int CNT_INDEX_PF_FORCED = 16;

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
  } pf_ctrl_t;

  class mdl_tb_pf;
    int pfq_entries;
    bit enable;
    int distance;
    pf_ctrl_t ctrl_q[$];

    pf_entry_t stride_table[PF_TABLE_ENTRIES];
    pf_train_t offer[longint][$];  // training loads by the cycle they are offered
    pf_train_t train_q[$];
    longint trigger_lines[longint][$];  // lines by the cycle they are offered to the queue
    pf_line_t pfq[$];
    int head_wait;

    bit force_next;
    int force_port;
    longint last_forced;
    int next_port;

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

    function new(int pfq_entries);
      this.pfq_entries = pfq_entries;
      reset();
    endfunction

    // Reset of the cache: every counter, register and queue
    function void reset();
      enable = 1'b1;
      distance = PF_DISTANCE_RESET;
      ctrl_q.delete();
      last_forced = -1000;
      next_port = 0;
      force_next = 1'b0;
      clear_state();
      clear_counts();
      taken.delete();
      forced_at.delete();
      forced_port_at.delete();
      offered_lines.delete();
      offered_at.delete();
    endfunction

    function void clear_counts();
      train_drops = 0;
      queue_drops = 0;
      stale_drops = 0;
      issued = 0;
      forced = 0;
    endfunction

    function void clear_state();
      foreach (stride_table[i]) stride_table[i].valid = 1'b0;
      offer.delete();
      train_q.delete();
      trigger_lines.delete();
      pfq.delete();
      head_wait = 0;
    endfunction

    // A PF_CTRL write takes effect in the cycle after its access phase
    function void write_ctrl(logic [31:0] value, longint effective);
      pf_ctrl_t ctrl;
      ctrl.at = effective;
      ctrl.enable = value[0];
      ctrl.distance = int'(value[13:8]);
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
    function void train(pf_train_t load, int use_distance, output longint lines[$]);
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
        if (entry.conf >= 2) trigger(entry, old_last, low, match, load.paddr, use_distance, lines);
        else entry.ahead = 0;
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

    function void apply_ctrl(longint at);
      while (ctrl_q.size() > 0 && ctrl_q[0].at <= at) begin
        pf_ctrl_t ctrl;
        ctrl = ctrl_q.pop_front();
        enable = ctrl.enable;
        distance = ctrl.distance;
      end
    endfunction

    function int distance_at(longint at);
      int value;
      value = distance;
      foreach (ctrl_q[i]) if (ctrl_q[i].at <= at) value = ctrl_q[i].distance;
      return value;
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

      // Forced slot decided at the end of the cycle before
      forced_now = force_next;
      force_next = 1'b0;
      if (forced_now) begin
        forced++;
        forced_at.push_back(at);
        forced_port_at[at] = force_port;
        last_forced = at;
        next_port = (force_port + 1) % NUM_LD_PORTS;
      end

      if (!enable) begin
        pf_train_t later[longint][$];
        foreach (offer[c]) if (c > at) later[c] = offer[c];
        clear_state();
        offer = later;
        return;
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
        force_next = 1'b1;
        force_port = next_port;
      end

      // Stride table
      train_start = train_q.size();
      if (train_q.size() > 0) begin
        pf_train_t load;
        longint lines[$];
        load = train_q.pop_front();
        train(load, distance_at(at + 1), lines);
        if (lines.size() > 0) trigger_lines[at+3] = lines;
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
      end
    endfunction

    // Lines taken into lanes from a cycle on
    function void taken_since(longint since, output longint lines[$]);
      lines.delete();
      foreach (taken[i]) if (taken[i].at >= since) lines.push_back(taken[i].line);
    endfunction
  endclass

endpackage
