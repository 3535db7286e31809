// Streams and miss modes: fill channel under a prefetched stream, a TSO store
// stream, and one trace in each miss mode against a model of the mode table

`include "prefetch_tests.svh"

// Queues a load with a given PC, so that a stream trains one prefetcher entry
function automatic int ld_with_pc(int c, int p, paddr_t addr, logic [PC_W-1:0] pc, longint at);
  ld_item_t item;
  item.id = next_id++;
  item.vaddr = addr;
  item.size = SIZE_D;
  item.sign = 1'b0;
  item.pc = pc;
  item.not_before = at;
  ld_q[c][p].push_back(item);
  return item.id;
endfunction

// ---------------------------------------------------------------------------
// Prefetched read stream
// ---------------------------------------------------------------------------

// One load a line, one line every two cycles on average, against the 15-cycle L2,
// with the prefetcher on. The stream has 3,000 loads. The first 400 warm it up,
// and while the next 2,400 fall due (4,800 cycles) the Data beats must fill at
// least 90% of the response channel's cycles. The fill buffer can fall behind
// slowly, so the window is long and leaves out the last loads as well. With one
// load a cycle the loads come from one PC and keep one offset in the line, as a
// strided loop does, so all of them use one bank. With three a cycle the loop is
// unrolled three times: each port has a PC of its own striding three times as
// far, and a word of its own. A load_port of 0 to 2 puts every load of the
// one-a-cycle stream on that port, and -1 hands them to the ports in turn. The
// residency is the mean time from the first Data beat to the CompAck of the
// fills whose first beat came in the window.
//
// We draw the start line in the page from the seed, like the word, because the
// figures depend on where in the page the stream starts and line 0 is one of
// the best starts.
task automatic stream_busy(int stride, int per_cycle, string name, output real busy,
                           output real residency, input int load_port = -1);
  localparam int Loads = 3000;
  localparam int WindowFirst = 400;
  localparam int WindowLast = 2800;
  localparam int PageLines = 1 << (PAGE_OFF_W - LINE_OFF_W);
  int first_line;
  paddr_t base;
  longint start;
  longint window_start;
  longint window_end;
  longint beats_start;
  longint beats_end;
  int useful;
  int late;
  int untracked;
  int dropped;
  int fills;
  longint residency_sum;
  bit demanded[longint];
  restart();
  pf_ctrl(1'b1);
  first_line = int'(urand(PageLines));
  base = make_addr(fresh_tag(), first_line, 0) | paddr_t'(8 * urand(WORDS_PER_LINE));
  figure($sformatf("prefetch_stream_%s_start_line", name), real'(first_line), "line");
  start = cycle + 4;
  for (int i = 0; i < Loads; i++) begin
    paddr_t addr;
    addr = base + paddr_t'(stride * i);
    demanded[line_key(addr)] = 1'b1;
    if (per_cycle == 1) begin
      void'(ld_with_pc(0, (load_port < 0) ? i % NUM_LD_PORTS : load_port, addr, 16'h4a40,
                       start + 2 * i));
    end else begin
      int port;
      port = i % NUM_LD_PORTS;
      void'(ld_with_pc(0, port, addr ^ paddr_t'(8 * port), 16'h4a40 + 16'(4 * port),
                       start + 2 * NUM_LD_PORTS * (i / NUM_LD_PORTS)));
    end
  end
  window_start = start + 2 * WindowFirst;
  window_end   = start + 2 * WindowLast;
  while (cycle < window_start) tick();
  beats_start = rsp_data_beats;
  while (cycle < window_end) tick();
  beats_end = rsp_data_beats;
  wait_quiet();

  // Two beats a line
  busy = 100.0 * real'(beats_end - beats_start) / real'(window_end - window_start);

  // Fill-buffer residency
  fills = 0;
  residency_sum = 0;
  foreach (ack_log[i]) begin
    if (ack_log[i].cache != 0 || ack_log[i].beat0 < window_start || ack_log[i].beat0 >= window_end)
      continue;
    fills++;
    residency_sum += ack_log[i].at - ack_log[i].beat0;
  end
  tb_check(fills > 0, $sformatf("stream %s: no fill began in the window", name));
  residency = (fills > 0) ? real'(residency_sum) / real'(fills) : 0.0;
  figure($sformatf("prefetch_stream_%s_residency", name), residency, "cycles/line");

  read_counter(0, CNT_PF_USEFUL, useful);
  read_counter(0, CNT_PF_LATE, late);
  figure($sformatf("prefetch_stream_%s_useful", name), real'(useful), "lines");
  figure($sformatf("prefetch_stream_%s_late", name), real'(late), "lines");
  read_counter(0, CNT_UNTRACKED, untracked);
  read_counter(0, CNT_PF_DROP, dropped);
  figure($sformatf("prefetch_stream_%s_untracked", name), real'(untracked), "reads");
  figure($sformatf("prefetch_stream_%s_dropped", name), real'(dropped), "prefetches");
  check_prefetch_reads(start, demanded, $sformatf("stream %s", name), 1'b0);
  check_pf_counters($sformatf("stream %s", name), 1'b0);
endtask

// The fill channel and the fill-buffer residency of one stream against the
// README's figures
function automatic void check_stream(string what, real busy, real residency);
  tb_check(busy >= 90.0, $sformatf(
           "%s: fill channel busy %0.1f%% of the stream's cycles, the target is 90%%", what, busy));
  tb_check(residency <= 16.0, $sformatf(
           "%s: fill-buffer residency %0.2f cycles a line in the window, the target is 16", what,
           residency));
endfunction

// The one-PC stream at strides of one, two and three lines is held to the
// targets. The unrolled loop on three ports is printed for diagnosis.
// +LOAD_PORT=P instead runs the one stream of +STREAM_STRIDE bytes (64 unless
// given) with every load on port P, and holds it to the same targets.
task automatic test_prefetch_stream();
  int strides[3] = '{64, 128, 192};
  real busy;
  real residency;
  int load_port;
  int stride;
  home_lat_mode = 0;
  $display("prefetch queue of %0d entries", PFQ_ENTRIES);
  if ($value$plusargs("LOAD_PORT=%d", load_port)) begin
    if (!$value$plusargs("STREAM_STRIDE=%d", stride)) stride = 64;
    stream_busy(stride, 1, $sformatf("port%0d_%0d", load_port, stride), busy, residency,
                load_port);
    figure($sformatf("fill_channel_busy_port%0d_stride_%0d", load_port, stride), busy, "percent");
    check_stream($sformatf("stride %0d, loads on port %0d", stride, load_port), busy, residency);
    return;
  end
  foreach (strides[i]) begin
    stream_busy(strides[i], 1, $sformatf("%0d", strides[i]), busy, residency);
    figure((strides[i] == 64) ? "fill_channel_busy" :
           $sformatf("fill_channel_busy_stride_%0d", strides[i]), busy, "percent");
    check_stream($sformatf("stride %0d", strides[i]), busy, residency);
  end
  stream_busy(64, NUM_LD_PORTS, "three_ports", busy, residency);
  figure("fill_channel_busy_three_ports", busy, "percent");
endtask

// ---------------------------------------------------------------------------
// TSO store stream
// ---------------------------------------------------------------------------

// Full stores to every word of consecutive lines, one store a cycle, with an RFO
// sent eight lines ahead of the stores. The stream covers more lines than the
// cache holds, so dirty victims are written back under it. After the warm-up
// every store must be performed as a write hit: DONE in t+5, and no STORE pass
// counted as a miss.
task automatic test_tso_store_stream();
  localparam int Lines = 1024;
  localparam int Ahead = 8;
  paddr_t base;
  longint start;
  int ids[$];
  int hits;
  int misses;
  int late;
  int retried;
  real rate;
  home_lat_mode = 0;
  base = make_addr(fresh_tag(), 0, 0);

  // Warm-up: the first lines asked for ahead of the stream
  for (int i = 0; i < Ahead; i++) void'(rfo(0, base + paddr_t'(64 * i)));
  wait_quiet();
  apb_write(0, REG_CNT_CLEAR, 32'h1);

  start = cycle + 4;
  for (int i = 0; i < Lines; i++) begin
    longint at;
    at = start + longint'(WORDS_PER_LINE * i);
    if (i + Ahead < Lines) void'(rfo(0, base + paddr_t'(64 * (i + Ahead)), at));
    for (int w = 0; w < WORDS_PER_LINE; w++)
    ids.push_back(st(0, base + paddr_t'(64 * i + 8 * w), rand64(), 8'hff, at + w));
  end
  wait_quiet();

  read_counter(0, CNT_ST_HIT, hits);
  read_counter(0, CNT_ST_MISS, misses);
  late = 0;
  retried = 0;
  foreach (ids[i]) begin
    st_log_t rec;
    rec = st_log[ids[i]];
    if (rec.status != STATUS_DONE || rec.resp - rec.accept != 5) late++;
    if (rec.attempts > 1) retried++;
  end
  rate = (hits + misses == 0) ? 0.0 : 100.0 * real'(hits) / real'(hits + misses);
  figure("store_stream_hit_rate", rate, "percent");
  figure("store_stream_retried", 100.0 * real'(retried) / real'(ids.size()), "percent");
  figure("store_stream_writebacks", real'(count_requests(0, REQ_WRITE_BACK, start)), "lines");
  tb_check(misses == 0 && late == 0, $sformatf(
           "%0d STORE passes missed and %0d of %0d stores were not answered DONE in t+5",
           misses,
           late,
           ids.size()
           ));
  tb_check(hits == ids.size(), $sformatf(
           "CNT_ST_HIT counts %0d for %0d stores performed as hits", hits, ids.size()));
endtask

// ---------------------------------------------------------------------------
// One trace in every miss mode
// ---------------------------------------------------------------------------

typedef enum int {
  TRACE_RFO,
  TRACE_LOAD,
  TRACE_STREAM,  // a load of the round's stream, on a line loaded before the round
  TRACE_LATE     // a load of a line the stream prefetched, while its read is held
} trace_kind_e;

typedef struct {
  trace_kind_e kind;
  paddr_t      addr;
  int          nth;   // for TRACE_LATE, which of the stream's prefetched lines
} trace_op_t;

typedef struct {
  int              watermark;
  int              distance;
  logic [PC_W-1:0] stream_pc;
  trace_op_t       ops[$];
} trace_round_t;

typedef struct {
  req_op_e op;
  longint  line;
} expected_req_t;

typedef enum int {
  PF_OUT_ENTRY,
  PF_OUT_UNTRACKED,
  PF_OUT_L2,
  PF_OUT_DROPPED
} pf_outcome_e;

// One miss decision of the trace, by a core op or a line of the prefetch queue
typedef struct {
  longint      decided;
  bit          prefetch;
  trace_kind_e kind;
  longint      line;
} trace_event_t;

// The mode table and the ID limits of the specification, for a trace that runs
// with every response held. Nothing frees an entry or an ID until the holds are
// released, and no first beat arrives, so every prefetch entry stays reclaimable.
// A demand for a line whose prefetch-class read is held merges into its entry or
// adopts its untracked read; the merged entry is a demand entry from then on. A
// demand for a line with a READ_L2 held takes no entry, sends nothing and misses
// again after the release.
class miss_mode_model;
  int entries;
  int mode;
  int watermark;
  int busy;
  int prefetch_entries;  // busy prefetch-class entries, all reclaimable while held
  int prefetch_ids;  // prefetch-class entries, untracked reads and READ_L2
  int untracked_ids;  // untracked reads and READ_L2
  expected_req_t held[$];  // requests while held, in order
  expected_req_t tail[$];  // requests after the release, in any order
  int counts[NUM_COUNTERS];
  pf_outcome_e outcome[longint];  // prefetch-class lines by their decision
  bit joined[longint];  // a demand merged into or adopted the line's read
  bit present[longint];
  longint history[$];  // lines taken into a lane as prefetches, newest last
  int late;
  bit demanded[longint];  // lines whose demand fill installs them after the release

  function new(int entries, int mode, int watermark);
    this.entries = entries;
    this.mode = mode;
    this.watermark = watermark;
    for (int i = 0; i < NUM_COUNTERS; i++) counts[i] = 0;
  endfunction

  function void send(req_op_e op, longint line);
    expected_req_t req;
    req.op   = op;
    req.line = line;
    held.push_back(req);
  endfunction

  function void later(req_op_e op, longint line);
    expected_req_t req;
    req.op   = op;
    req.line = line;
    tail.push_back(req);
  endfunction

  function bit new_untracked_allowed();
    return prefetch_ids + 1 <= 56 - entries && untracked_ids + 1 <= UNTRACKED_MAX;
  endfunction

  function bit outstanding(longint line);
    return outcome.exists(line) && outcome[line] != PF_OUT_DROPPED;
  endfunction

  // A line taken from the prefetch queue, recorded in the history table
  function void prefetch(longint line);
    history.push_back(line);
    if (history.size() > mdl_tb_pf_pkg::PF_HISTORY) void'(history.pop_front());
    prefetch_class(line, REQ_READ_SHARED);
  endfunction

  function void prefetch_class(longint line, req_op_e op = REQ_READ_UNIQUE);
    if (present.exists(line) || outstanding(line)) return;
    if (busy + 1 <= watermark && prefetch_ids + 1 <= 56 - entries && busy < entries) begin
      busy++;
      prefetch_entries++;
      prefetch_ids++;
      outcome[line] = PF_OUT_ENTRY;
      send(op, line);
      return;
    end
    if (mode == MODE_STANDARD || !new_untracked_allowed()) begin
      counts[CNT_PF_DROP]++;
      outcome[line] = PF_OUT_DROPPED;
      return;
    end
    prefetch_ids++;
    untracked_ids++;
    if (mode == MODE_RECLAIM) begin
      counts[CNT_UNTRACKED]++;
      outcome[line] = PF_OUT_UNTRACKED;
      send(op, line);
    end else begin
      counts[CNT_L2_ONLY]++;
      outcome[line] = PF_OUT_L2;
      send(REQ_READ_L2, line);
    end
  endfunction

  function void demand(longint line);
    if (present.exists(line)) return;
    demanded[line] = 1'b1;
    if (outstanding(line) && outcome[line] == PF_OUT_L2) begin
      // No entry and nothing sent; it misses again after the L2Ack
      later(REQ_READ_SHARED, line);
      return;
    end
    if (outstanding(line)) begin
      // The first beat counts a late prefetch if the history still holds the line
      foreach (history[i]) if (history[i] == line) late++;
      joined[line] = 1'b1;
      prefetch_ids--;
      if (outcome[line] == PF_OUT_ENTRY) begin
        prefetch_entries--;
      end else begin
        busy++;
        untracked_ids--;
      end
      return;
    end
    if (busy < entries) begin
      busy++;
      send(REQ_READ_SHARED, line);
      return;
    end
    case (mode)
      MODE_RECLAIM: begin
        if (prefetch_entries > 0) begin
          // The prefetch's sent read goes on untracked, with no check of the limits
          prefetch_entries--;
          untracked_ids++;
          counts[CNT_RECLAIM]++;
          send(REQ_READ_SHARED, line);
        end else if (new_untracked_allowed()) begin
          // Its retry hits on the untracked fill, so nothing follows
          prefetch_ids++;
          untracked_ids++;
          counts[CNT_UNTRACKED]++;
          counts[CNT_D2P]++;
          send(REQ_READ_SHARED, line);
        end else begin
          later(REQ_READ_SHARED, line);
        end
      end
      MODE_HOMELESS_D2P: begin
        if (new_untracked_allowed()) begin
          prefetch_ids++;
          untracked_ids++;
          counts[CNT_L2_ONLY]++;
          counts[CNT_D2P]++;
          send(REQ_READ_L2, line);
        end
        later(REQ_READ_SHARED, line);
      end
      default: later(REQ_READ_SHARED, line);
    endcase
  endfunction

  // A load after the release: whether it hits, and whether it is the first hit
  // on a line installed by a prefetch-class fill that no demand joined
  function bit load_after(longint line, output bit useful);
    useful = 1'b0;
    if (present.exists(line)) return 1'b1;
    present[line] = 1'b1;
    if (outcome.exists(line) && outcome[line] inside {PF_OUT_ENTRY, PF_OUT_UNTRACKED}) begin
      useful = !joined.exists(line);
      return 1'b1;
    end
    return demanded.exists(line);
  endfunction
endclass

function automatic string show_requests(expected_req_t reqs[$]);
  string text;
  text = "";
  foreach (reqs[i]) text = {text, $sformatf(" %s:%h", reqs[i].op.name(), reqs[i].line)};
  return text;
endfunction

// The requests of cache 0 between two cycles, reads only
function automatic void reads_between(longint from, longint stop, output expected_req_t reqs[$]);
  reqs.delete();
  foreach (req_log[i]) begin
    expected_req_t req;
    if (req_log[i].cache != 0 || req_log[i].at < from || req_log[i].at >= stop) continue;
    if (!(req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})) continue;
    req.op   = req_log[i].op;
    req.line = longint'(req_log[i].line);
    reqs.push_back(req);
  end
endfunction

// The shared trace. Each round opens with a stream of four loads from one PC
// over lines loaded before the round, whose last load triggers the prefetcher,
// and loads of its first and third prefetched lines while their reads are held.
// The third may have an entry, an untracked read, a READ_L2 or nothing by then,
// depending on the mode and the watermark. Rounds of
// RFOs up to and past the watermark follow, demands that fill every entry,
// demands that find only prefetch entries, demands that find none, and late
// RFOs, each op alone so that every decision sees the state left by the one
// before. It is built once and run in each mode from reset.
task automatic build_mode_trace(output trace_round_t rounds[$]);
  int set;
  set = 0;
  rounds.delete();
  for (int r = 0; r < 4; r++) begin
    trace_round_t round;
    int extra;
    int reclaiming;
    int over;
    int late_rfos;
    int stride;
    paddr_t stream;
    round.watermark = 2 + urand(5);
    round.distance = (r == 3) ? 2 : mdl_tb_pf_pkg::PF_DISTANCE_RESET;
    round.stream_pc = 16'h0a00 + 16'(34 * r);
    extra = 1 + urand(3);
    reclaiming = 1 + urand(round.watermark);
    over = 1 + urand(3);
    late_rfos = urand(3);
    stride = 64 * (1 + urand(3));
    stream = make_addr(fresh_tag(), urand(8), 0);
    for (int i = 0; i < 4; i++)
    round.ops.push_back('{TRACE_STREAM, stream + paddr_t'(stride * i), 0});
    round.ops.push_back('{TRACE_LATE, '0, 0});
    round.ops.push_back('{TRACE_LATE, '0, 2});
    for (int i = 0; i < round.watermark + extra; i++)
    round.ops.push_back('{TRACE_RFO, make_addr(fresh_tag(), set++ % 64, 0), 0});
    for (int i = 0; i < MSHR_ENTRIES - round.watermark + reclaiming + over; i++)
    round.ops.push_back('{TRACE_LOAD, make_addr(fresh_tag(), set++ % 64, 0), 0});
    for (int i = 0; i < late_rfos; i++)
    round.ops.push_back('{TRACE_RFO, make_addr(fresh_tag(), set++ % 64, 0), 0});
    rounds.push_back(round);
  end
endtask

// An APB read of a counter and the cycle of its access phase
task automatic read_counter_at(counter_e index, output int value, output longint at);
  read_counter(0, index, value);
  at = cycle - 1;
endtask

// Each mode's request stream and counters against the model, with the
// prefetcher on. The order of the requests while the responses are held is
// fixed by the trace and compared exactly, and so are the counters read while
// held. CNT_MSHR_FULL is read twice while every entry is busy and must grow by
// one a cycle between the reads. Its first value is exact where a load took the
// last entry, and bounded where an RFO or a prefetch did, since the
// specification gives the first busy cycle of a load's entry only. The reads
// that retry-queue demands send after the release depend on when entries free,
// which the specification leaves to the design, so those are compared as a
// set, and CNT_MSHR_FULL, CNT_LD_MISS and CNT_LD_HIT are checked only against
// bounds from then on. After the release every prefetch-class line of the round
// is loaded once: a line its fill installed hits, the first hit on a line that
// no demand joined counts as useful, and every other line sends its own read.
task automatic test_mode_trace_counters();
  localparam int Spacing = 10;
  trace_round_t rounds[$];
  int useful_total;
  int late_total;
  home_lat_mode = 0;
  build_mode_trace(rounds);
  for (int mode = 0; mode < 4; mode++) begin
    useful_total = 0;
    late_total = 0;
    restart();
    apb_write(0, REG_MODE, 32'(mode));
    foreach (rounds[r]) begin
      miss_mode_model model;
      expected_req_t got[$];
      trace_event_t events[$];
      int ids[$];
      int count[NUM_COUNTERS];
      int loads;
      int value;
      longint since;
      longint released;
      longint full_from;
      bit full_by_load;
      longint read_first;
      longint read_second;
      int full_first;
      int full_second;
      string what;
      what  = $sformatf("mode %0d round %0d", mode, r);
      model = new(MSHR_ENTRIES, mode, rounds[r].watermark);
      apb_write(0, REG_WATERMARK, 32'(rounds[r].watermark));

      // The stream's lines, loaded with the prefetcher off
      pf_ctrl(1'b0);
      foreach (rounds[r].ops[i]) begin
        if (rounds[r].ops[i].kind != TRACE_STREAM) continue;
        void'(ld(0, i % NUM_LD_PORTS, rounds[r].ops[i].addr));
        model.present[line_key(rounds[r].ops[i].addr)] = 1'b1;
      end
      wait_quiet();
      pf_ctrl(1'b1, rounds[r].distance);
      pf_clear_counts();

      // The trace with every response held
      home_hold_all = 1'b1;
      since = cycle;
      loads = 0;
      foreach (rounds[r].ops[i]) begin
        trace_op_t op;
        longint at;
        op = rounds[r].ops[i];
        at = since + 4 + longint'(Spacing * i);
        while (cycle < at - 2) tick();
        case (op.kind)
          TRACE_RFO: ids.push_back(rfo(0, op.addr, at));
          TRACE_STREAM:
          ids.push_back(ld_with_pc(0, i % NUM_LD_PORTS, op.addr, rounds[r].stream_pc, at));
          TRACE_LATE: begin
            longint lines[$];
            pf_model.taken_since(since, lines);
            if (lines.size() == 0) begin
              tb_error($sformatf("%s: the stream prefetched nothing", what));
              lines.push_back(line_key(make_addr(fresh_tag(), 63, 0)));
            end
            op.addr = paddr_t'(lines[(op.nth < lines.size()) ? op.nth : lines.size() - 1])
                << LINE_OFF_W;
            rounds[r].ops[i].addr = op.addr;
            ids.push_back(ld(0, i % NUM_LD_PORTS, op.addr, SIZE_D, 1'b0, at));
            loads++;
          end
          default: begin
            ids.push_back(ld(0, i % NUM_LD_PORTS, op.addr, SIZE_D, 1'b0, at));
            loads++;
          end
        endcase
      end
      while (cycle < since + 4 + Spacing * rounds[r].ops.size() + 40) tick();

      // The decisions in the order of their S3 cycles
      foreach (rounds[r].ops[i]) begin
        trace_event_t event_item;
        longint accept;
        accept = (rounds[r].ops[i].kind == TRACE_RFO) ?
            (st_log.exists(ids[i]) ? st_log[ids[i]].accept : -1) :
            (ld_log.exists(ids[i]) ? ld_log[ids[i]].accept : -1);
        if (accept < 0 && rounds[r].ops[i].kind == TRACE_RFO) begin
          tb_error($sformatf("%s: RFO %0d was never answered", what, i));
          continue;
        end
        // A load held on its miss has no answer yet; it was accepted in its cycle
        if (accept < 0) accept = since + 4 + longint'(Spacing * i);
        event_item.decided = accept + 3;
        event_item.prefetch = 1'b0;
        event_item.kind = rounds[r].ops[i].kind;
        event_item.line = line_key(rounds[r].ops[i].addr);
        events.push_back(event_item);
      end
      foreach (pf_model.taken[i]) begin
        trace_event_t event_item;
        if (pf_model.taken[i].at < since) continue;
        event_item.decided = pf_model.taken[i].at + 3;
        event_item.prefetch = 1'b1;
        event_item.kind = TRACE_LOAD;
        event_item.line = pf_model.taken[i].line;
        events.push_back(event_item);
      end
      events.sort() with (item.decided);
      full_from = -1;
      foreach (events[i]) begin
        if (i > 0 && events[i].decided == events[i-1].decided)
          tb_error($sformatf("%s: two decisions in cycle %0d", what, events[i].decided));
        if (events[i].prefetch) model.prefetch(events[i].line);
        else if (events[i].kind == TRACE_RFO) model.prefetch_class(events[i].line);
        else model.demand(events[i].line);
        if (model.busy == MSHR_ENTRIES && full_from < 0) begin
          full_from = events[i].decided + 1;
          full_by_load = !events[i].prefetch && events[i].kind != TRACE_RFO;
        end
      end

      reads_between(since, cycle, got);
      tb_check(got.size() == model.held.size(), $sformatf(
               "%s: %0d requests while held, the model sends %0d\n  seen:%s\n  model:%s",
               what,
               got.size(),
               model.held.size(),
               show_requests(
                   got
               ),
               show_requests(
                   model.held
               )
               ));
      foreach (got[i]) begin
        if (i >= model.held.size()) break;
        tb_check(got[i].op == model.held[i].op && got[i].line == model.held[i].line, $sformatf(
                 "%s: request %0d is %s for line %h, the model sends %s for line %h",
                 what,
                 i,
                 got[i].op.name(),
                 got[i].line,
                 model.held[i].op.name(),
                 model.held[i].line
                 ));
      end

      // Counters while held; the prefetcher's own are checked against its model
      for (int i = 0; i < mdl_tb_pf_pkg::CNT_INDEX_PF_TRAIN_DROP; i++) begin
        counter_e index;
        index = counter_e'(i);
        if (index inside {CNT_MSHR_FULL, CNT_LD_MISS, CNT_LD_HIT}) continue;
        read_counter(0, index, value);
        tb_check(value == model.counts[i], $sformatf(
                 "%s: %s counts %0d while held, the model %0d", what, index.name(), value,
                 model.counts[i]));
      end
      read_counter_at(CNT_MSHR_FULL, full_first, read_first);
      tick(20 + urand(20));
      read_counter_at(CNT_MSHR_FULL, full_second, read_second);
      // The entry of a load accepted in t is busy from t+4, and a read in cycle A
      // returns the count up to A-3
      if (full_from >= 0) begin
        tb_check(full_by_load ? full_first == read_first - 2 - full_from :
                     full_first <= read_first - 2 - full_from + 2 &&
                     full_first >= read_first - 2 - full_from - 2, $sformatf(
                 "%s: CNT_MSHR_FULL reads %0d in cycle %0d, every entry busy from cycle %0d",
                 what,
                 full_first,
                 read_first,
                 full_from
                 ));
        tb_check(full_second - full_first == read_second - read_first, $sformatf(
                 "%s: CNT_MSHR_FULL grew by %0d in %0d cycles with every entry busy",
                 what,
                 full_second - full_first,
                 read_second - read_first
                 ));
      end else begin
        tb_check(full_second == 0, $sformatf(
                 "%s: CNT_MSHR_FULL counts %0d, the model never fills the MSHR file", what,
                 full_second));
      end

      // The release, then the reads the model leaves to that time
      released = cycle;
      home_hold_all = 1'b0;
      wait_quiet();
      reads_between(released, cycle + 1, got);
      begin
        int want[longint];
        int seen[longint];
        foreach (model.tail[i]) want[model.tail[i].line*8+int'(model.tail[i].op)]++;
        foreach (got[i]) seen[got[i].line*8+int'(got[i].op)]++;
        tb_check(got.size() == model.tail.size(), $sformatf(
                 "%s: %0d requests after the release, the model sends %0d\n  seen:%s\n  model:%s",
                 what,
                 got.size(),
                 model.tail.size(),
                 show_requests(
                     got
                 ),
                 show_requests(
                     model.tail
                 )
                 ));
        foreach (want[k])
        tb_check(seen.exists(k) && seen[k] == want[k], $sformatf(
                 "%s: after the release %0d %s for line %h, the model sends %0d",
                 what,
                 seen.exists(
                     k
                 ) ? seen[k] : 0,
                 req_op_e'(k % 8),
                 k / 8,
                 want[k]
                 ));
      end
      read_counter(0, CNT_MSHR_FULL, value);
      tb_check(value >= full_second + (released - read_second) - 2 &&
                   value <= full_second + (cycle - read_second), $sformatf(
               "%s: CNT_MSHR_FULL counts %0d after the release, %0d when read in %0d",
               what,
               value,
               full_second,
               read_second
               ));

      // Every prefetch-class line once more, each load from a PC of its own so that
      // none trains a stride
      begin
        longint lines[$];
        longint misses[$];
        longint after;
        int useful;
        after = cycle;
        foreach (rounds[r].ops[i])
        if (rounds[r].ops[i].kind inside {TRACE_RFO, TRACE_LATE})
          lines.push_back(line_key(rounds[r].ops[i].addr));
        foreach (pf_model.taken[i])
        if (pf_model.taken[i].at >= since && !in_queue(lines, pf_model.taken[i].line))
          lines.push_back(pf_model.taken[i].line);
        useful = 0;
        foreach (lines[i]) begin
          bit first_use;
          if (!model.load_after(lines[i], first_use)) misses.push_back(lines[i]);
          if (first_use) useful++;
          void'(ld_with_pc(0, i % NUM_LD_PORTS, paddr_t'(lines[i]) << LINE_OFF_W,
                           16'h1000 + 16'(2 * i), after + 4 + longint'(8 * i)));
        end
        wait_quiet();
        model.counts[CNT_PF_USEFUL] = useful;
        model.counts[CNT_PF_LATE] = model.late;
        reads_between(after, cycle + 1, got);
        tb_check(got.size() == misses.size(), $sformatf(
                 "%s: %0d reads for the %0d prefetch-class lines loaded after the release, the model expects %0d:%s",
                 what,
                 got.size(),
                 lines.size(),
                 misses.size(),
                 show_lines(
                     misses
                 )
                 ));
        foreach (got[i])
        tb_check(got[i].op == REQ_READ_SHARED && in_queue(misses, got[i].line), $sformatf(
                 "%s: %s for line %h after the release, which the model finds installed",
                 what,
                 got[i].op.name(),
                 got[i].line
                 ));
        foreach (pf_model.taken[i])
        tb_check(pf_model.taken[i].at < after, $sformatf(
                 "%s: the loads after the release triggered a prefetch of line %h", what,
                 pf_model.taken[i].line));
      end

      // Counters against the model
      for (int i = 0; i < mdl_tb_pf_pkg::CNT_INDEX_PF_TRAIN_DROP; i++) begin
        counter_e index;
        index = counter_e'(i);
        read_counter(0, index, count[i]);
        if (index inside {CNT_MSHR_FULL, CNT_LD_MISS, CNT_LD_HIT}) continue;
        tb_check(count[i] == model.counts[i], $sformatf(
                 "%s: %s counts %0d, the model %0d", what, index.name(), count[i], model.counts[i]
                 ));
      end
      tb_check(count[CNT_LD_MISS] >= loads, $sformatf(
               "%s: CNT_LD_MISS counts %0d for %0d missing loads", what, count[CNT_LD_MISS], loads
               ));
      check_pf_counters(what, 1'b1, model.counts[CNT_PF_DROP], since);
      useful_total += model.counts[CNT_PF_USEFUL];
      late_total += model.counts[CNT_PF_LATE];
    end
    figure($sformatf("mode_trace_%0d_useful", mode), real'(useful_total), "lines");
    figure($sformatf("mode_trace_%0d_late", mode), real'(late_total), "lines");
    tb_check(useful_total > 0 && late_total > 0, $sformatf(
             "mode %0d: the trace counts %0d useful and %0d late prefetches, so it checks neither",
             mode, useful_total, late_total));
  end
endtask

// Dispatch
`MDL_TEST("prefetch_stream", test_prefetch_stream())
`MDL_TEST("tso_store_stream", test_tso_store_stream())
`MDL_TEST("mode_trace_counters", test_mode_trace_counters())
