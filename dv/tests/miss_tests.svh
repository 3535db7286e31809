// Miss path: primary and secondary misses, store misses, full queues, evictions

// Restarts the cache and the home node with the knobs a test has set
task automatic restart();
  reset_cycles(4);
  tick(2);
endtask

function automatic int count_requests(int c, req_op_e op, longint since = 0);
  int n;
  n = 0;
  foreach (req_log[i]) if (req_log[i].cache == c && req_log[i].op == op && req_log[i].at >= since) n++;
  return n;
endfunction

function automatic longint first_request(int c, paddr_t addr, longint since);
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && req_log[i].line == line_of(addr) && req_log[i].at >= since)
      return req_log[i].at;
  end
  return -1;
endfunction

// A primary miss and seven loads merged into it, then more than eight
task automatic test_miss_secondary();
  home_lat_mode = 1;
  for (int n = 0; n < 24; n++) begin
    paddr_t addr;
    longint at;
    longint since;
    int extra;
    addr = make_addr(fresh_tag(), urand(64), 0);
    at = cycle + 3;
    since = cycle;
    extra = (n < 16) ? 7 : 7 + urand(6);
    void'(ld(0, 0, addr | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at));
    for (int i = 0; i < extra; i++) begin
      int s;
      int o;
      s = urand(4);
      o = urand(8) & ~((1 << s) - 1);
      void'(ld(0, (i + 1) % 3, addr | paddr_t'(8 * urand(8) + o), size_e'(s), urand(2), at + 1 + i / 3));
    end
    if (n % 4 == 3) begin
      wait_quiet();
    end
    if (n % 4 == 3) begin
      tb_check(requests_for(0, addr, since) == 1,
               $sformatf("line %h: %0d reads for one primary miss", line_of(addr),
                         requests_for(0, addr, since)));
    end
  end
  wait_quiet();
  tb_check(count_requests(0, REQ_READ_UNIQUE) == 0, "a load sent READ_UNIQUE");
endtask

// A store miss is held for its fill, loads merge, later stores wait for it
task automatic test_store_miss();
  home_lat_mode = 1;
  for (int n = 0; n < 16; n++) begin
    paddr_t addr;
    longint since;
    int id;
    addr = make_addr(fresh_tag(), urand(64), urand(8));
    since = cycle;
    id = st(0, addr, rand64(), (n % 2) ? 8'hff : 8'h3c);
    void'(st(0, addr ^ 8, rand64(), 8'h0f));
    void'(st(0, addr, rand64(), 8'hf0));
    void'(ld(0, 1, addr, SIZE_D, 1'b0, cycle + 3));
    void'(ld(0, 2, addr ^ 8, SIZE_W, 1'b1, cycle + 6));
    wait_quiet();
    tb_check(st_log[id].status == STATUS_DONE, $sformatf("store miss answered %s",
                                                         st_log[id].status.name()));
    tb_check(requests_for(0, addr, since) == 1,
             $sformatf("store miss line %h: %0d reads", line_of(addr), requests_for(0, addr, since)));
    foreach (req_log[i]) begin
      if (req_log[i].at >= since && req_log[i].line == line_of(addr))
        tb_check(req_log[i].op == REQ_READ_UNIQUE, $sformatf("store miss sent %s",
                                                             req_log[i].op.name()));
    end
    wait_load(ld(0, 0, addr));
  end

  // Upgrade of a line held in S
  home_grant_shared = 1'b1;
  for (int n = 0; n < 8; n++) begin
    paddr_t addr;
    longint since;
    addr = make_addr(fresh_tag(), urand(64), 0);
    warm(0, addr);
    home_grant_shared = 1'b0;
    since = cycle;
    wait_store(st(0, addr, rand64()));
    tb_check(count_requests(0, REQ_READ_UNIQUE, since) == 1, "store to an S line sent no READ_UNIQUE");
    wait_load(ld(0, 1, addr));
    home_grant_shared = 1'b1;
  end
  home_grant_shared = 1'b0;
endtask

