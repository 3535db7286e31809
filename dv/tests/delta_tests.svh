// Delta engine at the top level: repeating line patterns from one PC under each ENGINE setting

// ---------------------------------------------------------------------------
// Cover points, from the model's updates
// ---------------------------------------------------------------------------

cp_pf_delta_period_1 : cover property (@(posedge clk) pf_seen.period[1]);
cp_pf_delta_period_2 : cover property (@(posedge clk) pf_seen.period[2]);
cp_pf_delta_period_3 : cover property (@(posedge clk) pf_seen.period[3]);
cp_pf_delta_period_4 : cover property (@(posedge clk) pf_seen.period[4]);
cp_pf_delta_own_period : cover property (@(posedge clk) pf_seen.own_period);
cp_pf_delta_skipped_2 : cover property (@(posedge clk) pf_seen.skipped[2]);
cp_pf_delta_skipped_3 : cover property (@(posedge clk) pf_seen.skipped[3]);
cp_pf_delta_passed : cover property (@(posedge clk) pf_seen.passed);
cp_pf_both_stride_wins : cover property (@(posedge clk) pf_seen.stride_wins);
cp_pf_both_delta_wins : cover property (@(posedge clk) pf_seen.delta_wins);

// ---------------------------------------------------------------------------
// Patterns and their streams
// ---------------------------------------------------------------------------

typedef struct {
  string name;
  int    steps[$];
} delta_pattern_t;

function automatic delta_pattern_t delta_pattern(string name, int steps[$]);
  delta_pattern_t pattern;
  pattern.name  = name;
  pattern.steps = steps;
  return pattern;
endfunction

function automatic void delta_patterns(output delta_pattern_t patterns[$]);
  int steps[$];
  patterns.delete();
  steps = {1, 2};
  patterns.push_back(delta_pattern("1_2", steps));
  steps = {1, 1, 2};
  patterns.push_back(delta_pattern("1_1_2", steps));
  steps = {1, 1, 1, 2};
  patterns.push_back(delta_pattern("1_1_1_2", steps));
  steps = {3, -1, 2};
  patterns.push_back(delta_pattern("3_m1_2", steps));
endfunction

// An empty order: loads in the pattern's own order
int in_order[$];

// Line offsets of a pattern's first count loads, from 0
function automatic void pattern_offsets(int steps[$], int count, output int offsets[$]);
  int offset;
  offsets.delete();
  offset = 0;
  for (int i = 0; i < count; i++) begin
    offsets.push_back(offset);
    offset += steps[i%steps.size()];
  end
endfunction

// Swaps loads of a stream by one or two places, in windows of three that do
// not overlap, so every load lands at most two places from its own
function automatic void swap_order(int count, int pct, output int order[$]);
  order.delete();
  for (int i = 0; i < count; i++) order.push_back(i);
  for (int i = 0; i + 2 < count; i += 3) begin
    int first;
    int second;
    int keep;
    if (!chance(pct)) continue;
    case (urand(3))
      0: begin
        first  = i;
        second = i + 1;
      end
      1: begin
        first  = i + 1;
        second = i + 2;
      end
      default: begin
        first  = i;
        second = i + 2;
      end
    endcase
    keep = order[first];
    order[first] = order[second];
    order[second] = keep;
  end
endfunction

function automatic longint physical_line(paddr_t vaddr);
  tlb_entry_t entry;
  entry = tlb_lookup(0, vaddr[VA_W-1:PAGE_OFF_W]);
  return longint'({entry.ppn, vaddr[PAGE_OFF_W-1:LINE_OFF_W]});
endfunction

// Loads of several streams waiting to be queued in the order of their cycles,
// since each port takes its loads in order
typedef struct {
  paddr_t          vaddr;
  logic [PC_W-1:0] pc;
  longint          at;
} stream_load_t;

stream_load_t stream_held[$];

task automatic stream_release();
  stream_held.sort() with (item.at);
  foreach (stream_held[i])
  void'(ld_with_pc(0, i % NUM_LD_PORTS, stream_held[i].vaddr, stream_held[i].pc,
                   stream_held[i].at));
  stream_held.delete();
