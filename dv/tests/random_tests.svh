// Random traffic against the reference model

// Lines spread over a few sets, so that sets overflow and lines are evicted.
// +POOL_LINES and +POOL_SETS override the pool of every test that builds one.
function automatic void make_pool(int lines, int sets);
  int first;
  int given;
  if ($value$plusargs("POOL_LINES=%d", given)) lines = given;
  if ($value$plusargs("POOL_SETS=%d", given)) sets = given;
  pool.delete();
  first = urand(64);
  for (int i = 0; i < lines; i++) begin
    pool.push_back(make_addr(fresh_tag(), (first + i % sets) % NUM_SETS, 0));
  end
endfunction

// +OPS=N shortens a random test for slow runs such as the synthesized netlist
function automatic int op_count(int ops);
  int given;
  return $value$plusargs("OPS=%d", given) ? given : ops;
endfunction

function automatic int queued(int c);
  int n;
  n = st_q[c].size() + rfo_q[c].size() + ld_outstanding[c] + st_outstanding[c];
  for (int p = 0; p < NUM_LD_PORTS; p++) n += ld_q[c][p].size();
  return n;
endfunction

function automatic logic [7:0] random_mask();
  case (urand(4))
    0, 1: return 8'hff;
    2: return 8'h0f << (4 * urand(2));
    default: return 8'(1 + urand(255));
  endcase
endfunction

task automatic random_traffic(int ops, int store_pct, int rfo_pct, int caches = 1,
                              int depth = 24);
  int given;
  // +STORE_PCT, +RFO_PCT and +DEPTH override the mix and the queue depth of a test
  if ($value$plusargs("STORE_PCT=%d", given)) store_pct = given;
  if ($value$plusargs("RFO_PCT=%d", given)) rfo_pct = given;
  if ($value$plusargs("DEPTH=%d", given)) depth = given;
  for (int i = 0; i < ops; i++) begin
    int c;
    int kind;
    paddr_t addr;
    c = urand(caches);
    addr = pool[urand(pool.size())] | paddr_t'(8 * urand(8));
    kind = urand(100);
    if (kind < store_pct) begin
      void'(st(c, addr, rand64(), random_mask()));
    end else if (kind < store_pct + rfo_pct) begin
      void'(rfo(c, addr));
    end else begin
      int s;
      s = urand(4);
      void'(ld(c, urand(3), addr | paddr_t'(urand(8) & ~((1 << s) - 1)), size_e'(s), urand(2)));
    end
    if (i % 6 == 5) begin
      while (queued(c) > depth && !test_over) tick();
      tick(urand(3));
    end
  end
endtask

