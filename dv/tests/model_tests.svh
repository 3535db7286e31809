// Directed tests for the counterexamples of the protocol and pipeline models

// Words for three loads in one cycle that never meet on a bank
function automatic int spread_word(int port);
  int bank;
  bank = (port + 3 * urand(3)) % NUM_BANKS;
  if (port == 2 && bank == 0) bank = 2;
  return bank;
endfunction

function automatic bit saw_request(int c, longint line, req_op_e op, longint since);
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since)
      return 1'b1;
  end
  return 1'b0;
endfunction

// ID of the first request of a line and op sent at or after a cycle, or -1
function automatic int request_id(int c, longint line, req_op_e op, longint since);
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since)
      return int'(req_log[i].id);
  end
  return -1;
endfunction

// First read of a line sent at or after a cycle, or -1
function automatic longint read_after(int c, longint line, longint since);
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].at >= since &&
        req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE})
      return req_log[i].at;
  end
  return -1;
endfunction

function automatic int reads_since(int c, longint line, longint since);
  int count;
  count = 0;
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].at >= since &&
        req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})
      count++;
  end
  return count;
endfunction

function automatic longint last_release(int c, longint line, longint since);
  if (rel_log[c].exists(line) && rel_log[c][line] >= since) return rel_log[c][line];
  return -1;
endfunction

// Loads new lines of a set into a cache, one at a time, until it writes back the
// given line or gives up after a set and a half
task automatic evict_by_loads(int c, paddr_t victim, longint since, output bit written_back);
  int set;
  set = int'(victim[PAGE_OFF_W-1:LINE_OFF_W]);
  written_back = 1'b0;
  for (int i = 0; i < NUM_WAYS + NUM_WAYS / 2 && !written_back; i++) begin
    wait_load(ld(c, i % NUM_LD_PORTS, make_addr(fresh_tag(), set, 0)));
    for (int t = 0; t < 30 && !written_back; t++) begin
      tick();
      written_back = saw_request(c, line_key(victim), REQ_WRITE_BACK, since);
    end
  end
endtask

// Waits until the core side is idle, whatever the home node still holds
task automatic wait_core_idle(int settle = 40);
  int idle;
  idle = 0;
  while (idle < settle) begin
    tick();
    if (ld_outstanding[0] > 0 || st_outstanding[0] > 0 || st_q[0].size() > 0 ||
        rfo_q[0].size() > 0 || ld_q[0][0].size() > 0 || ld_q[0][1].size() > 0 ||
        ld_q[0][2].size() > 0)
      idle = 0;
    else idle++;
  end
endtask

