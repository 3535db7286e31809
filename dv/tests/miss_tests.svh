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
  if (fill_residency_count > 0)
    figure("fill_buffer_residency", real'(fill_residency_sum) / real'(fill_residency_count),
           "cycles/line");
  figure("response_channel_data_busy", 100.0 * real'(rsp_data_beats - beats_before) /
         real'(stop - start), "%");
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

`include "review_tests.svh"

task automatic run_miss_test(string name);
  case (name)
    "miss_secondary": test_miss_secondary();
    "store_miss": test_store_miss();
    "mshr_full_standard": test_mshr_full(0);
    "mshr_full_reclaim": test_mshr_full(3);
    "rq_full": test_rq_full();
    "dirty_evict": test_dirty_evict();
    "fill_stream": test_fill_stream();
    "header_rate": test_header_rate();
    "miss_modes": test_miss_modes();
    default: run_snoop_test(name);
  endcase
endtask