endtask

// The loads of a pattern from one PC, one every gap cycles in the given order.
// With hold set they wait for stream_release.
task automatic pattern_stream(paddr_t first, int steps[$], int count, logic [PC_W-1:0] pc,
                              int gap, inout bit demanded[longint], output int ids[$],
                              input int order[$], input longint start = 0, bit hold = 1'b0);
  int offsets[$];
  pattern_offsets(steps, count, offsets);
  if (start == 0) start = cycle + 4;
  ids.delete();
  for (int i = 0; i < count; i++) begin
    paddr_t vaddr;
    int position;
    position = (order.size() == count) ? order[i] : i;
    vaddr = first + paddr_t'(64 * offsets[position]);
    demanded[physical_line(vaddr)] = 1'b1;
    if (hold) stream_held.push_back('{vaddr, pc, start + longint'(gap * i)});
    else ids.push_back(ld_with_pc(0, i % NUM_LD_PORTS, vaddr, pc, start + longint'(gap * i)));
  end
endtask

// The earliest read of each line of cache 0 since a cycle
function automatic void first_reads(longint since, output longint reads[longint]);
  reads.delete();
  foreach (req_log[i]) begin
    longint line;
    if (req_log[i].cache != 0 || req_log[i].at < since) continue;
    if (!(req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})) continue;
    line = longint'(req_log[i].line);
    if (!reads.exists(line) || req_log[i].at < reads[line]) reads[line] = req_log[i].at;
  end
endfunction

// Share of the loads from skip on that found their line present or in flight
// for a prefetch. A load is counted when it hit in t+5, or when its line was
// read before the load could have sent a read of its own: a demand miss sends
// its read own_read cycles after its acceptance at the earliest, which the
// stream's first load, on a line nothing fetched, shows.
function automatic real covered_share(int ids[$], int skip, longint since, string what);
  longint reads[longint];
  longint own_read;
  int covered;
  int counted;
  first_reads(since, reads);
  if (!ld_log.exists(ids[0]) || !reads.exists(line_key(ld_log[ids[0]].paddr))) begin
    tb_error($sformatf("%s: the stream's first load sent no read", what));
    return 0.0;
  end
  own_read = reads[line_key(ld_log[ids[0]].paddr)] - ld_log[ids[0]].accept;
  covered = 0;
  counted = 0;
  for (int i = skip; i < ids.size(); i++) begin
    ld_log_t record;
    longint line;
    if (!ld_log.exists(ids[i])) begin
      tb_error($sformatf("%s: load %0d of the stream was never answered", what, i));
      continue;
    end
    record = ld_log[ids[i]];
    line = line_key(record.paddr);
    counted++;
    if (record.resp - record.accept == 5 ||
        (reads.exists(line) && reads[line] < record.accept + own_read))
      covered++;
  end
  return (counted == 0) ? 0.0 : 100.0 * real'(covered) / real'(counted);
endfunction

// Lines a pattern visits from its first line on, past the stream's end by
// more than the largest DISTANCE
function automatic void pattern_lines(paddr_t first, int steps[$], int count,
                                      output bit lines[longint]);
  int offsets[$];
  pattern_offsets(steps, count + 80, offsets);
  lines.delete();
  foreach (offsets[i]) lines[physical_line(first + paddr_t'(64 * offsets[i]))] = 1'b1;
endfunction

// Updates of the delta table by one PC from a cycle on that found no pattern (rule 6)
function automatic int delta_breaks(logic [PC_W-1:0] pc, longint since);
  int count;
  count = 0;
  foreach (pf_model.delta_updates[i]) begin
    if (pf_model.delta_updates[i].pc != pc || pf_model.delta_updates[i].at < since) continue;
    if (pf_model.delta_updates[i].rule == mdl_tb_pf_pkg::DELTA_OTHER) count++;
  end
  return count;
endfunction

// ---------------------------------------------------------------------------
// Streams against the 15-cycle L2
// ---------------------------------------------------------------------------

// One pattern, one load every four cycles, from line 0 of a fresh page over
// several pages that follow it physically. Returns the share of loads after
// the first 64 that found their line present or in flight.
task automatic delta_stream(delta_pattern_t pattern, int engine, int count, output real covered);
  localparam int Gap = 4;
  localparam int Warmup = 64;
  bit demanded[longint];
  int ids[$];
  paddr_t first;
  longint since;
  string what;
  what = $sformatf("pattern %s, engine %0d", pattern.name, engine);
  restart();
  pf_ctrl(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, engine);
  pf_clear_counts();
  first = make_addr(fresh_tag(), 0, urand(WORDS_PER_LINE));
  since = cycle;
  pattern_stream(first, pattern.steps, count, 16'h5a40, Gap, demanded, ids, in_order);
  wait_quiet();
  covered = covered_share(ids, Warmup, since, what);
  check_prefetch_reads(since, demanded, what, 1'b1);
  check_pf_counters(what, 1'b0);
endtask

// Each pattern under the delta engine, against the target, and under the
// stride engine beside it
task automatic test_delta_streams();
  localparam int Count = 400;
  delta_pattern_t patterns[$];
  home_lat_mode = 0;
  delta_patterns(patterns);
  foreach (patterns[i]) begin
    real delta_share;
    real stride_share;
    delta_stream(patterns[i], mdl_tb_pf_pkg::PF_ENGINE_DELTA, Count, delta_share);
    delta_stream(patterns[i], mdl_tb_pf_pkg::PF_ENGINE_STRIDE, Count, stride_share);
    figure($sformatf("delta_stream_%s_covered", patterns[i].name), delta_share, "percent");
    figure($sformatf("delta_stream_%s_covered_stride", patterns[i].name), stride_share,
           "percent");
    tb_check(delta_share >= 90.0, $sformatf(
             "pattern %s: %0.1f%% of the loads after the first 64 found their line present or in flight, the target is 90%%",
             patterns[i].name, delta_share));
  end
endtask

// One pattern with a load offered every cycle. Two Data beats a line fill
// the response channel at one line per two cycles, and the stream asks for
// more than that, so the channel must stay busy once the engine has locked.
// Returns the share of the cycles from the acceptance of load 64 to the
// presentation of the last load in which a Data beat was taken.
task automatic delta_stream_busy(delta_pattern_t pattern, int engine, bit enable,
                                 output real busy);
  localparam int Count = 640;
  localparam int Warmup = 64;
  bit demanded[longint];
  int ids[$];
  paddr_t first;
  longint since;
  longint window_start;
  longint window_end;
  longint beats_start;
  longint beats_end;
  longint beats_at[longint];
  string what;
  what = $sformatf("busy pattern %s, engine %0d, enable %0d", pattern.name, engine, enable);
  restart();
  pf_ctrl(enable, mdl_tb_pf_pkg::PF_DISTANCE_RESET, engine);
  pf_clear_counts();
  first = make_addr(fresh_tag(), 0, urand(WORDS_PER_LINE));
  since = cycle;
  pattern_stream(first, pattern.steps, Count, 16'h6b50, 1, demanded, ids, in_order);
  while (!ld_log.exists(ids[Warmup]) && !test_over) begin
    beats_at[cycle] = rsp_data_beats;
    tick();
  end
  window_start = ld_log[ids[Warmup]].accept;
  beats_start = beats_at[window_start];
  while (ld_q[0][0].size() > 0 || ld_q[0][1].size() > 0 || ld_q[0][2].size() > 0) tick();
  window_end = cycle;
  beats_end = rsp_data_beats;
  wait_quiet();
  busy = 100.0 * real'(beats_end - beats_start) / real'(window_end - window_start);
  check_prefetch_reads(since, demanded, what, 1'b0);
  check_pf_counters(what, 1'b0);
endtask

// Each pattern under the delta engine, against the target, and beside it
// under the stride engine and with the prefetcher off
task automatic test_delta_stream_busy();
  delta_pattern_t patterns[$];
  home_lat_mode = 0;
  delta_patterns(patterns);
  foreach (patterns[i]) begin
    real delta_busy;
    real stride_busy;
    real off_busy;
    delta_stream_busy(patterns[i], mdl_tb_pf_pkg::PF_ENGINE_DELTA, 1'b1, delta_busy);
    delta_stream_busy(patterns[i], mdl_tb_pf_pkg::PF_ENGINE_STRIDE, 1'b1, stride_busy);
    delta_stream_busy(patterns[i], mdl_tb_pf_pkg::PF_ENGINE_DELTA, 1'b0, off_busy);
    figure($sformatf("delta_stream_busy_%s", patterns[i].name), delta_busy, "percent");
    figure($sformatf("delta_stream_busy_%s_stride", patterns[i].name), stride_busy, "percent");
    figure($sformatf("delta_stream_busy_%s_off", patterns[i].name), off_busy, "percent");
    tb_check(delta_busy >= 90.0, $sformatf(
             "pattern %s: fill channel busy %0.1f%% of the stream's cycles, the target is 90%%",
             patterns[i].name, delta_busy));
  end
endtask

// The same patterns with training loads of one PC swapped by one or two
// places. After the first 64 loads the model takes no load as a break of the
// pattern, the design reads no line off the pattern, and its reads are the
// model's.
task automatic test_delta_swapped();
  localparam int Count = 400;
  localparam int Warmup = 64;
  localparam int Gap = 4;
  delta_pattern_t patterns[$];
  home_lat_mode = 0;
  delta_patterns(patterns);
  foreach (patterns[i]) begin
    bit demanded[longint];
    bit on_pattern[longint];
    int ids[$];
    int order[$];
    paddr_t first;
    longint since;
    longint locked_from;
    logic [PC_W-1:0] pc;
    int off_pattern;
    int swapped;
    real share;
    string what;
    what = $sformatf("swapped pattern %s", patterns[i].name);
    pc = 16'h7c60 + 16'(2 * i);
    restart();
    pf_ctrl(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, mdl_tb_pf_pkg::PF_ENGINE_DELTA);
    pf_clear_counts();
    first = make_addr(fresh_tag(), 0, urand(WORDS_PER_LINE));
    swap_order(Count, 60, order);
    swapped = 0;
    foreach (order[j]) if (order[j] != j) swapped++;
    since = cycle;
    pattern_stream(first, patterns[i].steps, Count, pc, Gap, demanded, ids, order);
    wait_quiet();

    locked_from = ld_log[ids[Warmup]].accept;
    tb_check(delta_breaks(pc, locked_from) == 0, $sformatf(
             "%s: the model breaks the pattern %0d times after the first %0d loads", what,
             delta_breaks(pc, locked_from), Warmup));
    pattern_lines(first, patterns[i].steps, Count, on_pattern);
    off_pattern = 0;
    foreach (req_log[j]) begin
      if (req_log[j].cache != 0 || req_log[j].at < locked_from) continue;
      if (!(req_log[j].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})) continue;
      if (on_pattern.exists(longint'(req_log[j].line))) continue;
      off_pattern++;
      if (off_pattern <= 4)
        tb_error($sformatf("%s: read of line %h in %0d, off the pattern", what, req_log[j].line,
                           req_log[j].at));
    end
    share = covered_share(ids, Warmup, since, what);
    figure($sformatf("delta_swapped_%s_covered", patterns[i].name), share, "percent");
    figure($sformatf("delta_swapped_%s_moved", patterns[i].name), real'(swapped), "loads");
    check_prefetch_reads(since, demanded, what, 1'b1);
    check_pf_counters(what, 1'b0);
  end
endtask

// ---------------------------------------------------------------------------
// Page edges, negative steps, a change of period
// ---------------------------------------------------------------------------

// Patterns that start a few steps before the end of a page, upwards, and
// before the start of one, downwards. In half the rounds the next virtual page
// maps to a physical page away from the first. No prefetch leaves the
// trigger's page, and the reads are the model's.
task automatic test_delta_page_edges();
  delta_pattern_t patterns[$];
  home_lat_mode = 0;
  delta_patterns(patterns);
  for (int round = 0; round < 8; round++) begin
    bit demanded[longint];
    int steps[$];
    int ids[$];
    int offsets[$];
    paddr_t vbase;
    paddr_t first;
    longint since;
    longint first_page;
    bit down;
    bit remap;
    int span;
    string what;
    steps = patterns[round%patterns.size()].steps;
    down = round >= 4;
    remap = round % 2 == 1;
    if (down) foreach (steps[j]) steps[j] = -steps[j];
    what = $sformatf("page edge round %0d", round);
    restart();
    pf_ctrl(1'b1, (round % 3 == 2) ? 6 : mdl_tb_pf_pkg::PF_DISTANCE_RESET,
            mdl_tb_pf_pkg::PF_ENGINE_DELTA);
    pf_clear_counts();
    vbase = make_addr(fresh_tag(), 0, 0);
    if (remap) begin
      tlb_entry_t entry;
      entry.hit = 1'b1;
      entry.fault = 1'b0;
      entry.ppn = PPN_W'(fresh_tag());
      tlb_map[0][longint'(vbase[PA_W-1:PAGE_OFF_W]) + (down ? -1 : 1)] = entry;
    end
    first_page = longint'(vbase[PA_W-1:PAGE_OFF_W]);
    // 24 loads before the edge and 24 after it
    pattern_offsets(steps, 24, offsets);
    span = offsets[23] + steps[23%steps.size()];
    if (down) first = vbase + paddr_t'(64 * (-span - 1));
    else first = vbase + paddr_t'(mdl_tb_pf_pkg::PAGE_BYTES - 64 * span);
    since = cycle;
    pattern_stream(first, steps, 48, 16'h2d70 + 16'(4 * round), 10, demanded, ids, in_order);
    wait_quiet();
    check_prefetch_reads(since, demanded, what, 1'b1);
    if (remap) begin
      foreach (req_log[i]) begin
        longint page;
        if (req_log[i].cache != 0 || req_log[i].at < since) continue;
        page = longint'(req_log[i].line) / 64;
        tb_check(page != first_page + (down ? -1 : 1), $sformatf(
                 "%s: %s for line %h, in the physical page next to the stream's first",
                 what, req_log[i].op.name(), req_log[i].line));
      end
    end
    check_pf_counters(what, 1'b0);
  end
endtask

// Negative patterns from near the top of a page down across it. The last
// visits every line twice, so that some of its candidates repeat the load's
// own line and are not offered.
task automatic test_delta_negative();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    bit demanded[longint];
    int steps[$];
    int ids[$];
    paddr_t first;
    longint since;
    string what;
    what = $sformatf("negative round %0d", round);
    case (round)
      0: steps = {-1, -2};
      1: steps = {-3, 1, -2};
      2: steps = {-1, -1, -1, -2};
      3: steps = {2, -3};
      4: steps = {-2};
      default: steps = {-2, 1};
    endcase
    restart();
    pf_ctrl(1'b1, 8 + 6 * round, mdl_tb_pf_pkg::PF_ENGINE_DELTA);
    pf_clear_counts();
    first = make_addr(fresh_tag(), 60 - round, urand(WORDS_PER_LINE));
    since = cycle;
    pattern_stream(first, steps, 90, 16'h3e80 + 16'(2 * round), 8, demanded, ids, in_order);
    wait_quiet();
    check_prefetch_reads(since, demanded, what, 1'b1);
    check_pf_counters(what, 1'b0);
  end
endtask

// One PC changes its pattern in mid-stream: period 2, then 4, then 1, then 3,
// with a jump out of the delta range between two of them
task automatic test_delta_period_change();
  home_lat_mode = 0;
  for (int round = 0; round < 3; round++) begin
    bit demanded[longint];
    paddr_t page;
    paddr_t next;
    longint since;
    longint start;
    int issued;
    string what;
    what = $sformatf("period change round %0d", round);
    restart();
    pf_ctrl(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, mdl_tb_pf_pkg::PF_ENGINE_DELTA);
    pf_clear_counts();
    page = make_addr(fresh_tag(), 0, 0);
    next = page;
    since = cycle;
    start = cycle + 4;
    issued = 0;
    for (int p = 0; p < 5; p++) begin
      int steps[$];
      int ids[$];
      int offsets[$];
      int length;
      case (p)
        0: steps = {1, 2};
        1: steps = {1, 1, 1, 2};
        2: steps = {2};
        3: steps = {3, -1, 2};
        default: steps = {1, 3};
      endcase
      length = 14 + urand(10);
      // A jump of a whole page between two phases in round 1
      if (round == 1 && p == 2) next += paddr_t'(mdl_tb_pf_pkg::PAGE_BYTES);
      pattern_stream(next, steps, length, 16'h4f90, 7 + round, demanded, ids, in_order,
                     start + longint'((7 + round) * issued));
      pattern_offsets(steps, length + 1, offsets);
      next += paddr_t'(64 * offsets[length]);
      issued += length;
    end
    wait_quiet();
    check_prefetch_reads(since, demanded, what, 1'b1);
    check_pf_counters(what, 1'b0);
  end
endtask

// ---------------------------------------------------------------------------
// PF_CTRL under a stream, and reset
// ---------------------------------------------------------------------------

// DISTANCE and ENGINE change every few dozen cycles while two PCs run patterns
// and a third a stride. Every change applies from the cycle after its access
// phase, a write of ENGINE 3 reads back as 2, and a deselected engine's table
// and triggers in flight are dropped.
// Both line counters are the model's, and every read is for a line the model
// offered. The streams' lines meet fills of the other streams' lines in their
// sets, where a prefetch ends without a count, so the reads are not compared
// in order.
task automatic test_delta_mid_stream();
  home_lat_mode = 0;
  for (int round = 0; round < 4; round++) begin
    bit demanded[longint];
    int ids[$];
    int steps[$];
    longint since;
    longint start;
    string what;
    what = $sformatf("mid-stream round %0d", round);
    restart();
    pf_ctrl(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, urand(3));
    pf_clear_counts();
    since = cycle;
    start = cycle + 4;
    steps = {1, 2};
    pattern_stream(make_addr(fresh_tag(), 0, 0), steps, 100, 16'h1a10, 24, demanded, ids, in_order,
                   start, 1'b1);
    steps = {1, 1, 1, 2};
    pattern_stream(make_addr(fresh_tag(), 0, 1), steps, 90, 16'h1a32, 26, demanded, ids,
                   in_order, start + 4, 1'b1);
    steps = {1};
    pattern_stream(make_addr(fresh_tag(), 0, 2), steps, 90, 16'h1a54, 26, demanded, ids,
                   in_order, start + 8, 1'b1);
    stream_release();
    for (int change = 0; change < 30; change++) begin
      logic [APB_DATA_W-1:0] value;
      int distance;
      int engine;
      tick(30 + urand(40));
      distance = chance(20) ? urand(3) : 2 + urand(40);
      engine = urand(4);
      pf_ctrl(1'b1, distance, engine);

      // A write of ENGINE 3 is stored as 2
      apb_read(0, REG_PF_CTRL, value);
      tb_check(value == pf_ctrl_value(1'b1, distance, (engine == 3) ? 2 : engine), $sformatf(
               "%s: PF_CTRL reads %h after a write of DISTANCE %0d and ENGINE %0d", what, value,
               distance, engine));
    end
    wait_quiet();
    check_prefetch_reads(since, demanded, what, 1'b0);
    check_pf_counters(what, 1'b0);
  end
endtask

// ENABLE is cleared under a pattern and set again later with the delta engine
// on. Nothing is read for a prefetch while it is clear, and the pattern must
// be learnt anew afterwards.
task automatic test_delta_toggle();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    bit demanded[longint];
    int ids[$];
    longint since;
    longint off_at;
    longint on_at;
    int engine;
    int steps[$];
    string what;
    what = $sformatf("delta toggle round %0d", round);
    engine = (round % 2 == 0) ? mdl_tb_pf_pkg::PF_ENGINE_DELTA : mdl_tb_pf_pkg::PF_ENGINE_BOTH;
    restart();
    pf_ctrl(1'b1, mdl_tb_pf_pkg::PF_DISTANCE_RESET, engine);
    pf_clear_counts();
    since = cycle;
    if (round < 3) steps = {1, 2};
    else steps = {3, -1, 2};
    pattern_stream(make_addr(fresh_tag(), 0, 0), steps, 70, 16'h2b20 + 16'(2 * round),
                   6 + round % 3, demanded, ids, in_order);
    tick(90 + 25 * round + urand(8));
    pf_ctrl(1'b0, mdl_tb_pf_pkg::PF_DISTANCE_RESET, engine);
    off_at = cycle;
    tick(30 + urand(40));
    pf_ctrl(1'b1, 8 + round, engine);
    on_at = cycle;
    wait_quiet();
    foreach (req_log[i]) begin
      longint line;
      if (req_log[i].cache != 0 || req_log[i].at < off_at + 8 || req_log[i].at >= on_at) continue;
      line = longint'(req_log[i].line);
      tb_check(demanded.exists(line), $sformatf(
               "%s: read of line %h in %0d while the prefetcher was off from %0d", what, line,
               req_log[i].at, off_at));
    end
    check_prefetch_reads(since, demanded, what, 1'b1);
    check_pf_counters(what, 1'b0);
  end
endtask

// Reset falls while a pattern is being learnt, with a load of it waiting for
// the first cycle after reset. PF_CTRL comes back at its reset value, so that
// load trains the stride engine unless the run's ENGINE write has taken effect,
// and the pattern that follows is learnt anew.
task automatic test_delta_reset();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    bit demanded[longint];
    bit after[longint];
    int ids[$];
    int offsets[$];
    longint since;
    longint reset_end;
    paddr_t first;
    paddr_t next;
    int steps[$];
    int id;
    logic [PC_W-1:0] pc;
    restart();
    if (round % 2 == 0) steps = {1, 1, 2};
    else steps = {2, -1};
    pc = 16'h4d40 + 16'(2 * round);
    first = make_addr(fresh_tag(), 0, 0);
    pattern_stream(first, steps, 40, pc, 4 + round % 3, demanded, ids, in_order);
    tick(20 + 11 * round + urand(8));
    @(posedge clk);
    #3 rst_n = 1'b0;
    for (int p = 0; p < NUM_LD_PORTS; p++) ld_q[0][p].delete();
    pattern_offsets(steps, 42, offsets);
    next = first + paddr_t'(64 * offsets[40]);
    id = ld_with_pc(0, round % NUM_LD_PORTS, next, pc, 0);
    tick(3 + urand(4));
    #1 rst_n = 1'b1;
    reset_end = cycle;
    wait_load(id);
    tb_check(ld_log[id].accept >= reset_end, "delta reset: a load was accepted in reset");
    figure($sformatf("delta_reset_%0d_first_accept", round), real'(ld_log[id].accept - reset_end),
           "cycles");
    tb_check(ld_log[id].status == STATUS_DONE, $sformatf(
             "delta reset: first load after reset answered %s", ld_log[id].status.name()));
    since = reset_end;
    after[line_key(next)] = 1'b1;
    pattern_stream(first + paddr_t'(64 * offsets[41]), steps, 40, pc, 5, after, ids, in_order);
    wait_quiet();
    check_prefetch_reads(since, after, $sformatf("delta after reset, round %0d", round), 1'b1);
    check_pf_counters($sformatf("delta after reset, round %0d", round), 1'b0);
  end
endtask

// Dispatch
`MDL_TEST("delta_streams", test_delta_streams())
`MDL_TEST("delta_stream_busy", test_delta_stream_busy())
`MDL_TEST("delta_swapped", test_delta_swapped())
`MDL_TEST("delta_page_edges", test_delta_page_edges())
`MDL_TEST("delta_negative", test_delta_negative())
`MDL_TEST("delta_period_change", test_delta_period_change())
`MDL_TEST("delta_mid_stream", test_delta_mid_stream())
`MDL_TEST("delta_toggle", test_delta_toggle())
`MDL_TEST("delta_reset", test_delta_reset())