task automatic prefetcher_off();
  for (int c = 0; c < NUM_CACHES; c++) apb_write(c, REG_PF_CTRL, 32'h0);
endtask

// ---------------------------------------------------------------------------
// Protocol model finding 1
// ---------------------------------------------------------------------------

// Cache 1 writes back a dirty line and the home node takes it, but the WbAck is
// held. Cache 0 then writes the line and gives it up, and the home node snoops
// cache 1, which still answers from its sent write-back. Those data are stale, so
// the home node must drop them, and memory and later loads keep cache 0's value.
task automatic test_snoop_after_writeback_taken();
  int writer;
  writer = NUM_CACHES - 1;
  if (NUM_CACHES < 2) begin
    tb_error("snoop_after_writeback_taken needs two caches");
    return;
  end
  home_lat_mode = 0;
  prefetcher_off();
  for (int n = 0; n < 8; n++) begin
    paddr_t target;
    longint line;
    longint since;
    bit written_back;
    int word;
    int snoops_before;
    snp_rec_t rec;
    // A set of its own for every round, so the written line is the first way
    target = make_addr(fresh_tag(), 5 + 7 * n, 0);
    line   = line_key(target);
    word   = urand(WORDS_PER_LINE);
    since  = cycle;

    // Cache 1 dirties the line and evicts it; its WbAck waits
    warm(1, target | paddr_t'(8 * word), 1'b1);
    wait_quiet();
    u_home.hold_wback_ack[writer] = 1'b1;
    evict_by_loads(1, target, since, written_back);
    if (!written_back) begin
      tb_error($sformatf("cache 1 never wrote back line %h", line));
      u_home.hold_wback_ack[writer] = 1'b0;
      return;
    end
    for (int t = 0; t < 200 && !u_home.wback_open[writer].exists(line); t++) tick();
    tb_check(u_home.wback_open[writer].exists(line), $sformatf(
             "home node never took cache 1's write-back of line %h", line));

    // Cache 0 writes a newer value and gives the line up
    wait_store(st(0, target | paddr_t'(8 * word), rand64()));
    if (n % 2 == 0) begin
      snoop(0, target, SNP_UNIQUE);
      for (int t = 0; t < 400 && refm.dir_get(line, 0) != DIR_I; t++) tick();
    end else begin
      evict_by_loads(0, target, since, written_back);
      tb_check(written_back, $sformatf("cache 0 never wrote back line %h", line));
      for (int t = 0; t < 400 && refm.dir_get(line, 0) != DIR_I; t++) tick();
    end
    tb_check(refm.dir_get(line, 0) == DIR_I, $sformatf(
             "cache 0 still holds line %h at the home node", line));

    // The home node snoops cache 1, which has only its sent write-back
    snoops_before = snp_log.size();
    snoop(1, target, (n % 4 < 2) ? SNP_SHARED : SNP_UNIQUE);
    for (int t = 0; t < 400 && snp_log.size() == snoops_before; t++) tick();
    if (snp_log.size() == snoops_before) begin
      tb_error($sformatf("snoop of line %h in cache 1 never finished", line));
    end else begin
      rec = snp_log[snp_log.size()-1];
      tb_check(rec.cache == 1 && rec.has_data && !rec.shared, $sformatf(
               "cache 1 answered the snoop of its sent write-back with shared %0d data %0d",
               rec.shared,
               rec.has_data
               ));
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      version_t ver;
      ver = refm.current(line * WORDS_PER_LINE + w);
      tb_check(!refm.home_poisoned(line * WORDS_PER_LINE + w) && refm.home_value(
               line * WORDS_PER_LINE + w) == ver.value, $sformatf(
               "home memory of line %h word %0d is %h after the snoop, the last store wrote %h",
               line,
               w,
               refm.home_value(
                   line * WORDS_PER_LINE + w
               ),
               ver.value
               ));
    end

    // The WbAck arrives, and both caches read the line again
    u_home.hold_wback_ack[writer] = 1'b0;
    wait_quiet();
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      void'(ld(w % 2, w % NUM_LD_PORTS, target | paddr_t'(8 * w)));
      void'(ld((w + 1) % 2, (w + 1) % NUM_LD_PORTS, target | paddr_t'(8 * w)));
    end
    wait_quiet();
  end
endtask

// ---------------------------------------------------------------------------
// Pipeline model finding 2
// ---------------------------------------------------------------------------

// Every load of the line answered after its release must have been served by a
// read sent after the release, because the cache no longer held the line
function automatic int check_loads_after_release(longint line, int ids[$], longint since,
                                                 string what);
  longint released;
  longint refetch;
  int late;
  released = last_release(0, line, since);
  if (released < 0) begin
    tb_error($sformatf("%s: line %h was never released", what, line));
    return 0;
  end
  refetch = read_after(0, line, released);
  late = 0;
  foreach (ids[i]) begin
    ld_log_t rec;
    if (!ld_log.exists(ids[i])) continue;
    rec = ld_log[ids[i]];
    tb_check(rec.status == STATUS_DONE, $sformatf(
             "%s: load id %0d of line %h answered %s", what, rec.id, line, rec.status.name()));
    if (rec.resp <= released) continue;
    late++;
    tb_check(refetch >= 0 && rec.resp > refetch, $sformatf(
             "%s: load id %0d of line %h accepted %0d answered %0d, after the release in %0d, without a read since (read at %0d)",
             what,
             rec.id,
             line,
             rec.accept,
             rec.resp,
             released,
             refetch
             ));
  end
  return late;
endfunction