// More misses than MSHR entries: the rest wait in the retry queue, then hit
task automatic test_mshr_full(int mode);
  paddr_t lines[$];
  int ids[$];
  apb_write(0, REG_MODE, mode);
  home_lat_mode = 1;
  for (int i = 0; i < MSHR_ENTRIES + 12; i++) lines.push_back(make_addr(fresh_tag(), i % 64, 0));
  foreach (lines[i]) void'(ld(0, i % 3, lines[i] | paddr_t'(8 * urand(8))));
  wait_quiet();
  foreach (lines[i]) ids.push_back(ld(0, i % 3, lines[i] | paddr_t'(8 * (i % 8))));
  wait_quiet();
  foreach (ids[i])
    tb_check(ld_log[ids[i]].resp - ld_log[ids[i]].accept <= 8,
             $sformatf("reload of line %h after the misses took %0d cycles", line_of(lines[i]),
                       ld_log[ids[i]].resp - ld_log[ids[i]].accept));
  foreach (lines[i])
    tb_check(requests_for(0, lines[i]) == 1, $sformatf("line %h: %0d reads", line_of(lines[i]),
                                                        requests_for(0, lines[i])));
endtask

// The retry queue fills and further misses are answered RETRY, then reissued
task automatic test_rq_full();
  int counted;
  home_lat_mode = 1;
  home_llc_lat = 400;
  for (int i = 0; i < 3 * (MSHR_ENTRIES + RQ_ENTRIES); i++)
    void'(ld(0, i % 3, make_addr(fresh_tag(), i % 64, urand(8))));
  wait_quiet();
  tb_check(loads_retried > 0, "the retry queue never filled");
  read_counter(0, CNT_RQ_RETRY, counted);
  tb_check(counted == int'(loads_retried),
           $sformatf("CNT_RQ_RETRY counts %0d, %0d loads were answered RETRY", counted,
                     loads_retried));
endtask

// Stores to more lines than a set holds: dirty victims are written back
task automatic test_dirty_evict();
  paddr_t lines[$];
  int writebacks;
  home_lat_mode = 0;
  for (int s = 0; s < 4; s++) begin
    for (int i = 0; i < NUM_WAYS + 8; i++) lines.push_back(make_addr(fresh_tag(), 5 + 9 * s, 0));
  end
  for (int round = 0; round < 3; round++) begin
    foreach (lines[i]) begin
      void'(st(0, lines[i] | paddr_t'(8 * urand(8)), rand64(), (urand(2) == 0) ? 8'hff : 8'h81));
      if (chance(30)) void'(ld(0, urand(3), lines[urand(lines.size())] | paddr_t'(8 * urand(8))));
    end
    wait_quiet();
  end
  foreach (lines[i]) begin
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, lines[i] | paddr_t'(8 * w)));
  end
  wait_quiet();
  writebacks = count_requests(0, REQ_WRITE_BACK);
  tb_check(writebacks >= lines.size() - 4 * NUM_WAYS,
           $sformatf("%0d write-backs for %0d dirty lines in four sets", writebacks, lines.size()));
endtask

// Review finding 1 with a dense stream: line installs meet loads of the same set
task automatic test_fill_stream();
  longint start;
  longint stop;
  longint beats_before;
  real residency;
  home_lat_mode = 0;
  beats_before = rsp_data_beats;
  fill_residency_sum = 0;
  fill_residency_count = 0;
  start = cycle;
  for (int i = 0; i < 400; i++) begin
    paddr_t addr;
    addr = make_addr(64'h40_0000 + longint'(i / 64), i % 64, 0);
    void'(ld(0, i % 3, addr, SIZE_D, 1'b0, start + 2 * i));
    if (chance(30)) void'(ld(0, (i + 1) % 3, addr | 8, SIZE_D, 1'b0, start + 2 * i + 1));
  end
  wait_quiet();
  stop = cycle;
  if (fill_residency_count > 0) begin
    residency = real'(fill_residency_sum) / real'(fill_residency_count);
    figure("fill_buffer_residency", residency, "cycles/line");
  end
  figure("response_channel_data_busy", 100.0 * real'(rsp_data_beats - beats_before) /
         real'(stop - start), "%");
  tb_check(fill_residency_count > 0, "no fill of the stream was acknowledged");
  // README figure, 8 lines at one line per two cycles
  tb_check(residency <= 16.0, $sformatf(
           "fill-buffer residency %0.2f cycles a line over %0d fills, the target is 16",
           residency, fill_residency_count));
endtask

// A burst of misses to new lines: the request channel carries one header a cycle
task automatic test_header_rate();
  paddr_t lines[$];
  longint first;
  longint last;
  longint since;
  int count;
  home_lat_mode = 1;
  for (int round = 0; round < 2; round++) begin
    since = cycle;
    lines.delete();
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      lines.push_back(make_addr(fresh_tag(), i % 64, 0));
      // Round 0: three loads a cycle, round 1: one load a cycle on port 0
      if (round == 0) void'(ld(0, i % 3, lines[i], SIZE_D, 1'b0, since + 2 + i / 3));
      else void'(ld(0, 0, lines[i], SIZE_D, 1'b0, since + 2 + i));
    end
    wait_quiet();
    first = -1;
    last = 0;
    count = 0;
    foreach (req_log[r]) begin
      if (req_log[r].at >= since && req_log[r].op == REQ_READ_SHARED) begin
        if (first < 0) first = req_log[r].at;
        last = req_log[r].at;
        count++;
      end
    end
    figure(round == 0 ? "headers_per_cycle_three_loads" : "headers_per_cycle_one_load",
           real'(count) / real'(last - first + 1), "headers/cycle");
    tb_check(count == MSHR_ENTRIES && last - first + 1 <= count + 1,
             $sformatf("%0d read headers took %0d cycles", count, last - first + 1));
  end
