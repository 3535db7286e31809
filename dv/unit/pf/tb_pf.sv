// Prefetcher and two-port RAM wrapper against behavioural models
module tb_pf
  import mdl_pkg::*;
  import mdl_pf_pkg::*;
#(
    parameter int unsigned PFQ_ENTRIES = PFQ_ENTRIES_DEF,
    parameter int unsigned NUM_CYCLES  = 30000
);

  localparam time CLK_PERIOD = 10ns;
  localparam int unsigned NUM_PCS = 12;
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned HISTORY = 16;
  localparam int unsigned RECENT = 32;

  logic clk;
  logic rst_n;

  int unsigned errors;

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

  cfg_t                           cfg;
  pf_train_t [  NUM_LD_PORTS-1:0] train;
  logic                           pf_valid;
  logic                           pf_ready;
  mem_op_t                        pf_op;
  logic      [  NUM_LD_PORTS-1:0] pf_force;
  logic                           pf_room;
  miss_req_t [NUM_MISS_PORTS-1:0] miss_req;
  pf_fill_t                       fill;
  perf_evt_t                      perf;

  mdl_pf #(
      .PFQ_ENTRIES(PFQ_ENTRIES)
  ) u_pf (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cfg_i     (cfg),
      .train_i   (train),
      .pf_valid_o(pf_valid),
      .pf_ready_i(pf_ready),
      .pf_op_o   (pf_op),
      .pf_force_o(pf_force),
      .pf_room_i (pf_room),
      .miss_req_i(miss_req),
      .fill_i    (fill),
      .perf_o    (perf)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  typedef struct {
    int unsigned tag;
    int          last;
    int          stride;
    int          conf;
    int          ahead;
    int          front;
  } model_entry_t;

  typedef struct {
    int unsigned due;
    line_t       lines[$];
  } model_push_t;

  typedef struct {
    bit    valid;
    bit    touched;
    line_t line;
  } model_pht_t;

  localparam int unsigned TRAIN_ENTRIES = 8;
  localparam int unsigned FORCE_WAIT = 3;
  localparam int unsigned STALE_WAIT = 64;

  int unsigned                     cycle;
  model_entry_t                    stride_table     [int unsigned];
  pf_train_t                       train_queue      [      $];
  pf_train_t                       lookup;
  bit                              lookup_valid;
  model_push_t                     pending          [      $];
  line_t                           queue            [      $];
  int unsigned                     head_wait;
  int unsigned                     force_port;
  logic         [NUM_LD_PORTS-1:0] force_expected;
  longint                          last_forced_on   [NUM_LD_PORTS];
  longint                          last_offer_on    [NUM_LD_PORTS];
  model_pht_t                      history          [HISTORY];
  int unsigned                     history_next;
  perf_evt_t                       perf_next;
  bit                              late_expected    [      2];

  // Coverage of the model's own cases
  int unsigned                     num_picks;
  int unsigned                     num_triggers;
  int unsigned                     num_pushes;
  int unsigned                     num_duplicates;
  int unsigned                     num_drops;
  int unsigned                     num_issues;
  int unsigned                     num_late;
  int unsigned                     num_replaced;
  int unsigned                     num_back_to_back;
  int unsigned                     num_one_apart;
  int unsigned                     num_off_cycles;
  int unsigned                     num_train_drops;
  int unsigned                     num_behind;
  int unsigned                     num_skips;
  int unsigned                     num_crossed;
  int unsigned                     num_distance_cut;
  int unsigned                     num_page_cut;
  int unsigned                     num_stale;
  int unsigned                     num_forced;
  int unsigned                     index_history    [      2];

  function automatic int unsigned model_index(logic [PC_W-1:0] pc);
    return int'(pc[10:1]) ^ int'(pc[15:11]);
  endfunction

  function automatic int unsigned model_tag(logic [PC_W-1:0] pc);
    return int'(pc[15:11]);
  endfunction

  // Signed value of the low 16 bits
  function automatic int signed16(int value);
    value = value & 32'hffff;
    return (value >= 32'h8000) ? value - 32'h10000 : value;
  endfunction

  // Up to 32 strides behind the last load, in the stride's direction
  function automatic bit is_behind(int back, int stride);
    int window;
    window = 32 * stride;
    if (window > 32767) window = 32767;
    if (window < -32768) window = -32768;
    if (stride > 0) return back > 0 && back <= window;
    if (stride < 0) return back < 0 && back >= window;
    return 1'b0;
  endfunction

  task automatic model_reset();
    stride_table.delete();
    train_queue.delete();
    lookup_valid = 1'b0;
    pending.delete();
    queue.delete();
    head_wait      = 0;
    force_port     = 0;
    force_expected = '0;
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      last_forced_on[port] = -1000;
      last_offer_on[port]  = -1000;
    end
    perf_next      = '0;
    for (int entry = 0; entry < HISTORY; entry++) begin
      history[entry] = '{valid: 1'b0, touched: 1'b0, line: '0};
    end
    history_next     = 0;
    late_expected    = '{1'b0, 1'b0};
    index_history[0] = 32'hffff_ffff;
    index_history[1] = 32'hffff_ffff;
  endtask

  // One load updates the table with the distance of its update cycle and may
  // schedule the lines of a trigger
  task automatic model_train(pf_train_t load, int unsigned distance);
    int unsigned  index;
    int unsigned  tag;
    int           address;
    int           offset;
    int           delta;
    int           back;
    int           multiple;
    model_entry_t entry;
    model_push_t  push;

    index   = model_index(load.pc);
    tag     = model_tag(load.pc);
    address = int'(load.paddr[15:0]);
    offset  = address & (int'(PAGE_BYTES) - 1);
    num_picks++;
    if (index == index_history[0]) begin
      num_back_to_back++;
    end else if (index == index_history[1]) begin
      num_one_apart++;
    end
    index_history[1] = index_history[0];
    index_history[0] = index;

    push.due = cycle + 2;
    push.lines.delete();
    if (!stride_table.exists(index) || stride_table[index].tag != tag) begin
      if (stride_table.exists(index)) begin
        num_replaced++;
      end
      entry = '{tag: tag, last: address, stride: 0, conf: 0, ahead: 0, front: offset};
    end else begin
      entry    = stride_table[index];
      delta    = signed16(address - entry.last);
      back     = signed16(entry.last - address);
      multiple = 0;
      for (int m = 4; m >= 1; m--) begin
        if (delta != 0 && delta == signed16(m * entry.stride)) begin
          multiple = m;
        end
      end
      if (delta == 0) begin
        // unchanged
      end else if (multiple != 0) begin
        int old_last;
        old_last   = entry.last;
        entry.conf = (entry.conf < 3) ? entry.conf + 1 : 3;
        entry.last = address;
        if (multiple > 1) begin
          num_skips++;
        end
        if (entry.conf >= 2) begin
          int step;
          int moved;
          int base;
          int start;
          int sent;
          bit crossed;
          num_triggers++;
          if (entry.stride >= int'(LINE_BYTES) || entry.stride <= -int'(LINE_BYTES)) begin
            step  = entry.stride;
            moved = multiple;
          end else begin
            step = (entry.stride > 0) ? int'(LINE_BYTES) : -int'(LINE_BYTES);
            moved = (entry.stride > 0) ? ((address >> 6) - (old_last >> 6)) & 1023 :
                ((old_last >> 6) - (address >> 6)) & 1023;
          end
          crossed = (address >> 12) != (old_last >> 12);
          if (crossed) begin
            num_crossed++;
          end
          base  = (crossed || entry.ahead <= moved) ? 0 : entry.ahead - moved;
          start = (base > 0) ? entry.front : offset;
          sent  = 0;
          for (int k = 1; k <= 3; k++) begin
            int target;
            target = start + k * step;
            if (sent == k - 1) begin
              if (target < 0 || target >= int'(PAGE_BYTES)) begin
                num_page_cut++;
              end else if (base + k > int'(distance)) begin
                num_distance_cut++;
              end else begin
                push.lines.push_back({load.paddr[PA_W-1:PAGE_OFF_W], 6'(target / int'(LINE_BYTES))
                                     });
                sent++;
              end
            end
          end
          entry.ahead = base + sent;
          entry.front = start + sent * step;
        end else begin
          entry.ahead = 0;
        end
      end else if (is_behind(back, entry.stride)) begin
        num_behind++;
      end else if (entry.conf > 0) begin
        entry.conf--;
        entry.last  = address;
        entry.ahead = 0;
      end else begin
        entry.stride = (delta >= -2048 && delta <= 2047) ? delta : 0;
        entry.last   = address;
        entry.ahead  = 0;
      end
    end
    stride_table[index] = entry;
    pending.push_back(push);
  endtask

  // Queue pop or stale drop, then the pushes due in this cycle
  task automatic model_queue(bit enable, bit issued);
    line_t       start   [$];
    int unsigned free;
    int unsigned drops;
    int unsigned lines;
    bit          offered;
    bit          stale;

    start   = queue;
    lines   = 0;
    free    = PFQ_ENTRIES - queue.size();
    drops   = 0;
    offered = enable && (queue.size() > 0);
    stale   = offered && !issued && (head_wait == STALE_WAIT - 1);
    if (issued) begin
      void'(queue.pop_front());
      num_issues++;
    end
    if (stale) begin
      void'(queue.pop_front());
      num_stale++;
    end
    head_wait = (!offered || issued || stale) ? 0 : head_wait + 1;
    while (pending.size() > 0 && pending[0].due == cycle) begin
      model_push_t push;
      push = pending.pop_front();
      if (enable) begin
        lines += push.lines.size();
        foreach (push.lines[k]) begin
          bit duplicate;
          duplicate = 1'b0;
          foreach (start[slot]) begin
            if (start[slot] == push.lines[k]) begin
              duplicate = 1'b1;
            end
          end
          if (duplicate) begin
            num_duplicates++;
          end else if (free > 0) begin
            queue.push_back(push.lines[k]);
            free--;
            num_pushes++;
          end else begin
            drops++;
          end
        end
      end
    end
    if (!enable) begin
      queue.delete();
    end
    num_drops += drops;
    perf_next.pf_queue_drop   = 2'(drops);
    perf_next.pf_stride_lines = 2'(lines);
    perf_next.pf_stale        = stale;
    perf_next.pf_issue        = issued;
  endtask

  // History table: fill, then demands, then the issued line
  task automatic model_history(bit issued, line_t issued_line);
    bit late;
    bit demand_valid[NUM_MISS_PORTS];
    line_t demand_line[NUM_MISS_PORTS];

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      demand_valid[port] = miss_req[port].valid
          && (miss_req[port].op.kind == OP_LOAD || miss_req[port].op.kind == OP_STORE);
      demand_line[port] = miss_req[port].op.paddr[PA_W-1:LINE_OFF_W];
    end

    late = 1'b0;
    if (fill.valid) begin
      for (int entry = 0; entry < HISTORY; entry++) begin
        if (history[entry].valid && history[entry].line == fill.line) begin
          if (history[entry].touched && fill.prefetch) begin
            late = 1'b1;
          end
          history[entry].valid = 1'b0;
        end
      end
    end

    for (int entry = 0; entry < HISTORY; entry++) begin
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (history[entry].valid && demand_valid[port] && history[entry].line == demand_line[port])
        begin
          history[entry].touched = 1'b1;
        end
      end
    end

    if (issued) begin
      history[history_next].valid   = 1'b1;
      history[history_next].line    = issued_line;
      history[history_next].touched = 1'b0;
      for (int port = 0; port < NUM_MISS_PORTS; port++) begin
        if (demand_valid[port] && demand_line[port] == issued_line) begin
          history[history_next].touched = 1'b1;
        end
      end
      history_next = (history_next + 1) % HISTORY;
    end

    if (late) begin
      num_late++;
    end
    late_expected[1] = late_expected[0];
    late_expected[0] = late;
  endtask

  // Port of a forced cycle, or -1 for none: from the port after the last forced
  // one, the first that offered no training load in the 63 cycles before the
  // decision and was not forced in the five cycles before. A busy port is forced
  // only when no port is idle.
  function automatic int model_force_port(longint at);
    bit any_idle;
    any_idle = 1'b0;
    for (int k = 0; k < NUM_LD_PORTS; k++) begin
      int port;
      port = (force_port + k) % NUM_LD_PORTS;
      if (at - last_offer_on[port] < 65) continue;
      any_idle = 1'b1;
      if (at - last_forced_on[port] >= 6) return port;
    end
    if (any_idle) return -1;
    for (int k = 0; k < NUM_LD_PORTS; k++) begin
      int port;
      port = (force_port + k) % NUM_LD_PORTS;
      if (at - last_forced_on[port] >= 6) return port;
    end
    return -1;
  endfunction

  // Training queue, table update, prefetch queue, forced slot and history
  task automatic model_step();
    bit          issued;
    line_t       issued_line;
    int unsigned held;
    int unsigned taken;
    int unsigned dropped;
    bit          forced_now;
    bit          force_next;
    int unsigned queue_held;

    issued      = pf_valid && pf_ready;
    issued_line = queue.size() > 0 ? queue[0] : '0;
    perf_next   = '0;

    // The entry read in the previous cycle is updated now
    if (lookup_valid && cfg.pf_enable) begin
      model_train(lookup, cfg.pf_distance);
    end
    lookup_valid = 1'b0;

    // The oldest queued load is read, then the offers of this cycle enter
    held = train_queue.size();
    if (cfg.pf_enable && held > 0) begin
      lookup       = train_queue.pop_front();
      lookup_valid = 1'b1;
    end
    taken   = 0;
    dropped = 0;
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      if (cfg.pf_enable && train[lane].valid) begin
        if (held + taken < TRAIN_ENTRIES) begin
          train_queue.push_back(train[lane]);
          taken++;
        end else begin
          dropped++;
        end
      end
    end
    num_train_drops += dropped;
    perf_next.pf_train_drop = 2'(dropped);
    if (!cfg.pf_enable) begin
      num_off_cycles++;
      train_queue.delete();
      lookup_valid = 1'b0;
      stride_table.delete();
      pending.delete();
    end

    // Forced slot of the next cycle, from the state at the start of this one
    queue_held = queue.size();
    forced_now = (force_expected != '0);
    force_next = cfg.pf_enable && pf_room && !forced_now &&
        ((queue_held >= 2) || (queue_held == 1 && head_wait >= FORCE_WAIT));
    perf_next.pf_forced = forced_now;
    if (forced_now) begin
      num_forced++;
    end
    for (int port = 0; port < NUM_LD_PORTS; port++) begin
      if (force_expected[port]) last_forced_on[port] = longint'(cycle);
    end
    force_expected = '0;
    if (force_next) begin
      int port;
      port = model_force_port(longint'(cycle) + 1);
      if (port >= 0) begin
        force_expected[port] = 1'b1;
        force_port = (port + 1) % NUM_LD_PORTS;
      end else begin
        force_next = 1'b0;
      end
    end
    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      if (train[lane].valid) last_offer_on[lane] = longint'(cycle);
    end

    model_queue(cfg.pf_enable, issued);
    model_history(issued, issued_line);
    cycle++;
  endtask

  task automatic check_outputs();
    mem_op_t   op_expected;
    perf_evt_t perf_expected;
    bit        valid_expected;

    valid_expected = cfg.pf_enable && (queue.size() > 0);
    if (pf_valid !== valid_expected) begin
      fail($sformatf(
           "cycle %0d: pf_valid %b, model %b (queue %0d)",
           cycle,
           pf_valid,
           valid_expected,
           queue.size()
           ));
    end else if (valid_expected) begin
      op_expected       = '0;
      op_expected.kind  = OP_PREFETCH;
      op_expected.paddr = {queue[0], 6'b0};
      op_expected.size  = SIZE_D;
      if (pf_op !== op_expected) begin
        fail($sformatf(
             "cycle %0d: prefetch of line %h, model %h",
             cycle,
             pf_op.paddr[PA_W-1:LINE_OFF_W],
             queue[0]
             ));
      end
    end

    perf_expected         = perf_next;
    perf_expected.pf_late = late_expected[1];
    if (perf !== perf_expected) begin
      fail($sformatf("cycle %0d: events %p, model %p", cycle, perf, perf_expected));
    end
    if (pf_force !== force_expected) begin
      fail($sformatf("cycle %0d: forced slot %b, model %b", cycle, pf_force, force_expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  typedef struct {
    logic [PC_W-1:0]          pc;
    logic [PA_W-1:PAGE_OFF_W] page;
    int                       offset;
    int                       stride;
  } stream_t;

  localparam int NUM_STRIDES = 12;
  localparam int STRIDES[NUM_STRIDES] = '{8, 64, 128, -64, -192, 24, 1000, 2047, -2048, 200, 0, -8};

  stream_t     streams        [NUM_PCS];
  line_t       recent         [ RECENT];
  int unsigned recent_next;
  int unsigned train_percent;
  int unsigned ready_percent;
  int unsigned demand_percent;
  bit          hot_pc;
  int unsigned hot_stream;
  int unsigned off_cycles;
  int unsigned distance;
  int unsigned room_percent;

  localparam int NUM_DISTANCES = 8;
  localparam int DISTANCES[NUM_DISTANCES] = '{0, 1, 3, 8, 24, 32, 32, 63};

  function automatic logic [PA_W-1:PAGE_OFF_W] random_page();
    return {$urandom(), $urandom()};
  endfunction

  // Stream pairs 2k and 2k+1 share a table index with different tags
  task automatic make_streams();
    for (int stream = 0; stream < NUM_PCS; stream++) begin
      logic [PC_W-1:0] pc;
      if (stream % 2 == 1 && stream < 6) begin
        logic [4:0] tag;
        logic [9:0] index;
        index = streams[stream-1].pc[10:1] ^ {5'b0, streams[stream-1].pc[15:11]};
        tag   = streams[stream-1].pc[15:11] + 5'($urandom_range(1, 31));
        pc    = {tag, index ^ {5'b0, tag}, 1'b0};
      end else begin
        pc = {15'($urandom()), 1'b0};
      end
      streams[stream].pc     = pc;
      streams[stream].page   = random_page();
      streams[stream].offset = int'($urandom_range(0, PAGE_BYTES - 1));
      streams[stream].stride = STRIDES[$urandom_range(0, NUM_STRIDES-1)];
    end
  endtask

  task automatic next_phase();
    train_percent  = $urandom_range(0, 3) == 0 ? 30 : 90;
    ready_percent  = $urandom_range(0, 3) == 0 ? 5 : $urandom_range(40, 100);
    demand_percent = $urandom_range(5, 30);
    hot_pc         = ($urandom_range(0, 2) == 0);
    hot_stream     = $urandom_range(0, NUM_PCS - 1);
    distance       = DISTANCES[$urandom_range(0, NUM_DISTANCES-1)];
    room_percent   = $urandom_range(0, 2) == 0 ? 20 : 90;
    if ($urandom_range(0, 3) == 0) begin
      streams[$urandom_range(0, NUM_PCS-1)].stride = STRIDES[$urandom_range(0, NUM_STRIDES-1)];
    end
  endtask

  function automatic paddr_t stream_address(int unsigned stream);
    return {streams[stream].page, 12'(streams[stream].offset)};
  endfunction

  task automatic advance_stream(int unsigned stream);
    int offset;
    offset = streams[stream].offset + streams[stream].stride;
    if (offset < 0 || offset >= int'(PAGE_BYTES)) begin
      offset = (offset + int'(PAGE_BYTES)) % int'(PAGE_BYTES);
      if ($urandom_range(0, 1) == 0) begin
        streams[stream].page = random_page();
      end
    end
    streams[stream].offset = offset;
  endtask

  function automatic line_t some_line();
    if ($urandom_range(0, 3) != 0) begin
      return recent[$urandom_range(0, RECENT-1)];
    end
    return {streams[$urandom_range(0, NUM_PCS-1)].page, 6'($urandom())};
  endfunction

  task automatic drive();
    // Prefetcher on, with short off periods
    if (off_cycles > 0) begin
      off_cycles--;
    end else if ($urandom_range(0, 499) == 0) begin
      off_cycles = $urandom_range(1, 12);
    end
    cfg             = '0;
    cfg.pf_enable   = (off_cycles == 0);
    cfg.pf_distance = 6'(distance);
    pf_room         = ($urandom_range(0, 99) < room_percent);
    cfg.mode        = miss_mode_e'($urandom());
    cfg.watermark   = 5'($urandom());

    for (int lane = 0; lane < NUM_LD_PORTS; lane++) begin
      int unsigned stream;
      train[lane] = '0;
      if ($urandom_range(0, 99) < train_percent) begin
        stream = hot_pc ? hot_stream : $urandom_range(0, NUM_PCS - 1);
        train[lane].valid = 1'b1;
        train[lane].pc    = streams[stream].pc;
        // Mostly in order, some loads late or skipped, as uneven ports give
        case ($urandom_range(
            0, 31
        ))
          0: train[lane].paddr = {streams[stream].page, 12'($urandom())};
          1, 2: begin
            train[lane].paddr = stream_address(stream) -
                paddr_t'(longint'(streams[stream].stride) * $urandom_range(1, 6));
          end
          5: begin
            train[lane].paddr = stream_address(stream) -
                paddr_t'(longint'(streams[stream].stride) * $urandom_range(31, 33));
          end
          3, 4: begin
            advance_stream(stream);
            advance_stream(stream);
            train[lane].paddr = stream_address(stream);
            advance_stream(stream);
          end
          default: begin
            train[lane].paddr = stream_address(stream);
            advance_stream(stream);
          end
        endcase
      end else begin
        train[lane].pc    = 16'($urandom());
        train[lane].paddr = {$urandom(), $urandom()};
      end
    end

    pf_ready = ($urandom_range(0, 99) < ready_percent);

    for (int port = 0; port < NUM_MISS_PORTS; port++) begin
      miss_req[port]          = '0;
      miss_req[port].valid    = ($urandom_range(0, 99) < demand_percent);
      miss_req[port].lane     = 3'(port);
      miss_req[port].op.kind  = op_kind_e'($urandom_range(0, 3));
      miss_req[port].op.paddr = {some_line(), 6'($urandom())};
    end

    fill          = '0;
    fill.valid    = ($urandom_range(0, 99) < 20);
    fill.line     = some_line();
    fill.prefetch = ($urandom_range(0, 9) < 7);
  endtask

  // Issued lines feed the demand and fill picks
  task automatic note_issue();
    if (pf_valid && pf_ready) begin
      recent[recent_next] = pf_op.paddr[PA_W-1:LINE_OFF_W];
      recent_next         = (recent_next + 1) % RECENT;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Two-port RAM wrapper in its three shapes: flops, folded and wide macros
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_RAMS = 3;
  localparam int unsigned RAM_DEPTHS[NUM_RAMS] = '{32, 1000, 300};
  localparam int unsigned RAM_WIDTHS[NUM_RAMS] = '{16, 12, 70};
  localparam int unsigned RAM_ADDR_W = 10;
  localparam int unsigned RAM_DATA_W = 70;

  logic        [  NUM_RAMS-1:0]                 ram_ren;
  logic        [  NUM_RAMS-1:0][RAM_ADDR_W-1:0] ram_raddr;
  logic        [  NUM_RAMS-1:0][RAM_DATA_W-1:0] ram_rdata;
  logic        [  NUM_RAMS-1:0]                 ram_wen;
  logic        [  NUM_RAMS-1:0][RAM_ADDR_W-1:0] ram_waddr;
  logic        [  NUM_RAMS-1:0][RAM_DATA_W-1:0] ram_wdata;
  logic        [RAM_DATA_W-1:0]                 ram_model   [NUM_RAMS] [int unsigned];
  logic        [RAM_DATA_W-1:0]                 ram_expected[NUM_RAMS];
  bit                                           ram_known   [NUM_RAMS];
  int unsigned                                  ram_reads;

  for (genvar ram = 0; ram < NUM_RAMS; ram++) begin : g_ram
    localparam int unsigned DEPTH = RAM_DEPTHS[ram];
    localparam int unsigned WIDTH = RAM_WIDTHS[ram];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    logic [WIDTH-1:0] rdata;

    mdl_ram_2p #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk_i  (clk),
        .ren_i  (ram_ren[ram]),
        .raddr_i(ram_raddr[ram][ADDR_W-1:0]),
        .rdata_o(rdata),
        .wen_i  (ram_wen[ram]),
        .waddr_i(ram_waddr[ram][ADDR_W-1:0]),
        .wdata_i(ram_wdata[ram][WIDTH-1:0])
    );

    assign ram_rdata[ram] = RAM_DATA_W'(rdata);
  end

  // Reads never meet a write to the same address, whose data are undefined
  task automatic drive_rams();
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      ram_ren[ram]   = ($urandom_range(0, 1) == 0);
      ram_raddr[ram] = RAM_ADDR_W'($urandom_range(0, RAM_DEPTHS[ram] - 1));
      ram_wen[ram]   = ($urandom_range(0, 1) == 0);
      ram_waddr[ram] = RAM_ADDR_W'($urandom_range(0, RAM_DEPTHS[ram] - 1));
      ram_wdata[ram] = {$urandom(), $urandom(), $urandom()};
      ram_wdata[ram] &= (RAM_DATA_W'(1) << RAM_WIDTHS[ram]) - 1'b1;
      if (ram_ren[ram] && ram_wen[ram] && ram_raddr[ram] == ram_waddr[ram]) begin
        ram_wen[ram] = 1'b0;
      end
    end
  endtask

  task automatic check_rams();
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      if (ram_known[ram] && ram_rdata[ram] !== ram_expected[ram]) begin
        fail($sformatf("ram %0d: read %h, model %h", ram, ram_rdata[ram], ram_expected[ram]));
      end
    end
  endtask

  task automatic update_rams();
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      if (ram_ren[ram]) begin
        ram_known[ram] = ram_model[ram].exists(ram_raddr[ram]);
        if (ram_known[ram]) begin
          ram_expected[ram] = ram_model[ram][ram_raddr[ram]];
          ram_reads++;
        end
      end
      if (ram_wen[ram]) begin
        ram_model[ram][ram_waddr[ram]] = ram_wdata[ram];
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Run
  // ---------------------------------------------------------------------------

  // Reset from this negedge for a few cycles, with the RAMs idle. The caller
  // drives the first cycle after it.
  task automatic hold_reset(int unsigned cycles);
    rst_n   = 1'b0;
    ram_ren = '0;
    ram_wen = '0;
    repeat (cycles) begin
      drive();
      @(negedge clk);
    end
    model_reset();
    rst_n = 1'b1;
  endtask

  initial begin
    errors      = 0;
    cycle       = 0;
    recent_next = 0;
    off_cycles  = 0;
    ram_reads   = 0;
    for (int ram = 0; ram < NUM_RAMS; ram++) begin
      ram_known[ram] = 1'b0;
    end
    make_streams();
    for (int entry = 0; entry < RECENT; entry++) begin
      recent[entry] = {streams[0].page, 6'(entry)};
    end
    next_phase();
    rst_n   = 1'b0;
    ram_ren = '0;
    ram_wen = '0;
    drive();

    for (int step = 0; step < NUM_CYCLES; step++) begin
      @(negedge clk);

      // Reset at the start and in mid-traffic, then traffic in the first
      // cycle after it
      if (step == 0) begin
        hold_reset(2);
      end else if (step == NUM_CYCLES / 3 || step == 2 * NUM_CYCLES / 3) begin
        hold_reset($urandom_range(1, 3));
      end

      drive();
      drive_rams();
      #1;
      check_outputs();
      check_rams();
      @(posedge clk);
      note_issue();
      model_step();
      update_rams();

      if (step % 400 == 399) begin
        next_phase();
      end
    end

    if (num_triggers == 0 || num_pushes == 0 || num_duplicates == 0 || num_drops == 0
        || num_issues == 0 || num_late == 0 || num_replaced == 0 || num_back_to_back == 0
        || num_one_apart == 0 || num_off_cycles == 0 || ram_reads == 0 || num_train_drops == 0
        || num_behind == 0 || num_skips == 0 || num_crossed == 0 || num_distance_cut == 0
        || num_page_cut == 0 || num_stale == 0 || num_forced == 0) begin
      fail("a case was never reached");
    end
    $display("tb_pf: %0d picks, %0d triggers, %0d pushes, %0d duplicates, %0d drops", num_picks,
             num_triggers, num_pushes, num_duplicates, num_drops);
    $display("tb_pf: %0d issues, %0d late, %0d replaced, %0d/%0d index repeats, %0d ram reads",
             num_issues, num_late, num_replaced, num_back_to_back, num_one_apart, ram_reads);
    $display(
        "tb_pf: %0d training drops, %0d behind, %0d skips, %0d crossed, %0d/%0d cut by distance/page",
        num_train_drops, num_behind, num_skips, num_crossed, num_distance_cut, num_page_cut);
    $display("tb_pf: %0d stale, %0d forced", num_stale, num_forced);
    if (errors == 0) begin
      $display("1 passed, 0 failed");
    end else begin
      $display("tb_pf: %0d failures", errors);
      $display("0 passed, 1 failed");
    end
    $finish;
  end

endmodule