// Loads hit a line in every cycle while a SnpUnique, and in a second sweep the
// eviction of the dirty line, is moved across them one cycle at a time
task automatic test_release_after_old_loads();
  int straddled;
  int evicted;
  home_lat_mode = 0;
  prefetcher_off();
  straddled = 0;

  // SnpUnique on a clean and a dirty copy
  for (int d = 0; d < 24; d++) begin
    paddr_t target;
    int ids[$];
    longint since;
    longint start;
    target = make_addr(fresh_tag(), d % 64, 0);
    warm(0, target, d % 2);
    wait_quiet();
    since = cycle;
    start = cycle + 4;
    for (int i = 0; i < 28; i++) begin
      for (int p = 0; p < NUM_LD_PORTS; p++)
      ids.push_back(ld(0, p, target | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0, start + i));
    end
    snoop(0, target, SNP_UNIQUE, start + d);
    wait_quiet();
    if (check_loads_after_release(
            line_key(target), ids, since, $sformatf("SnpUnique at offset %0d", d)
        ) > 0 && ld_log[ids[0]].resp <= last_release(
            0, line_key(target), since
        ))
      straddled++;
  end
  figure("release_sweep_snoop_rounds_straddled", real'(straddled), "rounds");
  tb_check(straddled > 0, "no SnpUnique round had loads answered on both sides of the release");

  // Eviction of a dirty line by a fill, with a burst of its loads swept across
  // the fill. The line is written first into an empty set and the other ways
  // are loaded after it, so the least recently used way holds it.
  restart();
  prefetcher_off();
  evicted   = 0;
  straddled = 0;
  for (int d = 0; d < 40; d++) begin
    paddr_t target;
    paddr_t newer;
    int ids[$];
    int set;
    longint since;
    longint start;
    set = d % 64;
    target = make_addr(fresh_tag(), set, 0);
    wait_store(st(0, target | paddr_t'(8 * urand(8)), rand64()));
    for (int i = 0; i < NUM_WAYS - 1; i++) wait_load(ld(0, i % 3, make_addr(fresh_tag(), set, 0)));
    wait_quiet();
    since = cycle;
    start = cycle + 4;
    newer = make_addr(fresh_tag(), set, 0);
    void'(ld(0, 0, newer, SIZE_D, 1'b0, start));
    for (int i = 0; i < 6; i++) begin
      for (int p = 0; p < NUM_LD_PORTS; p++)
      ids.push_back(ld(0, p, target | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0, start + d + i));
    end
    wait_quiet();
    if (last_release(0, line_key(target), since) < 0) continue;
    evicted++;
    if (check_loads_after_release(
            line_key(target), ids, since, $sformatf("eviction at offset %0d", d)
        ) > 0 && ld_log[ids[0]].resp <= last_release(
            0, line_key(target), since
        ))
      straddled++;
  end
  figure("release_sweep_eviction_rounds", real'(evicted), "rounds");
  figure("release_sweep_eviction_rounds_straddled", real'(straddled), "rounds");
  tb_check(evicted > 0, "the swept line was never evicted");
endtask

// ---------------------------------------------------------------------------
// Pipeline model finding 3
// ---------------------------------------------------------------------------

// Untracked RFO fills meet loads of their line. The loads are swept one cycle at
// a time across the fill's arrival, so that some reach their miss decision in
// the cycle of the fill's install decision. Exactly one read goes out per line.
task automatic test_adopt_in_decision_cycle();
  int arrival;
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'h0);

  // Cycles from an RFO's acceptance to its first data beat
  begin
    paddr_t target;
    int id;
    target = make_addr(fresh_tag(), 63, 0);
    id = rfo(0, target);
    wait_quiet();
    arrival = -1;
    foreach (ack_log[i]) begin
      if (ack_log[i].line == line_key(target)) arrival = int'(ack_log[i].beat0 - st_log[id].accept);
    end
    tb_check(arrival > 0, "no Data response for the calibration RFO");
    if (arrival <= 0) arrival = home_l2_lat + 4;
    figure("untracked_rfo_data_latency", real'(arrival), "cycles");
  end

  for (int round = 0; round < 2; round++) begin
    for (int d = arrival - 8; d <= arrival + 16; d++) begin
      paddr_t target;
      longint since;
      longint at;
      target = make_addr(fresh_tag(), (d + 32 * round) % 64, 0);
      since = cycle;
      at = cycle + 3;
      void'(rfo(0, target, at));
      for (int p = 0; p < NUM_LD_PORTS; p++)
      void'(ld(0, p, target | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0, at + d + p * round));
      wait_quiet();
      tb_check(reads_since(0, line_key(target), since) == 1, $sformatf(
               "line %h: %0d reads for one RFO and its loads at offset %0d",
               line_key(
                   target
               ),
               reads_since(
                   0, line_key(target), since
               ),
               d
               ));
      tb_check(saw_request(0, line_key(target), REQ_READ_UNIQUE, since), $sformatf(
               "the RFO for line %h sent no READ_UNIQUE", line_key(target)));
    end
  end
endtask

// ---------------------------------------------------------------------------
// Pipeline model finding 4
// ---------------------------------------------------------------------------

// Fills that are not installed: a load fill answered from the fill buffer, and an
// untracked RFO fill that is dropped, both into a set of dirty lines while the
// write-back buffer is full. The request channel is held not ready so that the
// CompAck waits, and loads of the line come in every cycle until it leaves. Each
// load is answered, and a new read goes out only after the CompAck before it.
// An uninstalled fill serves only its merged loads, so later loads may need
// further reads, each after the CompAck of the one before.
task automatic test_miss_before_compack();
  int target_set;
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'h0);
  target_set = 40;

  // Nine sets of dirty lines, and eight write-backs whose WbAcks are held
  home_hold_wback = 1'b1;
  for (int s = 0; s <= WB_ENTRIES; s++) begin
    int set;
    set = (s == WB_ENTRIES) ? target_set : s;
    for (int i = 0; i < NUM_WAYS; i++)
    void'(st(0, make_addr(fresh_tag(), set, urand(8)), rand64()));
  end
  wait_quiet();
  for (int s = 0; s < WB_ENTRIES; s++) void'(ld(0, s % 3, make_addr(fresh_tag(), s, 0)));
  for (int t = 0; t < 2000; t++) begin
    if (count_requests(0, REQ_WRITE_BACK) >= WB_ENTRIES && ld_outstanding[0] == 0) break;
    tick();
  end
  tb_check(count_requests(0, REQ_WRITE_BACK) >= WB_ENTRIES, "the write-back buffer never filled");

  for (int round = 0; round < 24; round++) begin
    paddr_t target;
    longint line;
    longint since;
    longint released;
    longint acks[$];
    longint reads[$];
    int ids[$];
    bit dropped;
    dropped = round % 2;
    target = make_addr(fresh_tag(), target_set, 0);
    line = line_key(target);
    since = cycle;
    if (dropped) void'(rfo(0, target));
    else ids.push_back(ld(0, 0, target | 8));
    for (int t = 0; t < 200 && reads_since(0, line, since) == 0; t++) tick();
    home_req_bp_pct = 100;

    // Loads from a swept offset until the channel opens again
    for (int t = 0; t < 60; t++) begin
      if (t >= round / 2) ids.push_back(ld(0, t % 3, target | paddr_t'(8 * urand(8))));
      tick();
    end
    home_req_bp_pct = 0;
    released = cycle;
    wait_core_idle();

    acks.delete();
    foreach (ack_log[i])
    if (ack_log[i].line == line && ack_log[i].at >= since) acks.push_back(ack_log[i].at);
    reads.delete();
    foreach (req_log[i]) begin
      if (req_log[i].cache == 0 && longint'(req_log[i].line) == line && req_log[i].at >= since &&
          req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE})
        reads.push_back(req_log[i].at);
    end
    foreach (ids[i])
    tb_check(ld_log.exists(ids[i]) && ld_log[ids[i]].status == STATUS_DONE, $sformatf(
             "line %h: load id %0d not answered DONE", line, ids[i]));
    tb_check(reads.size() >= 2 && acks.size() == reads.size(), $sformatf(
             "%s fill of line %h: %0d reads and %0d CompAcks, expected a new read after the first CompAck",
             dropped ? "dropped untracked" : "uninstalled load",
             line,
             reads.size(),
             acks.size()
             ));
    for (int i = 1; i < reads.size() && i <= acks.size(); i++)
    tb_check(reads[i] >= acks[i-1], $sformatf(
             "line %h: read %0d sent in %0d, before the CompAck of the read before it in %0d",
             line,
             i,
             reads[i],
             acks[i-1]
             ));
    if (reads.size() > 0 && acks.size() > 0)
      tb_check(acks[0] >= released, $sformatf(
               "line %h: first CompAck in %0d, while the request channel was held until %0d",
               line,
               acks[0],
               released
               ));
  end
  home_hold_wback = 1'b0;
  wait_quiet();
endtask


// ---------------------------------------------------------------------------
// Merged loads and the CompAck
// ---------------------------------------------------------------------------

// The first CompAck of a line since a cycle, with the cycle of its Data's first beat
function automatic longint first_ack(longint line, longint since, output longint beat0);
  beat0 = -1;
  foreach (ack_log[i]) begin
    if (ack_log[i].cache == 0 && ack_log[i].line == line && ack_log[i].at >= since) begin
      beat0 = ack_log[i].beat0;
      return ack_log[i].at;
    end
  end
  return -1;
endfunction

// A set away from the warmed lines, and below NUM_SETS so that the line's
// address is kept whole in its tag and set
function automatic int fresh_set();
  return (NUM_SETS >= 64) ? 8 + urand(56) : urand(NUM_SETS);
endfunction

// Every load of the line taken before its Data arrived was merged into the fill,
// so it must be answered in an earlier cycle than the fill's CompAck
function automatic void check_answered_before_ack(longint line, int ids[$], longint since,
                                                  string what);
  longint ack;
  longint beat0;
  ack = first_ack(line, since, beat0);
  tb_check(ack >= 0, $sformatf("%s: no CompAck for line %h", what, line));
  if (ack < 0) return;
  foreach (ids[i]) begin
    if (!ld_log.exists(ids[i]) || ld_log[ids[i]].accept >= beat0) continue;
    tb_check(ld_log[ids[i]].resp < ack, $sformatf(
             "%s: merged load id %0d of line %h answered in %0d, CompAck in %0d", what, ids[i],
             line, ld_log[ids[i]].resp, ack));
  end
endfunction

// Merged loads are answered from the fill before its CompAck: two to eight loads
// on one port or three, with and without hits on every port, then with a
// corrected word in S5 taking the response slot of a return, and with fourteen
// lines of one set, whose fills evict lines of the set. A load answered after its
// line's release must come from a read sent after the release.
task automatic test_merged_before_compack();
  int counts[4] = '{2, 3, 5, 8};
  int base_resp[2];
  int late;
  int evicted;
  home_lat_mode = 0;
  home_l2_lat = 40;
  prefetcher_off();
  warm_set_of_lines(8, 1'b1);

  for (int round = 0; round < 16; round++) begin
    paddr_t target;
    longint since;
    longint start;
    int ids[$];
    int n;
    bit spread;
    bit traffic;
    n = counts[round % 4];
    spread = (round / 4) % 2;
    traffic = round / 8;
    target = make_addr(fresh_tag(), fresh_set(), 0);
    since = cycle;
    start = cycle + 4;
    for (int i = 0; i < n; i++)
      ids.push_back(ld(0, spread ? i % 3 : 0, target | paddr_t'(8 * (i % 8)), SIZE_D, 1'b0,
                       start + i));
    if (traffic) begin
      for (int t = 30; t < 70; t++) begin
        for (int p = 0; p < NUM_LD_PORTS; p++)
          void'(ld(0, p, warm_lines[(p + t) % 8] | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0,
                   start + t));
      end
    end
    wait_quiet();
    check_answered_before_ack(line_key(target), ids, since, $sformatf(
                              "%0d loads on %s%s", n, spread ? "three ports" : "one port",
                              traffic ? " with hits" : ""));
  end

  // A corrected hit in S5 takes the response slot of a return, which replays. The
  // hit is swept across the returns of two loads on each port.
  late = 0;
  for (int round = -1; round < 3 * 8; round++) begin
    paddr_t target;
    paddr_t word;
    longint since;
    longint start;
    int ids[$];
    int p;
    int bank;
    p = (round < 0) ? 0 : round / 8;
    bank = (round < 0) ? 0 : round % 8;
    word = warm_lines[bank] | paddr_t'(8 * bank);
    if (round >= 0) begin
      inject_data(0, bank, 1'b0);
      wait_store(st(0, word, rand64()));
      wait_injected(0);
      wait_quiet();
    end
    target = make_addr(fresh_tag(), fresh_set(), 0);
    since = cycle;
    start = cycle + 4;
    ids.push_back(ld(0, p, target, SIZE_D, 1'b0, start));
    ids.push_back(ld(0, p, target | 8, SIZE_D, 1'b0, start + 1));
    if (round >= 0) void'(ld(0, p, word, SIZE_D, 1'b0, start + base_resp[0] - 9 + bank));
    wait_quiet();
    if (round < 0) begin
      base_resp[0] = int'(ld_log[ids[0]].resp - start);
      base_resp[1] = int'(ld_log[ids[1]].resp - start);
      continue;
    end
    if (ld_log[ids[0]].resp - start > base_resp[0] || ld_log[ids[1]].resp - start > base_resp[1])
      late++;
    check_answered_before_ack(line_key(target), ids, since, $sformatf(
                              "corrected hit at %0d on port %0d", bank, p));
  end
  figure("merged_returns_behind_corrected_hit", real'(late), "rounds");
  tb_check(late >= NUM_LD_PORTS, $sformatf(
           "corrected hits took the response slot of merged loads in %0d rounds, one a port wanted",
           late));

  // Fourteen lines of one set, loaded on every port. A smaller MSHR file takes
  // them in waves that it can hold, because a load that finds no entry waits in
  // the retry queue and is not merged. With eight sets the earlier rounds have
  // filled the set, so twice its ways are loaded to evict some of the new lines.
  evicted = 0;
  for (int round = 0; round < 4; round++) begin
    paddr_t lines[2 * NUM_WAYS];
    int ids[2 * NUM_WAYS][$];
    longint since;
    int count;
    int wave;
    int set;
    count = (NUM_SETS >= 64) ? 14 : 2 * NUM_WAYS;
    wave = (MSHR_ENTRIES > count) ? count : MSHR_ENTRIES - 1;
    set = (NUM_SETS >= 64) ? 8 + 13 * round : 1 + 2 * round;
    since = cycle;
    for (int l = 0; l < count; l++) begin
      longint start;
      if (l % wave == 0) wait_quiet();
      start = cycle + 4;
      lines[l] = make_addr(fresh_tag(), set, 0);
      for (int p = 0; p < NUM_LD_PORTS; p++)
        ids[l].push_back(ld(0, p, lines[l] | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0,
                            start + l % wave));
    end
    wait_quiet();
    for (int l = 0; l < count; l++) begin
      int done[$];
      check_answered_before_ack(line_key(lines[l]), ids[l], since, $sformatf(
                                "line %0d of %0d in set %0d", l, count, set));
      if (last_release(0, line_key(lines[l]), since) < 0) continue;
      evicted++;
      for (int i = 0; i < ids[l].size(); i++)
        if (ld_log.exists(ids[l][i]) && ld_log[ids[l][i]].status == STATUS_DONE)
          done.push_back(ids[l][i]);
      void'(check_loads_after_release(line_key(lines[l]), done, since, $sformatf(
                                      "line %0d of %0d in set %0d", l, count, set)));
    end
  end
  figure("merged_lines_evicted", real'(evicted), "lines");
  tb_check(evicted > 0, "no line of the set's new lines was evicted");
endtask

// Dispatch
`MDL_TEST("snoop_after_writeback_taken", test_snoop_after_writeback_taken())
`MDL_TEST("merged_before_compack", test_merged_before_compack())
`MDL_TEST("release_after_old_loads", test_release_after_old_loads())
`MDL_TEST("adopt_in_decision_cycle", test_adopt_in_decision_cycle())
`MDL_TEST("miss_before_compack", test_miss_before_compack())