task automatic test_random(int ops, int lines, int sets, int store_pct, int rfo_pct);
  make_pool(lines, sets);
  random_traffic(ops, store_pct, rfo_pct, NUM_CACHES);
  wait_quiet();
  // Read every word back
  foreach (pool[i]) begin
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(i % NUM_CACHES, w % 3, pool[i] | paddr_t'(8 * w)));
    if (i % 8 == 7) wait_quiet();
  end
endtask

task automatic set_backpressure(int pct);
  ld_gap_pct = pct / 2;
  st_gap_pct = pct / 2;
  home_req_bp_pct = pct;
  home_rsp_gap_pct = pct;
  home_beat_gap_pct = pct;
  home_snp_gap_pct = pct;
  home_srsp_bp_pct = pct;
endtask

// Header credits come and go while traffic runs
task automatic credit_toggler(int period);
  while (!test_over) begin
    tick(period / 2 + urand(period));
    home_credit_hold = !home_credit_hold;
  end
endtask

// Error responses on random lines while traffic runs
task automatic error_injector(int period);
  while (!test_over && !injectors_off) begin
    tick(period / 2 + urand(period));
    if (!injectors_paused && !injectors_off) home_err_line[line_key(pool[urand(pool.size())])] = 1;
  end
endtask

// Snoops from another agent on random lines of the pool
task automatic snoop_injector(int period);
  while (!test_over) begin
    tick(urand(period));
    if (ext_snoop_q.size() < 4 && !injectors_paused)
      snoop(urand(NUM_CACHES), pool[urand(pool.size())], snp_op_e'(urand(2)));
  end
endtask

// The miss mode changes under traffic. With +MODE_PERIOD=N it changes every few
// cycles on every cache, and the watermark takes every value from 0 to one past
// the MSHR file, so that changes land on every state of the miss path.
task automatic mode_changer(int period);
  int given;
  bit fast;
  fast = $value$plusargs("MODE_PERIOD=%d", given);
  if (fast) period = given;
  while (!test_over) begin
    tick(period / 2 + urand(period));
    if (fast) begin
      for (int c = 0; c < NUM_CACHES; c++) begin
        apb_write(c, REG_MODE, urand(4));
        if (chance(30)) apb_write(c, REG_WATERMARK, urand(MSHR_ENTRIES + 2));
      end
    end else begin
      apb_write(0, REG_MODE, urand(4));
      if (chance(30)) apb_write(0, REG_WATERMARK, 2 + urand(MSHR_ENTRIES - 1));
    end
  end
endtask

// +MODE_PERIOD starts the fast mode changer once. A test that restarts the cache
// calls this after the restart, because an APB access cut by the reset would
// resume without its setup phase.
bit churn_started;

task automatic start_mode_churn();
  if (!$test$plusargs("MODE_PERIOD") || churn_started) return;
  churn_started = 1'b1;
  fork
    mode_changer(0);
  join_none
endtask

// +MODE=N and +WATERMARK=N hold every cache in one miss mode and watermark. A
// reset puts both back to their reset values, so this runs again after each.
// +SHARED_PCT=N makes the home node grant S to that share of READ_SHARED reads,
// so that a single cache also sees stores upgrade from S.
int held_mode = -1;  // the mode given by +MODE, or -1

task automatic apply_mode_knobs();
  int mode;
  int watermark;
  logic [APB_DATA_W-1:0] value;
  if (!$value$plusargs("MODE=%d", mode)) mode = -1;
  held_mode = mode;
  void'($value$plusargs("SHARED_PCT=%d", home_shared_pct));
  if (!$value$plusargs("WATERMARK=%d", watermark)) watermark = -1;
  for (int c = 0; c < NUM_CACHES; c++) begin
    if (mode >= 0) begin
      apb_write(c, REG_MODE, 32'(mode));
      apb_read(c, REG_MODE, value);
      tb_check(value == 32'(mode % 4), $sformatf("MODE reads %0d after writing %0d", value, mode));
    end
    if (watermark >= 0) begin
      apb_write(c, REG_WATERMARK, 32'(watermark));
      apb_read(c, REG_WATERMARK, value);
      // Values above the MSHR file's size are stored as its size
      tb_check(value == 32'(watermark > MSHR_ENTRIES ? MSHR_ENTRIES : watermark),
               $sformatf("WATERMARK reads %0d after writing %0d", value, watermark));
    end
  end
  if (mode >= 0 || watermark >= 0)
    $display("plusargs: miss mode %0d, watermark %0d (-1 left at reset value)", mode, watermark);
endtask

// Reset arrives between clock edges while misses and write-backs are in flight,
// and a load and a store wait to be presented in the first cycle after it
task automatic test_reset_mid_traffic();
  apply_mode_knobs();
  make_pool(48, 4);
  home_lat_mode = 1;
  for (int n = 0; n < 6; n++) begin
    int id_ld;
    int id_st;
    longint reset_end;
    random_traffic(150 + urand(200), 40, 10, NUM_CACHES, 48);
    tick(urand(40));
    @(posedge clk);
    #3 rst_n = 1'b0;
    tb_info("reset asserted");
    id_ld = ld(0, urand(3), pool[urand(pool.size())]);
    id_st = st(0, pool[urand(pool.size())] | 8, rand64());
    tick(3 + urand(4));
    #1 rst_n = 1'b1;
    reset_end = cycle;
    tb_info("reset released");
    wait_load(id_ld);
    wait_store(id_st);
    tb_check(ld_log[id_ld].accept >= reset_end && st_log[id_st].accept >= reset_end,
             "a request was accepted in reset");
    apply_mode_knobs();
  end
  wait_quiet();
  test_random(600, 32, 4, 40, 10);
endtask

task automatic test_random_llc();
  int write_backs;
  apply_mode_knobs();
  start_mode_churn();
  home_lat_mode = 1;
  test_random(op_count(4000), 96, 6, 35, 10);

  // More lines than ways per set, so dirty victims must leave
  write_backs = 0;
  foreach (req_log[i]) if (req_log[i].op == REQ_WRITE_BACK) write_backs++;
  $display("random_llc: %0d requests, %0d of them write-backs", req_log.size(), write_backs);
  tb_check(write_backs > 0, "no write-back was sent");
endtask

task automatic test_random_l2();
  apply_mode_knobs();
  start_mode_churn();
  home_lat_mode = 2;
  test_random(4000, 200, 12, 30, 10);
endtask

task automatic test_random_hot();
  apply_mode_knobs();
  start_mode_churn();
  home_lat_mode = 0;
  test_random(3000, 6, 2, 45, 10);
endtask

task automatic test_random_backpressure();
  apply_mode_knobs();
  start_mode_churn();
  home_lat_mode = 2;
  set_backpressure(35);
  test_random(3000, 96, 6, 35, 10);
endtask

task automatic test_random_credit_starve();
  apply_mode_knobs();
  home_credits = 2;
  home_lat_mode = 0;
  restart();
  apply_mode_knobs();
  start_mode_churn();
  fork
    credit_toggler(300);
  join_none
  test_random(3000, 96, 6, 35, 10);
  home_credit_hold = 1'b0;
endtask

task automatic test_random_modes();
  apply_mode_knobs();
  home_lat_mode = 2;
  fork
    mode_changer(400);
  join_none
  test_random(4000, 96, 6, 30, 25);
endtask

task automatic test_random_snoops();
  apply_mode_knobs();
  start_mode_churn();
  home_lat_mode = 0;
  make_pool(40, 4);
  fork
    snoop_injector(20);
  join_none
  random_traffic(4000, 40, 10, NUM_CACHES);
  wait_quiet();
  test_random(200, 40, 4, 40, 10);
endtask

task automatic test_random_stress();
  apply_mode_knobs();
  home_lat_mode = 2;
  home_credits = 3;
  restart();
  apply_mode_knobs();
  set_backpressure(25);
  make_pool(24, 3);
  fork
    snoop_injector(40);
    mode_changer(500);
    credit_toggler(400);
    error_injector(300);
  join_none
  random_traffic(5000, 40, 20, NUM_CACHES);
  wait_quiet();
  home_err_line.delete();
  test_random(200, 24, 3, 40, 10);
endtask

task automatic test_random_errors();
  apply_mode_knobs();
  start_mode_churn();
  home_lat_mode = 2;
  make_pool(160, 8);
  fork
    error_injector(40);
  join_none
  random_traffic(3000, 35, 10, NUM_CACHES);
  wait_quiet();
  tb_check(loads_error > 0, "no load met an error response");
  home_err_line.delete();
  test_random(300, 160, 8, 35, 10);
endtask

// Bursts of loads from the three ports on missing lines, with STOREs and RFOs of
// the same lines among them, so that many loads meet one read: up to eight
// merge into its entry and the others wait for its fill, or replay while the
// header waits for a credit. A line that was never released must have been
// read with READ_SHARED at most once.
task automatic test_random_merge();
  paddr_t lines[$];
  int loads_of[longint][$];
  int shared_reads[longint];
  longint read_done[longint];
  int merged;
  int crowded;

  home_credits = 4;
  restart();
  apply_mode_knobs();
  home_lat_mode = 1;
  fork
    credit_toggler(300);
  join_none
  for (int burst = 0; burst < op_count(300); burst++) begin
    int width;
    int count;
    lines.delete();
    width = 1 + urand(2);
    for (int i = 0; i < width; i++) lines.push_back(make_addr(fresh_tag(), urand(NUM_SETS), 0));
    count = 8 + urand(17);
    for (int i = 0; i < count; i++) begin
      paddr_t addr;
      int kind;
      addr = lines[urand(lines.size())] | paddr_t'(8 * urand(8));
      kind = urand(100);
      if (kind < 8) begin
        void'(st(0, addr, rand64(), random_mask()));
      end else if (kind < 12) begin
        void'(rfo(0, addr));
      end else begin
        int size;
        size = urand(4);
        void'(ld(0, urand(3), addr | paddr_t'(urand(8) & ~((1 << size) - 1)), size_e'(size),
                 urand(2)));
      end
      if (urand(8) == 0) tick();
    end
    while (queued(0) > 48 && !test_over) tick();
    tick(urand(24));
  end
  home_credit_hold = 1'b0;
  wait_quiet();

  // Loads that met a read: accepted from a few cycles before its header, after the line's
  // previous read was acknowledged, and answered after its first beat
  foreach (ld_log[id]) begin
    if (ld_log[id].cache == 0 && ld_log[id].status == STATUS_DONE)
      loads_of[line_key(ld_log[id].paddr)].push_back(id);
  end
  merged  = 0;
  crowded = 0;
  foreach (req_log[r]) begin
    longint line;
    longint beat;
    longint ack_at;
    longint from;
    int waiting;
    if (req_log[r].cache != 0 || !(req_log[r].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE}))
      continue;
    line = longint'(req_log[r].line);
    if (req_log[r].op == REQ_READ_SHARED) shared_reads[line]++;
    beat = -1;
    foreach (ack_log[a]) begin
      if (beat < 0 && ack_log[a].cache == 0 && ack_log[a].id == req_log[r].id &&
          ack_log[a].line == line && ack_log[a].beat0 > req_log[r].at) begin
        beat   = ack_log[a].beat0;
        ack_at = ack_log[a].at;
      end
    end
    from = req_log[r].at - 8;
    if (read_done.exists(line) && read_done[line] > from) from = read_done[line];
    if (beat < 0) continue;
    read_done[line] = ack_at;
    if (!loads_of.exists(line)) continue;
    waiting = 0;
    for (int i = 0; i < loads_of[line].size(); i++) begin
      int id;
      id = loads_of[line][i];
      if (ld_log[id].accept >= from && ld_log[id].accept < beat && ld_log[id].resp > beat)
        waiting++;
    end
    if (waiting >= 2) merged++;
    if (waiting >= 9) crowded++;
  end
  foreach (shared_reads[line]) begin
    checks++;
    if (shared_reads[line] > 1 && !rel_count[0].exists(line))
      tb_error($sformatf("line %h read %0d times with READ_SHARED and never released", line,
                         shared_reads[line]));
  end
  $display("random_merge: %0d reads met by two or more loads, %0d by nine or more", merged,
           crowded);
  tb_check(merged >= 100 && crowded >= 20, $sformatf(
           "too few loads met one read: %0d reads with two or more, %0d with nine or more",
           merged, crowded));
endtask

// Dispatch
`MDL_TEST("random_llc", test_random_llc())
`MDL_TEST("random_l2", test_random_l2())
`MDL_TEST("random_hot", test_random_hot())
`MDL_TEST("random_backpressure", test_random_backpressure())
`MDL_TEST("random_credit_starve", test_random_credit_starve())
`MDL_TEST("random_modes", test_random_modes())
`MDL_TEST("reset_mid_traffic", test_reset_mid_traffic())
`MDL_TEST("random_snoops", test_random_snoops())
`MDL_TEST("random_stress", test_random_stress())
`MDL_TEST("random_errors", test_random_errors())
`MDL_TEST("random_merge", test_random_merge())
