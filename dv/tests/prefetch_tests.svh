// Prefetcher at the top level: forced slots, page crossing, enable and reset under a stream

// ---------------------------------------------------------------------------
// Model feed and load-port watch
// ---------------------------------------------------------------------------

mdl_tb_pf_pkg::mdl_tb_pf pf_model;

// Set while every load of a test hits, so that no demand is decided as a miss
bit pf_loads_hit;

// The model's delta events of the cycle before, for the cover points
typedef struct packed {
  logic [mdl_tb_pf_pkg::PF_DELTA_PERIODS:0] period;
  logic                                     own_period;
  logic [3:0]                               skipped;
  logic                                     passed;
  logic                                     stride_wins;
  logic                                     delta_wins;
} pf_seen_t;

pf_seen_t pf_seen;

bit port_watch;
longint port_cycles;
longint port_accepts[NUM_LD_PORTS];
int port_wait[NUM_LD_PORTS];
int port_wait_max[NUM_LD_PORTS];
longint port_refused[NUM_LD_PORTS][$];

initial pf_model = new(PFQ_ENTRIES, PF_DELTA_ENTRIES);

// +PF_ENGINE=N selects the engines of PF_CTRL for the whole run. The bench
// writes it after every reset, and pf_ctrl waits for that write, so that a
// test's own PF_CTRL write always comes after it.
int pf_engine;
bit pf_engine_pending;
int pf_resets;

initial if (!$value$plusargs("PF_ENGINE=%d", pf_engine)) pf_engine = mdl_tb_pf_pkg::PF_ENGINE_STRIDE;

always @(negedge rst_n) begin
  pf_resets++;
  pf_engine_pending = pf_engine != mdl_tb_pf_pkg::PF_ENGINE_STRIDE;
end