endtask

function automatic int count_for(paddr_t lines[$], req_op_e op, longint since);
  int n;
  n = 0;
  foreach (lines[i]) begin
    foreach (req_log[r]) begin
      if (req_log[r].cache == 0 && req_log[r].line == line_of(lines[i]) && req_log[r].op == op &&
          req_log[r].at >= since)
        n++;
    end
  end
  return n;
endfunction

// The mode table: prefetch-class misses above the watermark, and a demand with
// every entry held by demands, in each of the four modes
task automatic test_miss_modes();
  int watermark;
  watermark = (MSHR_ENTRIES * 7) / 10;
  home_lat_mode = 0;
  for (int mode = 0; mode < 4; mode++) begin
    paddr_t rfo_lines[$];
    paddr_t demand_lines[$];
    paddr_t extra[$];
    longint since;
    int count_before[NUM_COUNTERS];
    int count_after[NUM_COUNTERS];
    int extra_reads;
    int extra_l2;
    apb_write(0, REG_MODE, mode);
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(0, counter_e'(i), count_before[i]);
    since = cycle;

    // Prefetch class: RFOs to new lines whose responses are held
    for (int i = 0; i < watermark + 6; i++) begin
      rfo_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(rfo_lines[i])] = 1'b1;
      void'(rfo(0, rfo_lines[i], cycle + 2 + 2 * i));
    end
    tick(2 * (watermark + 6) + 40);
    tb_check(count_for(rfo_lines, REQ_READ_UNIQUE, since) == ((mode == 3) ? watermark + 6 : watermark),
             $sformatf("mode %0d: %0d READ_UNIQUE for %0d RFOs with watermark %0d", mode,
                       count_for(rfo_lines, REQ_READ_UNIQUE, since), watermark + 6, watermark));
    tb_check(count_for(rfo_lines, REQ_READ_L2, since) == ((mode == 1 || mode == 2) ? 6 : 0),
             $sformatf("mode %0d: %0d READ_L2 for the 6 RFOs above the watermark", mode,
                       count_for(rfo_lines, REQ_READ_L2, since)));
    home_hold_line.delete();
    wait_quiet();

    // Demands: every entry held by a demand, then one more demand
    since = cycle;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      demand_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(demand_lines[i])] = 1'b1;
      void'(ld(0, i % 3, demand_lines[i] | paddr_t'(8 * (i % 8))));
    end
    tick(40);
    extra.push_back(make_addr(fresh_tag(), 50, 0));
    home_hold_line[line_key(extra[0])] = 1'b1;
    void'(ld(0, 0, extra[0]));
    tick(40);
    extra_reads = count_for(extra, REQ_READ_SHARED, since);
    extra_l2 = count_for(extra, REQ_READ_L2, since);
    tb_check(extra_reads == ((mode == 3) ? 1 : 0) && extra_l2 == ((mode == 2) ? 1 : 0),
             $sformatf("mode %0d: demand with every entry busy sent %0d READ_SHARED and %0d READ_L2",
                       mode, extra_reads, extra_l2));
    home_hold_line.delete();
    wait_quiet();

    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(0, counter_e'(i), count_after[i]);
    tb_check(count_after[CNT_PF_DROP] - count_before[CNT_PF_DROP] == ((mode == 0) ? 6 : 0),
             $sformatf("mode %0d: CNT_PF_DROP counted %0d", mode, count_after[CNT_PF_DROP] - count_before[CNT_PF_DROP]));
    tb_check(count_after[CNT_L2_ONLY] - count_before[CNT_L2_ONLY] == ((mode == 1) ? 6 : (mode == 2) ? 7 : 0),
             $sformatf("mode %0d: CNT_L2_ONLY counted %0d", mode, count_after[CNT_L2_ONLY] - count_before[CNT_L2_ONLY]));
    tb_check(count_after[CNT_UNTRACKED] - count_before[CNT_UNTRACKED] == ((mode == 3) ? 7 : 0),
             $sformatf("mode %0d: CNT_UNTRACKED counted %0d", mode,
                       count_after[CNT_UNTRACKED] - count_before[CNT_UNTRACKED]));
    tb_check(count_after[CNT_D2P] - count_before[CNT_D2P] == ((mode >= 2) ? 1 : 0),
             $sformatf("mode %0d: CNT_D2P counted %0d", mode, count_after[CNT_D2P] - count_before[CNT_D2P]));
  end
endtask

// Reads of one kind for a line, oldest first
function automatic void line_requests(paddr_t addr, req_op_e op, longint since,
                                      output longint at[$]);
  at.delete();
  foreach (req_log[r]) begin
    if (req_log[r].cache == 0 && req_log[r].line == line_of(addr) && req_log[r].op == op &&
        req_log[r].at >= since)
      at.push_back(req_log[r].at);
  end
endfunction

// Homeless-D2P with every entry held by a demand. Each new line's demand sends
// one READ_L2. Loads of a line whose READ_L2 is outstanding wait for its L2Ack
// and send nothing, a store behind the pending store miss retries at its port,
// and demands whose L2Ack came back retry against the full file. The L2Acks of
// the merged group are held until entries are free, so that every demand of
// the group finds a free entry when it misses again.
task automatic test_homeless_d2p_once();
  localparam int MERGED_LINES = 4;
  localparam int RETRIED_LINES = 4;
  paddr_t held[$];
  paddr_t merged[$];
  paddr_t retried[$];
  paddr_t store_line;
  paddr_t demand_lines[$];
  int load_ids[$];
  int store_ids[$];
  int counts[NUM_COUNTERS];
  longint since;
  longint base;
  longint l2_at[$];
  longint read_at[$];
  longint unique_at[$];

  prefetcher_off();
  apb_write(0, REG_MODE, MODE_HOMELESS_D2P);
  apb_write(0, REG_CNT_CLEAR, 32'h1);
  home_lat_mode = 0;
  since = cycle;

  // Every entry held by a demand
  for (int i = 0; i < MSHR_ENTRIES; i++) begin
    held.push_back(make_addr(fresh_tag(), i % 64, 0));
    home_hold_line[line_key(held[i])] = 1'b1;
    load_ids.push_back(ld(0, i % NUM_LD_PORTS, held[i] | paddr_t'(8 * (i % 8)), SIZE_D, 1'b0,
                          cycle + 2 + i));
  end
  tick(MSHR_ENTRIES + 40);

  // Merged group: three loads of a line in one cycle and one more while its
  // READ_L2 is outstanding. New lines are six cycles apart, so the one-shot
  // queue never holds more than one read.
  base = cycle + 4;
  for (int j = 0; j < MERGED_LINES; j++) begin
    merged.push_back(make_addr(fresh_tag(), 16 + j, 0));
    home_hold_line[line_key(merged[j])] = 1'b1;
    for (int p = 0; p < NUM_LD_PORTS; p++)
      load_ids.push_back(ld(0, p, merged[j] | paddr_t'(8 * p), SIZE_D, 1'b0, base + 6 * j));
    load_ids.push_back(ld(0, j % NUM_LD_PORTS, merged[j] | paddr_t'(8 * (4 + j)), SIZE_W, 1'b1,
                          base + 6 * j + 12));
  end

  // A store miss, a load of its line and a second store that retries at the port
  store_line = make_addr(fresh_tag(), 24, 0);
  home_hold_line[line_key(store_line)] = 1'b1;
  store_ids.push_back(st(0, store_line | 8, rand64(), 8'hff, base + 6 * MERGED_LINES));
  store_ids.push_back(st(0, store_line | 16, rand64(), 8'h3c, base + 6 * MERGED_LINES + 1));
  load_ids.push_back(ld(0, 1, store_line | 32, SIZE_D, 1'b0, base + 6 * MERGED_LINES + 3));

  // Retried group: one load a line, whose L2Ack comes back while the file is full
  for (int j = 0; j < RETRIED_LINES; j++) begin
    retried.push_back(make_addr(fresh_tag(), 32 + j, 0));
    load_ids.push_back(ld(0, (j + 2) % NUM_LD_PORTS, retried[j] | paddr_t'(8 * j), SIZE_D, 1'b0,
                          base + 6 * MERGED_LINES + 12 + 6 * j));
  end
  demand_lines = merged;
  demand_lines.push_back(store_line);
  foreach (retried[j]) demand_lines.push_back(retried[j]);
  tick(6 * (MERGED_LINES + RETRIED_LINES) + 120);

  // Each demand line has sent its one READ_L2 and no read of its own
  foreach (demand_lines[j]) begin
    line_requests(demand_lines[j], REQ_READ_L2, since, l2_at);
    tb_check(l2_at.size() == 1, $sformatf("line %h: %0d READ_L2 with every entry busy",
                                          line_of(demand_lines[j]), l2_at.size()));
    tb_check(reads_since(0, line_key(demand_lines[j]), since) == l2_at.size(), $sformatf(
             "line %h: a read of its own while every entry is busy", line_of(demand_lines[j])));
  end
  read_counter(0, CNT_L2_ONLY, counts[CNT_L2_ONLY]);
  read_counter(0, CNT_D2P, counts[CNT_D2P]);
  tb_check(counts[CNT_L2_ONLY] == demand_lines.size() && counts[CNT_D2P] == demand_lines.size(),
           $sformatf("CNT_L2_ONLY %0d and CNT_D2P %0d for %0d demand lines", counts[CNT_L2_ONLY],
                     counts[CNT_D2P], demand_lines.size()));

  // One entry frees and the waiting demands retry against a full file again
  home_hold_line.delete(line_key(held[0]));
  tick(80);
  foreach (retried[j]) begin
    line_requests(retried[j], REQ_READ_L2, since, l2_at);
    tb_check(l2_at.size() == 1, $sformatf("line %h: %0d READ_L2 after its retries",
                                          line_of(retried[j]), l2_at.size()));
  end

  // The rest of the file frees while the merged group still waits for L2Acks
  foreach (held[i]) home_hold_line.delete(line_key(held[i]));
  tick(120);
  foreach (merged[j])
    tb_check(reads_since(0, line_key(merged[j]), since) == 1, $sformatf(
             "line %h: a read before its L2Ack", line_of(merged[j])));
  home_hold_line.delete();
  wait_quiet();

  // Exactly one READ_L2 and then one read of its own for each demand line
  foreach (demand_lines[j]) begin
    line_requests(demand_lines[j], REQ_READ_L2, since, l2_at);
    line_requests(demand_lines[j], REQ_READ_SHARED, since, read_at);
    line_requests(demand_lines[j], REQ_READ_UNIQUE, since, unique_at);
    foreach (unique_at[k]) read_at.push_back(unique_at[k]);
    tb_check(l2_at.size() == 1 && read_at.size() == 1, $sformatf(
             "line %h: %0d READ_L2 and %0d reads of its own, expected one each",
             line_of(demand_lines[j]), l2_at.size(), read_at.size()));
    if (l2_at.size() == 1 && read_at.size() == 1)
      tb_check(read_at[0] > l2_at[0], $sformatf("line %h: its read went before its READ_L2",
                                                line_of(demand_lines[j])));
  end
  foreach (held[i])
    tb_check(reads_since(0, line_key(held[i]), since) == 1, $sformatf(
             "held line %h: %0d reads", line_of(held[i]), reads_since(0, line_key(held[i]), since)));
  foreach (load_ids[i])
    tb_check(ld_log.exists(load_ids[i]) && ld_log[load_ids[i]].status == STATUS_DONE, $sformatf(
             "load id %0d not answered DONE", load_ids[i]));
  foreach (store_ids[i])
    tb_check(st_log.exists(store_ids[i]) && st_log[store_ids[i]].status == STATUS_DONE,
             $sformatf("store id %0d not answered DONE", store_ids[i]));
  tb_check(st_log[store_ids[1]].attempts > 1, "the second store was never retried");

  read_counter(0, CNT_L2_ONLY, counts[CNT_L2_ONLY]);
  read_counter(0, CNT_D2P, counts[CNT_D2P]);
  read_counter(0, CNT_UNTRACKED, counts[CNT_UNTRACKED]);
  read_counter(0, CNT_RQ_RETRY, counts[CNT_RQ_RETRY]);
  read_counter(0, CNT_LD_MISS, counts[CNT_LD_MISS]);
  figure("d2p_load_miss_passes_per_load", real'(counts[CNT_LD_MISS]) / real'(load_ids.size()),
         "passes/load");
  tb_check(counts[CNT_L2_ONLY] == demand_lines.size() && counts[CNT_D2P] == demand_lines.size(),
           $sformatf("at the end CNT_L2_ONLY %0d and CNT_D2P %0d for %0d demand lines",
                     counts[CNT_L2_ONLY], counts[CNT_D2P], demand_lines.size()));
  tb_check(counts[CNT_UNTRACKED] == 0 && counts[CNT_RQ_RETRY] == 0, $sformatf(
           "CNT_UNTRACKED %0d and CNT_RQ_RETRY %0d in Homeless-D2P below the queue's size",
           counts[CNT_UNTRACKED], counts[CNT_RQ_RETRY]));
endtask

// Every WATERMARK value and one above the file: RFOs to held lines, after a
// few demand entries or none, in the standard, Homeless and reclaim modes. The
// RFOs that may allocate are those that leave at most W entries busy, and the
// others are dropped, sent as READ_L2 or sent untracked.
task automatic test_watermark_sweep();
  logic [APB_DATA_W-1:0] value;
  int modes[3];
  int rfos;
  int rounds;
  modes = '{MODE_STANDARD, MODE_HOMELESS, MODE_RECLAIM};
  rfos = MSHR_ENTRIES + 2;
  rounds = 0;
  prefetcher_off();
  home_lat_mode = 0;
  apb_read(0, REG_WATERMARK, value);
  tb_check(value == (MSHR_ENTRIES * 7) / 10, $sformatf("WATERMARK reads %0d after reset, expected %0d",
                                                       value, (MSHR_ENTRIES * 7) / 10));

  for (int watermark = 0; watermark <= MSHR_ENTRIES + 1; watermark++) begin
    int stored;
    stored = (watermark > MSHR_ENTRIES) ? MSHR_ENTRIES : watermark;
    apb_write(0, REG_WATERMARK, watermark);
    apb_read(0, REG_WATERMARK, value);
    tb_check(value == stored, $sformatf("WATERMARK written %0d reads %0d, expected %0d", watermark,
                                        value, stored));

    foreach (modes[m]) begin
      for (int demands = 0; demands <= MSHR_ENTRIES / 4; demands += MSHR_ENTRIES / 4) begin
        paddr_t lines[$];
        paddr_t demand_lines[$];
        longint since;
        int allocated;
        int counts[NUM_COUNTERS];
        int unique_reads;
        int l2_reads;
        int mode;
        string what;
        mode = modes[m];
        allocated = stored - demands;
        if (allocated < 0) allocated = 0;
        if (allocated > rfos) allocated = rfos;
        what = $sformatf("watermark %0d, mode %0d, %0d demand entries", watermark, mode, demands);
        apb_write(0, REG_MODE, mode);
        since = cycle;

        for (int i = 0; i < demands; i++) begin
          demand_lines.push_back(make_addr(fresh_tag(), 40 + i, 0));
          home_hold_line[line_key(demand_lines[i])] = 1'b1;
          void'(ld(0, i % NUM_LD_PORTS, demand_lines[i], SIZE_D, 1'b0, cycle + 2 + i));
        end
        tick(demands + 20);
        apb_write(0, REG_CNT_CLEAR, 32'h1);

        // RFOs three cycles apart, each decided after the previous one allocated
        for (int i = 0; i < rfos; i++) begin
          lines.push_back(make_addr(fresh_tag(), i % 64, 0));
          home_hold_line[line_key(lines[i])] = 1'b1;
          void'(rfo(0, lines[i], cycle + 2 + 3 * i));
        end
        tick(3 * rfos + 40);

        foreach (counts[k]) read_counter(0, counter_e'(k), counts[k]);
        unique_reads = count_for(lines, REQ_READ_UNIQUE, since);
        l2_reads = count_for(lines, REQ_READ_L2, since);
        case (mode)
          MODE_STANDARD: begin
            tb_check(unique_reads == allocated && l2_reads == 0, $sformatf(
                     "%s: %0d READ_UNIQUE and %0d READ_L2, expected %0d and 0", what, unique_reads,
                     l2_reads, allocated));
            tb_check(counts[CNT_PF_DROP] == rfos - allocated, $sformatf(
                     "%s: CNT_PF_DROP %0d, expected %0d", what, counts[CNT_PF_DROP],
                     rfos - allocated));
          end
          MODE_HOMELESS: begin
            tb_check(unique_reads == allocated && l2_reads == rfos - allocated, $sformatf(
                     "%s: %0d READ_UNIQUE and %0d READ_L2, expected %0d and %0d", what,
                     unique_reads, l2_reads, allocated, rfos - allocated));
            tb_check(counts[CNT_L2_ONLY] == rfos - allocated && counts[CNT_PF_DROP] == 0,
                     $sformatf("%s: CNT_L2_ONLY %0d and CNT_PF_DROP %0d, expected %0d and 0", what,
                               counts[CNT_L2_ONLY], counts[CNT_PF_DROP], rfos - allocated));
          end
          default: begin
            tb_check(unique_reads == rfos && l2_reads == 0, $sformatf(
                     "%s: %0d READ_UNIQUE and %0d READ_L2, expected %0d and 0", what, unique_reads,
                     l2_reads, rfos));
            tb_check(counts[CNT_UNTRACKED] == rfos - allocated && counts[CNT_PF_DROP] == 0,
                     $sformatf("%s: CNT_UNTRACKED %0d and CNT_PF_DROP %0d, expected %0d and 0",
                               what, counts[CNT_UNTRACKED], counts[CNT_PF_DROP], rfos - allocated));
          end
        endcase
        if (mode != MODE_HOMELESS)
          tb_check(counts[CNT_L2_ONLY] == 0, $sformatf("%s: CNT_L2_ONLY %0d", what,
                                                       counts[CNT_L2_ONLY]));
        if (mode != MODE_RECLAIM)
          tb_check(counts[CNT_UNTRACKED] == 0, $sformatf("%s: CNT_UNTRACKED %0d", what,
                                                         counts[CNT_UNTRACKED]));
        tb_check(counts[CNT_RECLAIM] == 0 && counts[CNT_D2P] == 0, $sformatf(
                 "%s: CNT_RECLAIM %0d and CNT_D2P %0d with no demand after the RFOs", what,
                 counts[CNT_RECLAIM], counts[CNT_D2P]));
        // The file fills only when the watermark lets the RFOs take every entry
        if (demands + allocated == MSHR_ENTRIES)
          tb_check(counts[CNT_MSHR_FULL] > 0, $sformatf("%s: CNT_MSHR_FULL 0 with every entry busy",
                                                        what));
        else
          tb_check(counts[CNT_MSHR_FULL] == 0, $sformatf(
                   "%s: CNT_MSHR_FULL %0d with %0d of %0d entries busy", what,
                   counts[CNT_MSHR_FULL], demands + allocated, MSHR_ENTRIES));

        home_hold_line.delete();
        wait_quiet();
        rounds++;
      end
    end
  end
  figure("watermark_sweep_rounds", real'(rounds), "rounds");
endtask

`include "review_tests.svh"

// Dispatch
`MDL_TEST("miss_secondary", test_miss_secondary())
`MDL_TEST("store_miss", test_store_miss())
`MDL_TEST("mshr_full_standard", test_mshr_full(0))
`MDL_TEST("mshr_full_reclaim", test_mshr_full(3))
`MDL_TEST("rq_full", test_rq_full())
`MDL_TEST("dirty_evict", test_dirty_evict())
`MDL_TEST("fill_stream", test_fill_stream())
`MDL_TEST("header_rate", test_header_rate())
`MDL_TEST("miss_modes", test_miss_modes())
`MDL_TEST("homeless_d2p_once", test_homeless_d2p_once())
`MDL_TEST("watermark_sweep", test_watermark_sweep())