initial begin
  forever begin
    logic [31:0] value;
    int resets;
    wait (pf_engine_pending && rst_n === 1'b1);
    resets = pf_resets;
    // Tests restart the cache right after the first release of reset, and an
    // access cut by a reset would resume without its setup phase
    repeat (2) @(posedge clk);
    if (resets != pf_resets) continue;
    value = pf_ctrl_value(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, pf_engine);
    apb_write(0, REG_PF_CTRL, value);
    if (resets == pf_resets) begin
      pf_model.write_ctrl(value, cycle);
      pf_engine_pending = 1'b0;
    end
  end
end

always @(posedge clk) begin
  if (!rst_n) begin
    pf_model.reset();
    pf_seen <= '0;
  end else begin
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      if (ld_req_valid[0][p] && ld_req_ready[0][p] === 1'b1) begin
        tlb_entry_t entry;
        entry = tlb_lookup(0, ld_req[0][p].vaddr[VA_W-1:PAGE_OFF_W]);
        pf_model.load_accepted(cycle, p, ld_req[0][p].pc,
                               {entry.ppn, ld_req[0][p].vaddr[PAGE_OFF_W-1:0]},
                               entry.hit && !entry.fault);
      end
    end
    // The model takes the limits as open: where its forced slots are checked, the
    // MSHR file is idle or below the watermark
    pf_model.step(cycle, ld_req_valid[0], 1'b1);
    for (int p = 0; p <= mdl_tb_pf_pkg::PF_DELTA_PERIODS; p++)
      pf_seen.period[p] <= pf_model.seen_period[p];
    for (int r = 0; r < 4; r++) pf_seen.skipped[r] <= pf_model.seen_skipped[r];
    pf_seen.own_period <= pf_model.seen_own_period;
    pf_seen.passed <= pf_model.seen_passed;
    pf_seen.stride_wins <= pf_model.seen_stride_wins;
    pf_seen.delta_wins <= pf_model.seen_delta_wins;

    if (port_watch) begin
      port_cycles++;
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        if (!ld_req_valid[0][p]) continue;
        if (ld_req_ready[0][p] === 1'b1) begin
          port_accepts[p]++;
          port_wait[p] = 0;
        end else begin
          port_refused[p].push_back(cycle);
          port_wait[p]++;
          if (port_wait[p] > port_wait_max[p]) port_wait_max[p] = port_wait[p];
        end
      end
    end
  end
end

function automatic void port_watch_start();
  port_watch  = 1'b1;
  port_cycles = 0;
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    port_accepts[p] = 0;
    port_wait[p] = 0;
    port_wait_max[p] = 0;
    port_refused[p].delete();
  end
endfunction

function automatic logic [31:0] pf_ctrl_value(bit enable, int distance, int engine);
  return {14'b0, 2'(engine), 2'b0, 6'(distance), 7'b0, enable};
endfunction

// PF_CTRL, and the cycle from which the model applies it. ENGINE is the run's
// own unless a test names one.
task automatic pf_ctrl(bit enable, int distance = mdl_tb_pf_pkg::PF_DISTANCE_RESET,
                       int engine = -1);
  logic [31:0] value;
  while (pf_engine_pending) @(posedge clk);
  value = pf_ctrl_value(enable, distance, (engine < 0) ? pf_engine : engine);
  apb_write(0, REG_PF_CTRL, value);
  pf_model.write_ctrl(value, cycle);
endtask

task automatic read_counter_index(int index, output int value);
  logic [APB_DATA_W-1:0] data;
  apb_read(0, REG_CNT_BASE + 12'(4 * index), data);
  value = int'(data);
endtask

// Clears the counters while the prefetcher is idle, in the cache and the model
task automatic pf_clear_counts();
  apb_write(0, REG_CNT_CLEAR, 32'h1);
  pf_model.clear_counts();
endtask

function automatic bit in_queue(longint lines[$], longint line);
  foreach (lines[i]) if (lines[i] == line) return 1'b1;
  return 1'b0;
endfunction

// Lines taken since a cycle that may meet a demand miss in S3, which sends
// nothing and counts in CNT_PF_DROP: a demand for the line decided before or with
// the prefetch while its read can still be outstanding, or a demand decided on a
// higher-numbered lane in the same cycle. A load answered in t+5 hit and meets
// nothing. One answered 12 or more cycles after its acceptance missed, and its
// read is outstanding for certain within 12 cycles of its tag result; from 40 on
// its fill has been installed. In between, the drop is possible but not certain.
function automatic void prefetch_meets(longint since, output int certain, output int possible,
                                       output bit optional[longint]);
  longint accepts[longint][$];
  bit missed[longint][$];
  int ports_at[longint];
  certain  = 0;
  possible = 0;
  optional.delete();
  foreach (ld_log[id]) begin
    if (ld_log[id].cache != 0 || ld_log[id].accept < since - 64) continue;
    if (ld_log[id].resp - ld_log[id].accept == 5) continue;
    accepts[line_key(ld_log[id].paddr)].push_back(ld_log[id].accept);
    missed[line_key(ld_log[id].paddr)].push_back(ld_log[id].resp - ld_log[id].accept >= 12);
    ports_at[ld_log[id].accept] = (ports_at.exists(ld_log[id].accept) ?
                                   ports_at[ld_log[id].accept] : 0) | (1 << ld_log[id].port);
  end
  foreach (pf_model.taken[i]) begin
    mdl_tb_pf_pkg::pf_take_t take;
    bit sure;
    bit maybe;
    take  = pf_model.taken[i];
    sure  = 1'b0;
    maybe = 1'b0;
    if (take.at < since || pf_loads_hit) continue;
    if (accepts.exists(take.line)) begin
      for (int j = 0; j < accepts[take.line].size(); j++) begin
        longint gap;
        gap = take.at - accepts[take.line][j];
        if (gap >= 0 && gap <= 12 && missed[take.line][j]) sure = 1'b1;
        if (gap >= 0 && gap < 40) maybe = 1'b1;
      end
    end
    if (ports_at.exists(take.at) && (ports_at[take.at] >> (take.lane + 1)) != 0) maybe = 1'b1;
    if (sure || maybe)
      tb_info($sformatf(
              "prefetch of line %h taken in %0d on lane %0d may meet a demand (certain %0d)",
              take.line,
              take.at,
              take.lane,
              sure
              ));
    if (sure) certain++;
    if (sure || maybe) begin
      possible++;
      optional[take.line] = 1'b1;
    end
  end
endfunction

// The prefetcher's counters that depend only on the accepted loads and, with the
// lanes idle or the ports busy with hits, on the model's slot decisions
task automatic check_pf_counters(string what, bit slots_exact, int limit_drops = 0,
                                 longint since = 0);
  int value;
  read_counter_index(mdl_tb_pf_pkg::CNT_INDEX_PF_TRAIN_DROP, value);
  tb_check(value == pf_model.train_drops, $sformatf(
           "%s: CNT_PF_TRAIN_DROP counts %0d, the model %0d", what, value, pf_model.train_drops));
  read_counter_index(mdl_tb_pf_pkg::CNT_INDEX_PF_STRIDE_LINES, value);
  tb_check(value == pf_model.stride_lines, $sformatf(
           "%s: CNT_PF_STRIDE_LINES counts %0d, the model %0d", what, value, pf_model.stride_lines));
  read_counter_index(mdl_tb_pf_pkg::CNT_INDEX_PF_DELTA_LINES, value);
  tb_check(value == pf_model.delta_lines, $sformatf(
           "%s: CNT_PF_DELTA_LINES counts %0d, the model %0d", what, value, pf_model.delta_lines));
  if (!slots_exact) return;
  read_counter_index(mdl_tb_pf_pkg::CNT_INDEX_PF_ISSUE, value);
  tb_check(value == pf_model.issued, $sformatf(
           "%s: CNT_PF_ISSUE counts %0d, the model %0d", what, value, pf_model.issued));
  read_counter_index(mdl_tb_pf_pkg::CNT_INDEX_PF_FORCED, value);
  tb_check(value == pf_model.forced, $sformatf(
           "%s: CNT_PF_FORCED counts %0d, the model %0d", what, value, pf_model.forced));
  read_counter_index(mdl_tb_pf_pkg::CNT_INDEX_PF_STALE, value);
  tb_check(value == pf_model.stale_drops, $sformatf(
           "%s: CNT_PF_STALE counts %0d, the model %0d", what, value, pf_model.stale_drops));
  read_counter_index(int'(CNT_PF_DROP), value);
  begin
    int certain;
    int possible;
    bit optional[longint];
    prefetch_meets(since, certain, possible, optional);
    tb_check(value >= pf_model.queue_drops + limit_drops + certain &&
                 value <= pf_model.queue_drops + limit_drops + possible, $sformatf(
             "%s: CNT_PF_DROP counts %0d, the model %0d queue-full drops, %0d at the limits and %0d to %0d on lines a demand asked for",
             what,
             value,
             pf_model.queue_drops,
             limit_drops,
             certain,
             possible
             ));
  end
endtask

// Every read of cache 0 since a cycle is for a line that the test asked for or
// that the model offered to the prefetch queue. With exact set, the reads of
// lines the test never asked for are exactly the lines the model's slots took,
// in the order they were taken, each once.
function automatic void check_prefetch_reads(longint since, bit demanded[longint], string what,
                                             bit exact);
  longint expected[$];
  longint seen[$];
  bit offered[longint];
  bit read_once[longint];
  bit optional[longint];
  foreach (pf_model.offered_lines[i])
  if (pf_model.offered_at[i] >= since) offered[pf_model.offered_lines[i]] = 1'b1;
  foreach (req_log[i]) begin
    longint line;
    if (req_log[i].cache != 0 || req_log[i].at < since) continue;
    if (!(req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})) continue;
    line = longint'(req_log[i].line);
    if (demanded.exists(line)) continue;
    checks++;
    if (!offered.exists(line)) begin
      tb_error($sformatf(
               "%s: %s for line %h, which no load asked for and the model never offered",
               what,
               req_log[i].op.name(),
               line
               ));
      continue;
    end
    // The Homeless modes send a prefetch that may not allocate as READ_L2
    tb_check(req_log[i].op == REQ_READ_SHARED ||
             (req_log[i].op == REQ_READ_L2 && held_mode inside {MODE_HOMELESS, MODE_HOMELESS_D2P}),
             $sformatf("%s: prefetch of line %h sent as %s", what, line, req_log[i].op.name()));
    if (exact)
      tb_check(!read_once.exists(line), $sformatf("%s: line %h prefetched twice", what, line));
    read_once[line] = 1'b1;
    seen.push_back(line);
  end
  if (!exact) return;
  foreach (pf_model.taken[i]) begin
    if (pf_model.taken[i].at < since || demanded.exists(pf_model.taken[i].line)) continue;
    if (in_queue(expected, pf_model.taken[i].line)) continue;
    expected.push_back(pf_model.taken[i].line);
  end
  begin
    int certain;
    int possible;
    prefetch_meets(since, certain, possible, optional);
  end
  tb_check(same_lines(seen, expected, optional), $sformatf(
           "%s: %0d prefetch reads, the model takes %0d lines\n  seen:%s\n  model:%s",
           what,
           seen.size(),
           expected.size(),
           show_lines(
               seen
           ),
           show_lines(
               expected
           )
           ));
endfunction

// The reads seen against the model's lines in order, where a line marked
// optional may be missing
function automatic bit same_lines(longint seen[$], longint expected[$], bit optional[longint]);
  int next;
  next = 0;
  foreach (expected[i]) begin
    if (next < seen.size() && seen[next] == expected[i]) next++;
    else if (!optional.exists(expected[i])) return 1'b0;
  end
  return next == seen.size();
endfunction

function automatic string show_lines(longint lines[$]);
  string text;
  text = "";
  foreach (lines[i]) text = {text, $sformatf(" %h", lines[i])};
  return text;
endfunction

// ---------------------------------------------------------------------------
// Three busy ports
// ---------------------------------------------------------------------------

// Every port offers a load in every cycle. Port 0 walks a strided stream that
// trains the prefetcher, and ports 1 and 2 load words of other banks in the
// same two pages. Every line was loaded beforehand, so every load hits, every
// prefetch finds its line present, and no lane has another source. Each
// prefetch therefore needs a forced slot, and the ready of every port must fall
// exactly in the model's forced cycles for it. A second phase runs the stream
// over lines that miss and prints the same figures.
task automatic test_prefetch_port_wait();
  localparam int Pages = 2;
  localparam int Cycles = 1500;
  longint tags[Pages];
  longint since;
  longint window_start;
  longint window_end;
  home_lat_mode = 0;
  restart();
  pf_ctrl(1'b0);
  for (int g = 0; g < Pages; g++) tags[g] = fresh_tag();
  for (int g = 0; g < Pages; g++) begin
    for (int l = 0; l < 64; l++) void'(ld(0, l % NUM_LD_PORTS, make_addr(tags[g], l, 0)));
    wait_quiet();
  end
  pf_clear_counts();
  pf_ctrl(1'b1);
  tick(4);

  since = cycle;
  window_start = cycle + 4;
  for (int i = 0; i < Cycles; i++) begin
    int line;
    line = i % (64 * Pages);
    void'(ld_with_pc(0, 0, make_addr(tags[line/64], line % 64, 0), 16'h3c80, window_start + i));
    void'(ld_with_pc(0, 1, make_addr(tags[urand(Pages)], urand(64), 1 + 3 * urand(2)), 16'h5d02,
                     window_start + i));
    void'(ld_with_pc(0, 2, make_addr(tags[urand(Pages)], urand(64), 2 + 3 * urand(2)), 16'h6e04,
                     window_start + i));
  end
  while (cycle < window_start) tick();
  port_watch_start();
  while (ld_q[0][0].size() > 0 || ld_q[0][1].size() > 0 || ld_q[0][2].size() > 0) tick();
  port_watch = 1'b0;
  window_end = cycle;
  wait_quiet();
  tick(100);

  // Ready against the model's forced cycles, while every port was busy
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    int expected;
    int missing;
    int extra;
    expected = 0;
    missing = 0;
    foreach (pf_model.forced_at[i]) begin
      longint at;
      at = pf_model.forced_at[i];
      if (at <= window_start + 8 || at >= window_end - 8) continue;
      if (pf_model.forced_port_at[at] != p) continue;
      expected++;
      if (!in_queue(port_refused[p], at)) begin
        missing++;
        if (missing <= 4)
          tb_error($sformatf("port %0d: ready high in cycle %0d, a forced cycle of the model", p, at
                   ));
      end
    end
    extra = 0;
    for (int i = 0; i < port_refused[p].size(); i++) begin
      longint at;
      at = port_refused[p][i];
      if (at <= window_start + 8 || at >= window_end - 8) continue;
      if (pf_model.forced_port_at.exists(at) && pf_model.forced_port_at[at] == p) continue;
      extra++;
      if (extra <= 4)
        tb_error($sformatf("port %0d: ready low in cycle %0d, not a forced cycle of the model", p, at));
    end
    tb_check(expected > 0, $sformatf("port %0d never had a forced cycle", p));
    for (int i = 1; i < port_refused[p].size(); i++)
    tb_check(port_refused[p][i] - port_refused[p][i-1] >= mdl_tb_pf_pkg::PF_PORT_SPACING,
             $sformatf(
             "port %0d: ready low in cycles %0d and %0d, within %0d cycles",
             p,
             port_refused[p][i-1],
             port_refused[p][i],
             mdl_tb_pf_pkg::PF_PORT_SPACING
             ));
    figure($sformatf("prefetch_port_%0d_loads_per_cycle", p),
           real'(port_accepts[p]) / real'(port_cycles), "loads");
    figure($sformatf("prefetch_port_%0d_longest_wait", p), real'(port_wait_max[p]), "cycles");
    tb_check(port_wait_max[p] <= 1, $sformatf(
             "port %0d: a load waited %0d cycles with only forced slots against it", p,
             port_wait_max[p]));
  end
  figure("prefetch_port_forced_cycles", real'(pf_model.forced), "cycles");
  pf_loads_hit = 1'b1;
  check_pf_counters("busy ports", 1'b1, 0, since);
  pf_loads_hit = 1'b0;
  foreach (req_log[i])
  tb_check(req_log[i].at < since || !(req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE,
                                                             REQ_READ_L2}), $sformatf(
           "busy ports: %s for line %h, every line was present",
           req_log[i].op.name(),
           req_log[i].line
           ));

  // The same core over lines that miss, figures only
  pf_ctrl(1'b0);
  pf_ctrl(1'b1);
  window_start = cycle + 4;
  for (int g = 0; g < Pages; g++) tags[g] = fresh_tag();
  for (int i = 0; i < Cycles / 2; i++) begin
    int line;
    line = i / 2;
    void'(ld_with_pc(0, 0, make_addr(tags[line/64], line % 64, 0), 16'h3c80, window_start + i));
    void'(ld_with_pc(0, 1, make_addr(tags[line/64], line % 64, 1), 16'h5d02, window_start + i));
    void'(ld_with_pc(0, 2, make_addr(tags[line/64], line % 64, 2), 16'h6e04, window_start + i));
  end
  while (cycle < window_start) tick();
  port_watch_start();
  while (ld_q[0][0].size() > 0 || ld_q[0][1].size() > 0 || ld_q[0][2].size() > 0) tick();
  port_watch = 1'b0;
  wait_quiet();
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    figure($sformatf("prefetch_port_miss_%0d_loads_per_cycle", p),
           real'(port_accepts[p]) / real'(port_cycles), "loads");
    figure($sformatf("prefetch_port_miss_%0d_longest_wait", p), real'(port_wait_max[p]), "cycles");
  end
endtask

// ---------------------------------------------------------------------------
// Streams across a page, the enable and a reset
// ---------------------------------------------------------------------------

// A strided stream from one PC, one load every Gap cycles, so the lanes are idle
// when the prefetch queue offers a line and the model knows when each is taken
task automatic idle_stream(paddr_t first, int count, int stride, logic [PC_W-1:0] pc, int gap,
                           inout bit demanded[longint], input longint start = 0);
  if (start == 0) start = cycle + 4;
  for (int i = 0; i < count; i++) begin
    paddr_t vaddr;
    tlb_entry_t entry;
    vaddr = first + paddr_t'(stride * i);
    entry = tlb_lookup(0, vaddr[VA_W-1:PAGE_OFF_W]);
    demanded[longint'({entry.ppn, vaddr[PAGE_OFF_W-1:LINE_OFF_W]})] = 1'b1;
    void'(ld_with_pc(0, i % NUM_LD_PORTS, vaddr, pc, start + longint'(gap * i)));
  end
endtask

// The stream crosses from one virtual page into the next, which the TLB maps to
// a physical page away from the first. Prefetches stay in the trigger's page:
// none reaches the page after the first physically, and after the crossing the
// stream trains on and prefetches in the new page.
task automatic test_prefetch_page_cross();
  home_lat_mode = 0;
  for (int round = 0; round < 4; round++) begin
    bit demanded[longint];
    paddr_t vbase;
    longint since;
    longint first_page;
    tlb_entry_t entry;
    int stride;
    stride = (round % 2 == 0) ? 64 : 128;
    restart();
    pf_ctrl(1'b1, (round < 2) ? mdl_tb_pf_pkg::PF_DISTANCE_RESET : 5);
    vbase = make_addr(fresh_tag(), 0, 0);
    entry.hit = 1'b1;
    entry.fault = 1'b0;
    entry.ppn = PPN_W'(fresh_tag());
    tlb_map[0][longint'(vbase[PA_W-1:PAGE_OFF_W]) + 1] = entry;
    first_page = longint'(vbase[PA_W-1:PAGE_OFF_W]);
    since = cycle;
    idle_stream(vbase + paddr_t'(mdl_tb_pf_pkg::PAGE_BYTES - 18 * stride), 36, stride, 16'h2a10 + 16'(round), 12,
                demanded);
    wait_quiet();
    check_prefetch_reads(since, demanded, $sformatf("page cross, stride %0d", stride), 1'b1);
    foreach (req_log[i]) begin
      if (req_log[i].cache != 0 || req_log[i].at < since) continue;
      tb_check(longint'(req_log[i].line) / 64 != first_page + 1, $sformatf(
               "page cross: %s for line %h in the physical page after the stream's first",
               req_log[i].op.name(),
               req_log[i].line
               ));
    end
    check_pf_counters("page cross", 1'b1, 0, since);
  end
endtask

// PF_CTRL is cleared in the middle of a stream and set again later. Nothing is
// taken while it is clear, the queues and the table start empty when it is set
// again, and the stream must train three loads anew before it prefetches.
task automatic test_prefetch_toggle();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    bit demanded[longint];
    longint since;
    longint off_at;
    longint on_at;
    paddr_t vbase;
    restart();
    pf_clear_counts();
    vbase = make_addr(fresh_tag(), 0, 0);
    since = cycle;
    idle_stream(vbase, 60, 64, 16'h1b20 + 16'(round), 6 + round % 3, demanded);
    tick(80 + 25 * round + urand(8));
    pf_ctrl(1'b0);
    off_at = cycle;
    tick(30 + urand(40));
    pf_ctrl(1'b1, 8 + round);
    on_at = cycle;
    wait_quiet();
    foreach (pf_model.taken[i])
    tb_check(pf_model.taken[i].at < off_at || pf_model.taken[i].at >= on_at, $sformatf(
             "toggle: the model took line %h in %0d with the prefetcher off", pf_model.taken[i].line,
             pf_model.taken[i].at));
    check_prefetch_reads(since, demanded, $sformatf("toggle round %0d", round), 1'b1);
    foreach (req_log[i]) begin
      longint line;
      if (req_log[i].cache != 0 || req_log[i].at < off_at + 8 || req_log[i].at >= on_at) continue;
      line = longint'(req_log[i].line);
      tb_check(demanded.exists(line), $sformatf(
               "toggle: read of line %h in %0d while the prefetcher was off from %0d",
               line,
               req_log[i].at,
               off_at
               ));
    end
    check_pf_counters($sformatf("toggle round %0d", round), 1'b1, 0, since);
  end
endtask

// Two PCs train in turn, one load every four cycles, while PF_CTRL.ENGINE is
// written 1, 2, 0 and so on every 3 to 9 cycles. The misses' replays make the
// lane slots inexact, so the reads are held to the lines asked for or offered
// and the counters to those of the model's engines and training queue. Every
// line the model offered must come from an engine that was selected in the
// cycle of its update and in the two cycles after it.
task automatic test_prefetch_engine_switch();
  localparam int Loads = 120;
  home_lat_mode = 0;
  for (int round = 0; round < 3; round++) begin
    bit demanded[longint];
    longint since;
    longint switch_at[$];
    int switch_to[$];
    int engine;
    paddr_t first;
    paddr_t second;
    longint start;
    restart();
    pf_clear_counts();
    first  = make_addr(fresh_tag(), 0, 0);
    second = make_addr(fresh_tag(), 0, 0);
    since  = cycle;
    start  = cycle + 4;
    idle_stream(first, Loads / 2, 64, 16'h3c40 + 16'(round), 8, demanded, start);
    idle_stream(second, Loads / 2, 128 + 64 * round, 16'h5e80 + 16'(round), 8, demanded, start + 4);
    switch_at.push_back(since);
    switch_to.push_back(pf_engine);
    engine = 1;
    while (cycle < start + 4 * Loads) begin
      tick(1 + urand(6));
      pf_ctrl(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, engine);
      switch_at.push_back(cycle);
      switch_to.push_back(engine);
      engine = (engine + 1) % 3;
    end
    wait_quiet();
    check_prefetch_reads(since, demanded, $sformatf("engine switch round %0d", round), 1'b0);
    check_pf_counters($sformatf("engine switch round %0d", round), 1'b0);
    foreach (pf_model.offered_at[i]) begin
      if (pf_model.offered_at[i] < since) continue;
      for (longint at = pf_model.offered_at[i] - 2; at <= pf_model.offered_at[i]; at++) begin
        int selected;
        foreach (switch_at[k]) if (switch_at[k] <= at) selected = switch_to[k];
        tb_check(pf_model.offered_by[i] == mdl_tb_pf_pkg::PF_BY_STRIDE ?
                     selected != mdl_tb_pf_pkg::PF_ENGINE_DELTA :
                     selected != mdl_tb_pf_pkg::PF_ENGINE_STRIDE, $sformatf(
                 "engine switch: line %h offered in %0d by the %s engine, which ENGINE %0d left out in %0d",
                 pf_model.offered_lines[i],
                 pf_model.offered_at[i],
                 pf_model.offered_by[i].name(),
                 selected,
                 at
                 ));
      end
    end
  end
endtask

// Reset falls in the middle of a stream, with a load of the stream waiting to be
// presented in the first cycle after it. The load is accepted and answered, the
// prefetcher starts untrained with PF_CTRL at its reset value, and the stream
// that follows must train anew.
task automatic test_prefetch_reset();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    bit demanded[longint];
    bit after[longint];
    longint since;
    longint reset_end;
    paddr_t vbase;
    paddr_t next;
    int id;
    restart();
    vbase = make_addr(fresh_tag(), 0, 0);
    idle_stream(vbase, 40, 64, 16'h4c30 + 16'(round), 4 + round % 3, demanded);
    tick(40 + 13 * round + urand(8));
    @(posedge clk);
    #3 rst_n = 1'b0;
    for (int p = 0; p < NUM_LD_PORTS; p++) ld_q[0][p].delete();
    next = vbase + 64 * 41;
    id = ld_with_pc(0, round % NUM_LD_PORTS, next, 16'h4c30 + 16'(round), 0);
    tick(3 + urand(4));
    #1 rst_n = 1'b1;
    reset_end = cycle;
    wait_load(id);
    tb_check(ld_log[id].accept >= reset_end, "stream reset: a load was accepted in reset");
    figure($sformatf("prefetch_reset_%0d_first_accept", round), real'(ld_log[id].accept - reset_end),
           "cycles");
    tb_check(ld_log[id].status == STATUS_DONE, $sformatf(
             "stream reset: first load after reset answered %s", ld_log[id].status.name()));
    since = reset_end;
    after[line_key(next)] = 1'b1;
    idle_stream(next + 64, 30, 64, 16'h4c30 + 16'(round), 5, after);
    wait_quiet();
    check_prefetch_reads(since, after, $sformatf("after reset, round %0d", round), 1'b1);
    check_pf_counters($sformatf("after reset, round %0d", round), 1'b1, 0, since);
  end
endtask

// ---------------------------------------------------------------------------
// Random traffic with strided streams
// ---------------------------------------------------------------------------

// Random loads, stores and RFOs over a pool of lines, mixed with strided
// streams from a few PCs over pages of their own, under the reference model.
// DISTANCE changes halfway, and ENABLE is cleared and set again later.
// Every read is for a line the test asked for or that the model offered to the
// prefetch queue, and training drops equal the model's.
task automatic test_random_prefetch();
  localparam int Streams = 4;
  bit demanded[longint];
  paddr_t stream_base[Streams];
  int stream_pos[Streams];
  int stream_stride[Streams];
  longint since;
  home_lat_mode = 2;
  restart();
  apply_mode_knobs();
  pf_ctrl(1'b1, 4 + urand(20));
  pf_clear_counts();
  since = cycle;
  make_pool(96, 6);
  foreach (pool[i]) demanded[line_key(pool[i])] = 1'b1;
  for (int s = 0; s < Streams; s++) begin
    stream_base[s] = make_addr(fresh_tag(), 0, urand(8));
    stream_pos[s] = 0;
    stream_stride[s] = (urand(2) ? 1 : -1) * 64 * (1 + urand(3));
    if (stream_stride[s] < 0) stream_base[s] += paddr_t'(mdl_tb_pf_pkg::PAGE_BYTES - 64);
  end
  for (int i = 0; i < 3000; i++) begin
    if (chance(30)) begin
      int s;
      paddr_t addr;
      s = urand(Streams);
      addr = stream_base[s] + paddr_t'(stream_stride[s] * stream_pos[s]);
      stream_pos[s]++;
      if (stream_pos[s] * (stream_stride[s] < 0 ? -stream_stride[s] : stream_stride[s]) >=
          mdl_tb_pf_pkg::PAGE_BYTES) begin
        stream_base[s] = make_addr(fresh_tag(), 0, urand(8));
        if (stream_stride[s] < 0) stream_base[s] += paddr_t'(mdl_tb_pf_pkg::PAGE_BYTES - 64);
        stream_pos[s] = 0;
      end
      demanded[line_key(addr)] = 1'b1;
      if (chance(10)) begin
        void'(st(0, addr, rand64(), random_mask()));
      end else begin
        void'(ld_with_pc(0, urand(NUM_LD_PORTS), addr, 16'h7100 + 16'(64 * s), 0));
      end
    end else begin
      random_traffic(1, 35, 10, 1);
    end
    if (i % 6 == 5) begin
      while (queued(0) > 24 && !test_over) tick();
      tick(urand(3));
    end
    if (i == 1500) pf_ctrl(1'b1, urand(30));
    if (i == 2200) pf_ctrl(1'b0, 8);
    if (i == 2350) pf_ctrl(1'b1, 8 + urand(40));
  end
  wait_quiet();
  foreach (pool[i]) begin
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, pool[i] | paddr_t'(8 * w)));
    if (i % 8 == 7) wait_quiet();
  end
  wait_quiet();
  check_prefetch_reads(since, demanded, "random streams", 1'b0);
  check_pf_counters("random streams", 1'b0);
  figure("random_prefetch_lines_offered", real'(pf_model.offered_lines.size()), "lines");
endtask

`include "delta_tests.svh"

// Dispatch
`MDL_TEST("prefetch_port_wait", test_prefetch_port_wait())
`MDL_TEST("prefetch_page_cross", test_prefetch_page_cross())
`MDL_TEST("prefetch_toggle", test_prefetch_toggle())
`MDL_TEST("prefetch_engine_switch", test_prefetch_engine_switch())
`MDL_TEST("prefetch_reset", test_prefetch_reset())
`MDL_TEST("random_prefetch", test_random_prefetch())
