// Corner cases of the requirements, checked against the reference model

// Reads of a line sent since a cycle, oldest first
function automatic void reads_of(int c, longint line, longint since, output req_rec_t reads[$]);
  reads.delete();
  foreach (req_log[i]) begin
    if (req_log[i].cache == c && longint'(req_log[i].line) == line && req_log[i].at >= since &&
        req_log[i].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_L2})
      reads.push_back(req_log[i]);
  end
endfunction

// First CompAck of a line at or after a cycle, or -1
function automatic longint ack_after(int c, longint line, longint since);
  foreach (ack_log[i]) begin
    if (ack_log[i].cache == c && ack_log[i].line == line && ack_log[i].at >= since)
      return ack_log[i].at;
  end
  return -1;
endfunction

function automatic bit acked(int c, id_t id, longint since);
  foreach (ack_log[i]) if (ack_log[i].cache == c && ack_log[i].id == id && ack_log[i].at >= since) return 1'b1;
  return 1'b0;
endfunction

task automatic wait_reads(int c, longint line, longint since, int count, int limit = 200);
  for (int t = 0; t < limit && reads_since(c, line, since) < count; t++) tick();
endtask

// Cycles from a load miss's acceptance to the first beat of its Data response
task automatic calibrate_fill(output int arrival);
  paddr_t target;
  int id;
  target = make_addr(fresh_tag(), 63, 0);
  id = ld(0, 0, target);
  wait_quiet();
  arrival = -1;
  foreach (ack_log[i])
    if (ack_log[i].line == line_key(target)) arrival = int'(ack_log[i].beat0 - ld_log[id].accept);
  tb_check(arrival > 0, "no Data response for the calibration load");
  if (arrival <= 0) arrival = home_l2_lat + 6;
  figure("load_miss_data_latency", real'(arrival), "cycles");
endtask

// ---------------------------------------------------------------------------
// An untracked fill arrives after a demand has allocated an MSHR for its line
// ---------------------------------------------------------------------------

// The untracked read is an RFO above the watermark (READ_UNIQUE) or the read of a
// load that found every entry held by a demand (READ_SHARED). Its Data response is
// held at the home node until a load or a store of the line has taken an entry
// and adopted it. The fill then serves them: one read, or a READ_UNIQUE after the
// CompAck of an S grant for a store, and the line stays installed.
task automatic test_untracked_fill_after_alloc();
  home_lat_mode = 0;
  prefetcher_off();
  for (int round = 0; round < 16; round++) begin
    paddr_t target;
    paddr_t fillers[$];
    longint line;
    longint since;
    int kind;
    int ids[$];
    int store_id;
    bit shared_grant;
    req_rec_t reads[$];
    string what;
    kind = round % 4;
    shared_grant = (kind == 3) && (round >= 8);
    what = $sformatf("round %0d (%s)", round, kind == 0 ? "loads adopt an RFO" :
                     kind == 1 ? "a store adopts an RFO" : kind == 2 ?
                     "a load adopts a demand's untracked read" :
                     shared_grant ? "a store adopts a demand's untracked read, S granted" :
                     "a store adopts a demand's untracked read");
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);
    since = cycle;
    store_id = -1;
    home_hold_line[line] = 1'b1;

    if (kind < 2) begin
      apb_write(0, REG_WATERMARK, 32'h0);
      void'(rfo(0, target));
      wait_reads(0, line, since, 1);
      tick(2 + round / 4);
      if (kind == 0) begin
        for (int p = 0; p < NUM_LD_PORTS; p++) ids.push_back(ld(0, p, target | paddr_t'(8 * (2 * p + 1))));
      end else begin
        store_id = st(0, target | paddr_t'(8 * urand(8)), rand64(), (round % 8 < 4) ? 8'hff : 8'h0f);
        ids.push_back(ld(0, 1, target | 16, SIZE_D, 1'b0, cycle + 3));
      end
    end else begin
      apb_write(0, REG_WATERMARK, 32'((MSHR_ENTRIES * 7) / 10));
      for (int i = 0; i < MSHR_ENTRIES; i++) begin
        fillers.push_back(make_addr(fresh_tag(), urand(64), 0));
        home_hold_line[line_key(fillers[i])] = 1'b1;
        void'(ld(0, i % 3, fillers[i]));
      end
      tick(30);
      ids.push_back(ld(0, 0, target | 8));
      wait_reads(0, line, since, 1);
      // Two entries free up, and the next demand of the line takes one
      home_hold_line.delete(line_key(fillers[0]));
      home_hold_line.delete(line_key(fillers[1]));
      tick(40);
      if (kind == 2) begin
        ids.push_back(ld(0, 1, target | 24));
        ids.push_back(ld(0, 2, target | 32, SIZE_W, 1'b1, cycle + 1));
      end else begin
        home_grant_shared = shared_grant;
        store_id = st(0, target | 40, rand64());
        ids.push_back(ld(0, 1, target | 48, SIZE_D, 1'b0, cycle + 2));
      end
    end

    // The demand is in its entry well before the fill arrives
    tick(30);
    reads_of(0, line, since, reads);
    tb_check(reads.size() == 1, $sformatf("%s: %0d reads before the fill", what, reads.size()));
    foreach (ids[i])
      tb_check(!ld_log.exists(ids[i]), $sformatf("%s: load id %0d answered before its fill", what, ids[i]));
    home_hold_line.delete();
    wait_quiet();
    home_grant_shared = 1'b0;

    foreach (ids[i])
      tb_check(ld_log.exists(ids[i]) && ld_log[ids[i]].status == STATUS_DONE, $sformatf(
               "%s: load id %0d not answered DONE", what, ids[i]));
    if (store_id >= 0)
      tb_check(st_log.exists(store_id) && st_log[store_id].status == STATUS_DONE, $sformatf(
               "%s: store not answered DONE", what));
    reads_of(0, line, since, reads);
    if (shared_grant) begin
      tb_check(reads.size() == 2 && reads[0].op == REQ_READ_SHARED &&
               reads[reads.size()-1].op == REQ_READ_UNIQUE, $sformatf(
               "%s: %0d reads, expected READ_SHARED then READ_UNIQUE", what, reads.size()));
      if (reads.size() == 2)
        tb_check(acked(0, reads[0].id, since) && ack_after(0, line, since) <= reads[1].at,
                 $sformatf("%s: READ_UNIQUE in %0d before the CompAck of the S fill", what, reads[1].at));
    end else begin
      tb_check(reads.size() == 1, $sformatf("%s: %0d reads for one line", what, reads.size()));
    end
    if (reads.size() > 0)
      tb_check(reads[0].op == ((kind < 2) ? REQ_READ_UNIQUE : REQ_READ_SHARED), $sformatf(
               "%s: the untracked read was %s", what, reads[0].op.name()));

    // The fill was installed, so the line is read again without a request
    begin
      int id;
      int reads_before;
      reads_before = reads_since(0, line, since);
      id = ld(0, 2, target | 56);
      wait_load(id);
      tb_check(ld_log[id].status == STATUS_DONE && reads_since(0, line, since) == reads_before, $sformatf(
               "%s: the line was fetched again after its fill", what));
    end
    wait_quiet();
  end
endtask

// ---------------------------------------------------------------------------
// A snoop invalidate between a reclaim and the reclaimed prefetch's fill
// ---------------------------------------------------------------------------

// Every entry holds an RFO whose Data response is held. Demands to new lines
// reclaim every entry, so each RFO goes on as an untracked read. The home node
// then orders another agent's SnpUnique ahead of the target RFO's read, and lets
// the read's Data go at a swept offset from the snoop. The line is absent or held
// in S (the RFO is then an upgrade). The snoop finds no copy to keep, and the
// fill installs the line afresh, so a store to it is performed as a hit.
task automatic test_snoop_after_reclaim();
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  for (int round = 0; round < 24; round++) begin
    paddr_t target;
    paddr_t rfo_lines[$];
    paddr_t demands[$];
    longint line;
    longint since;
    longint snooped;
    bit held_shared;
    int reclaims_before;
    int reclaims_after;
    int snoops_before;
    int gap;
    int id;
    req_rec_t reads[$];
    string what;
    held_shared = round % 2;
    gap = round / 2;
    what = $sformatf("round %0d (line %s, fill %0d cycles after the snoop)", round,
                     held_shared ? "in S" : "absent", gap);
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);
    if (held_shared) begin
      home_grant_shared = 1'b1;
      warm(0, target | 8);
      home_grant_shared = 1'b0;
      wait_quiet();
    end
    since = cycle;

    rfo_lines.push_back(target);
    for (int i = 1; i < MSHR_ENTRIES; i++) rfo_lines.push_back(make_addr(fresh_tag(), urand(64), 0));
    foreach (rfo_lines[i]) begin
      home_hold_line[line_key(rfo_lines[i])] = 1'b1;
      void'(rfo(0, rfo_lines[i]));
    end
    tick(2 * MSHR_ENTRIES + 20);
    tb_check(reads_since(0, line, since) == 1, $sformatf("%s: the RFO sent %0d reads", what,
                                                           reads_since(0, line, since)));

    // One demand per entry, so the target's entry is reclaimed
    read_counter(0, CNT_RECLAIM, reclaims_before);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      demands.push_back(make_addr(fresh_tag(), urand(64), 0));
      id = ld(0, i % 3, demands[i]);
    end
    wait_load(id);
    tick(20);
    read_counter(0, CNT_RECLAIM, reclaims_after);
    tb_check(reclaims_after - reclaims_before == MSHR_ENTRIES, $sformatf(
             "%s: %0d reclaims for %0d demands with every entry a prefetch", what,
             reclaims_after - reclaims_before, MSHR_ENTRIES));

    // The snoop, then the fill
    snoops_before = snp_log.size();
    u_home.snoop_ahead(0, line, SNP_UNIQUE);
    snooped = cycle;
    tick(gap);
    home_hold_line.delete(line);
    for (int t = 0; t < 400 && snp_log.size() == snoops_before; t++) tick();
    if (snp_log.size() == snoops_before) begin
      tb_error($sformatf("%s: the snoop was never answered", what));
    end else begin
      snp_rec_t rec;
      rec = snp_log[snp_log.size()-1];
      tb_check(rec.line == line && !rec.shared && !rec.has_data, $sformatf(
               "%s: snoop answered shared %0d data %0d", what, rec.shared, rec.has_data));
      if (held_shared)
        tb_check(last_release(0, line, snooped) >= 0 && last_release(0, line, snooped) <= rec.done,
                 $sformatf("%s: the S copy was not released by the snoop", what));
      else
        tb_check(last_release(0, line, snooped) < 0 || last_release(0, line, snooped) > rec.done,
                 $sformatf("%s: a snoop of an absent line gave a release", what));
    end
    home_hold_line.delete();
    wait_quiet();
    reads_of(0, line, since, reads);
    tb_check(reads.size() == 1 && reads[0].op == REQ_READ_UNIQUE, $sformatf(
             "%s: %0d reads for the line", what, reads.size()));

    // A store to the line is a hit on the installed fill, and the home model
    // checks that the cache owns it
    id = st(0, target | paddr_t'(8 * urand(8)), rand64());
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                         st_log[id].status.name()));
    tb_check(reads_since(0, line, since) == 1, $sformatf(
             "%s: the store sent a read, the fill was not installed", what));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

// ---------------------------------------------------------------------------
// An uncorrectable error in a dirty victim during its eviction
// ---------------------------------------------------------------------------

// Cache 0 holds a line in M with a flipped word that nothing reads. Loads of new
// lines evict it, and its write-back carries the word's poison (a double flip) or
// its corrected value (a single flip). Cache 1 then reads the line from the home
// node: the poisoned word alone is answered ERROR. A full store clears it.
task automatic test_dirty_victim_uncorrectable();
  if (NUM_CACHES < 2) begin
    tb_error("dirty_victim_uncorrectable needs two caches");
    return;
  end
  home_lat_mode = 0;
  for (int round = 0; round < 2 * NUM_BANKS; round++) begin
    paddr_t target;
    longint line;
    longint since;
    int bank;
    bit double_bit;
    int ids[WORDS_PER_LINE];
    string what;
    err_record_t got[$];
    bank = round % NUM_BANKS;
    double_bit = round < NUM_BANKS;
    what = $sformatf("%s flip in bank %0d of a dirty victim", double_bit ? "double" : "single", bank);
    fresh_error_case();
    apb_write(1, REG_IRQ_ENABLE, IRQ_ALL);
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);

    // The line in M, then the flip in a full store's word
    warm(0, target | paddr_t'(8 * ((bank + 1) % WORDS_PER_LINE)), 1'b1);
    wait_quiet();
    arm_injection(INJ_DATA, bank, double_bit);
    wait_store(st(0, target | paddr_t'(8 * bank), rand64()));
    wait_injected(0);
    if (double_bit) refm.mark_poison(line * WORDS_PER_LINE + bank);

    // Eviction; the home model checks every word and poison bit of the write-back
    since = cycle;
    evict_line(target, since);
    tb_check(saw_request(0, line, REQ_WRITE_BACK, since), $sformatf(
             "%s: the line left without a write-back", what));
    if (double_bit) begin
      expect_record(1 << CLASS_POISON_OUT, 1 << UNIT_WRITE_BACK, line, -1, -1, 1'b0, -1, 1'b0,
                    "the poisoned write-back");
      expect_record(1 << CLASS_POISON_OUT, 1 << UNIT_WRITE_BACK, line, -1, -1, 1'b0, -1, 1'b1,
                    "the poisoned write-back, second beat");
      expect_record(1 << CLASS_UE_DIRTY, 0, line, -1, 1, 1'b1, -1, 1'b1,
                    "the uncorrectable word read for the write-back");
    end else begin
      expect_record(1 << CLASS_CORRECTABLE, 1 << UNIT_WRITE_BACK, line, -1, 0, 1'b1, -1, 1'b0,
                    "the word corrected as the write-back leaves");
      expect_record(1 << CLASS_CORRECTABLE, 0, line, -1, 1, 1'b1, -1, 1'b1,
                    "the word corrected for the write-back");
    end
    check_error_records(0, what, got);

    // Cache 1 reads every word of the line
    for (int w = 0; w < WORDS_PER_LINE; w++) ids[w] = ld(1, w % 3, target | paddr_t'(8 * w));
    wait_quiet();
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      status_e want;
      want = (double_bit && w == bank) ? STATUS_ERROR : STATUS_DONE;
      tb_check(ld_log.exists(ids[w]) && ld_log[ids[w]].status == want, $sformatf(
               "%s: cache 1 load of word %0d answered %s, expected %s", what, w,
               ld_log.exists(ids[w]) ? ld_log[ids[w]].status.name() : "nothing", want.name()));
    end
    if (double_bit)
      for (int i = 0; i < 2; i++)
        expect_record((1 << CLASS_UE_DIRTY) | (1 << CLASS_UE_CLEAN), 0, line, -1, -1, 1'b0, -1, 1'b1,
                      "cache 1's load of the poisoned word");
    check_error_records(1, {what, ", cache 1"}, got);

    // A full store in cache 1 clears the word, and cache 0 reads it back
    wait_store(st(1, target | paddr_t'(8 * bank), rand64()));
    ids[0] = ld(0, 0, target | paddr_t'(8 * bank));
    wait_load(ids[0]);
    tb_check(ld_log[ids[0]].status == STATUS_DONE, $sformatf(
             "%s: the word still poisoned after a full store", what));
    wait_quiet();
  end
endtask

// ---------------------------------------------------------------------------
// Reset with 16 misses and 20 untracked fills in flight
// ---------------------------------------------------------------------------

// Every entry holds a load miss and 20 RFOs above the watermark have untracked
// reads out, all with their Data held, which the test counts on the request and
// ack channels. A few fills are let go just before reset, so that some beats are
// on the channel as it falls. In the first cycle after reset a load is presented
// on every port, a store on port 0 and an APB read starts. Each is accepted and
// answered with the model's value.
localparam int RESET_UNTRACKED = 20;

task automatic test_reset_with_misses_in_flight();
  home_lat_mode = 0;
  for (int round = 0; round < 6; round++) begin
    paddr_t demands[$];
    paddr_t rfos[$];
    longint since;
    longint reset_end;
    int open_reads;
    int open_unique;
    int ids[$];
    int store_id;
    logic [APB_DATA_W-1:0] block_id;
    bit apb_done;
    int untracked_before;
    string what;
    what = $sformatf("reset round %0d", round);
    prefetcher_off();
    read_counter(0, CNT_UNTRACKED, untracked_before);
    since = cycle;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      demands.push_back(make_addr(fresh_tag(), urand(64), 0));
      home_hold_line[line_key(demands[i])] = 1'b1;
      void'(ld(0, i % 3, demands[i] | paddr_t'(8 * urand(8))));
    end
    for (int t = 0; t < 200 && count_requests(0, REQ_READ_SHARED, since) < MSHR_ENTRIES; t++) tick();
    for (int i = 0; i < RESET_UNTRACKED; i++) begin
      rfos.push_back(make_addr(fresh_tag(), urand(64), 0));
      home_hold_line[line_key(rfos[i])] = 1'b1;
      // One a cycle, since two RFOs in a cycle above the watermark can lose one
      void'(rfo(0, rfos[i], cycle + 2 + i));
    end
    for (int t = 0; t < 400 && count_requests(0, REQ_READ_UNIQUE, since) < RESET_UNTRACKED; t++)
      tick();
    begin
      int untracked;
      read_counter(0, CNT_UNTRACKED, untracked);
      tb_check(untracked - untracked_before == RESET_UNTRACKED, $sformatf(
               "%s: CNT_UNTRACKED counted %0d untracked reads, expected %0d", what,
               untracked - untracked_before, RESET_UNTRACKED));
    end

    // Let a few fills go just ahead of reset
    for (int i = 0; i < round; i++) begin
      home_hold_line.delete(line_key(demands[i]));
      home_hold_line.delete(line_key(rfos[i]));
    end
    tick(round % 3);

    // Reads in flight at the ports: sent and not acknowledged
    open_reads  = 0;
    open_unique = 0;
    foreach (req_log[i]) begin
      if (req_log[i].cache != 0 || req_log[i].at < since || acked(0, req_log[i].id, req_log[i].at))
        continue;
      if (req_log[i].op == REQ_READ_SHARED) open_reads++;
      if (req_log[i].op == REQ_READ_UNIQUE) open_unique++;
    end
    tb_check(open_reads == MSHR_ENTRIES && open_unique == RESET_UNTRACKED, $sformatf(
             "%s: %0d demand reads and %0d untracked reads in flight, expected %0d and %0d",
             what, open_reads, open_unique, MSHR_ENTRIES, RESET_UNTRACKED));
    tb_info($sformatf("%s: %0d misses and %0d untracked reads in flight", what, open_reads, open_unique));

    @(posedge clk);
    #2 rst_n = 1'b0;
    home_hold_line.delete();
    tick(3);
    @(posedge clk);
    #1 rst_n = 1'b1;
    reset_end = cycle;

    // The first cycle after reset is the next one
    for (int p = 0; p < NUM_LD_PORTS; p++)
      ids.push_back(ld(0, p, demands[(round + p) % MSHR_ENTRIES] | paddr_t'(8 * p), SIZE_D, 1'b0,
                       reset_end + 1));
    store_id = st(0, rfos[round] | 8, rand64(), 8'hff, reset_end + 1);
    apb_done = 1'b0;
    fork
      begin
        @(posedge clk);
        apb_read(0, REG_ID, block_id);
        apb_done = 1'b1;
      end
    join_none
    @(posedge clk);
    @(posedge clk);
    for (int p = 0; p < NUM_LD_PORTS; p++)
      tb_check(ld_req_valid[0][p] === 1'b1 || ld_log.exists(ids[p]) || load_finished(ids[p]),
               $sformatf("%s: load on port %0d not presented in the first cycle", what, p));
    foreach (ids[i]) wait_load(ids[i]);
    wait_store(store_id);
    while (!apb_done) tick();
    tb_check(block_id == BLOCK_ID, $sformatf("%s: ID read %h in the first cycle after reset", what,
                                             block_id));
    foreach (ids[i]) begin
      tb_check(ld_log[ids[i]].accept > reset_end && ld_log[ids[i]].status == STATUS_DONE, $sformatf(
               "%s: first-cycle load on port %0d accepted in %0d (reset ended %0d), answered %s",
               what, i, ld_log[ids[i]].accept, reset_end, ld_log[ids[i]].status.name()));
    end
    tb_check(st_log[store_id].accept > reset_end && st_log[store_id].status == STATUS_DONE,
             $sformatf("%s: first-cycle store accepted in %0d, answered %s", what,
                       st_log[store_id].accept, st_log[store_id].status.name()));
    figure($sformatf("reset_first_load_accept_round_%0d", round),
           real'(ld_log[ids[0]].accept - reset_end), "cycles after reset");
    wait_quiet();

    // Every line of the round reads back the model's value
    foreach (demands[i]) void'(ld(0, i % 3, demands[i] | paddr_t'(8 * (i % 8))));
    foreach (rfos[i]) void'(ld(0, i % 3, rfos[i] | 8));
    wait_quiet();
  end
endtask

// ---------------------------------------------------------------------------
// Lost way: a tag parity error on a dirty line
// ---------------------------------------------------------------------------

// The install of a dirty line takes a single tag flip, so the line becomes a
// lost way. A load and a store of the line are answered ERROR without a read,
// stores to other lines go on, and the home node takes the poisoned data with a
// snoop. An RFO of the line is answered DONE, and new lines fill the set, none
// of them over the lost way, while the line still answers ERROR. After software
// releases the way, a load fills the line from the home node's poisoned copy
// and is answered ERROR, and full stores clean it.
task automatic test_lost_way();
  home_lat_mode = 0;
  for (int round = 0; round < 4; round++) begin
    paddr_t target;
    paddr_t other;
    longint line;
    longint since;
    int set;
    int port;
    int id;
    int way;
    logic [APB_DATA_W-1:0] value;
    string what;
    err_record_t got[$];
    what = $sformatf("lost way round %0d", round);
    fresh_error_case();
    set = urand(64);
    port = round % NUM_LD_PORTS;
    target = make_addr(fresh_tag(), set, 0);
    line = line_key(target);
    other = make_addr(fresh_tag(), (set + 1) % 64, 0);
    warm(0, other, 1'b1);
    wait_quiet();

    arm_injection(INJ_TAG, 0, 1'b0);
    wait_store(st(0, target | 8, rand64()));
    wait_injected(0);
    wait_quiet();
    for (int w = 0; w < WORDS_PER_LINE; w++) refm.mark_poison(line * WORDS_PER_LINE + w);
    refm.error_response(line, 0, cycle);
    since = cycle;

    // Load
    id = ld(0, port, target | 16);
    wait_load(id);
    wait_quiet();
    tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
             "%s: load answered %s, expected ERROR from the lost way", what, ld_log[id].status.name()));
    expect_record(1 << CLASS_TAG_PARITY, 1 << port, -1, set, -1, 1'b0, -1, 1'b0, "the parity error");
    expect_record(1 << CLASS_LOST_WAY, 0, -1, set, -1, 1'b0, -1, 1'b0, "the lost way");
    apb_read(0, ERR_WINDOW_LOST_COUNT, value);
    tb_check(value == 1, $sformatf("%s: LOST_COUNT reads %0d", what, value));

    // Store, full or partial, then a store to another line
    id = st(0, target | 24, rand64(), round % 2 ? 8'hff : 8'h0c);
    wait_store(id);
    tb_check(st_log[id].status == STATUS_ERROR, $sformatf(
             "%s: store answered %s, expected ERROR from the lost way", what, st_log[id].status.name()));
    id = st(0, other | 8, rand64());
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE && st_log[id].attempts == 1, $sformatf(
             "%s: store to another line after the ERROR answered %s after %0d attempts", what,
             st_log[id].status.name(), st_log[id].attempts));
    tb_check(reads_since(0, line, since) == 0, $sformatf(
             "%s: the cache read the line it lost while the home node records it as owner", what));

    // The home node takes the line, then an RFO fills it again and new lines fill the set
    snoop(0, target, SNP_UNIQUE);
    wait_quiet();
    tb_check(snp_log[snp_log.size()-1].has_data, $sformatf("%s: snoop of the lost line returned no data",
                                                          what));
    void'(rfo(0, target));
    wait_quiet();
    for (int i = 0; i < NUM_WAYS + 2; i++) void'(ld(0, i % 3, make_addr(fresh_tag(), set, urand(8))));
    wait_quiet();
    apb_read(0, ERR_WINDOW_LOST_COUNT, value);
    tb_check(value == 1, $sformatf("%s: LOST_COUNT reads %0d after the set was filled", what, value));
    id = ld(0, port, target | 16);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_ERROR, $sformatf(
             "%s: load after the fill answered %s, expected ERROR until the release", what,
             ld_log[id].status.name()));
    wait_quiet();
    for (int i = 0; i < 10; i++)
      expect_record((1 << CLASS_LOST_WAY) | (1 << CLASS_UE_DIRTY) | (1 << CLASS_POISON_OUT), 0, -1,
                    -1, -1, 1'b0, -1, 1'b1, "a later access near the lost way");
    check_error_records(0, what, got);

    // Release the way named in the record
    way = -1;
    foreach (got[g]) if (got[g].cls == CLASS_LOST_WAY && way < 0) way = got[g].way;
    tb_check(way >= 0, $sformatf("%s: no lost-way record names a way", what));
    if (way >= 0) begin
      apb_write(0, ERR_WINDOW_LOST_RELEASE, 32'(set | (way << 8)));
      for (int t = 0; t < 100; t++) begin
        apb_read(0, ERR_WINDOW_LOST_RELEASE, value);
        if (!value[31]) break;
      end
      tb_check(!value[31], $sformatf("%s: LOST_RELEASE still busy", what));
      apb_read(0, ERR_WINDOW_LOST_COUNT, value);
      tb_check(value == 0, $sformatf("%s: LOST_COUNT reads %0d after the release", what, value));
    end
    refm.error_acked(line, 0, cycle);

    // The home copy is poisoned: a fill of the line, then full stores clean it
    since = cycle;
    id = ld(0, port, target | 16);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_ERROR && reads_since(0, line, since) == 1, $sformatf(
             "%s: load after the release answered %s with %0d reads, expected ERROR from a fill", what,
             ld_log[id].status.name(), reads_since(0, line, since)));
    for (int w = 0; w < WORDS_PER_LINE; w++) wait_store(st(0, target | paddr_t'(8 * w), rand64()));
    for (int w = 0; w < WORDS_PER_LINE; w++) ids_check_done(ld(0, w % 3, target | paddr_t'(8 * w)), what);
    wait_quiet();
    for (int i = 0; i < 4; i++)
      expect_record((1 << CLASS_UE_DIRTY) | (1 << CLASS_LOST_WAY), 0, -1, -1, -1, 1'b0, -1, 1'b1,
                    "a store meeting the poisoned line");
    check_error_records(0, {what, ", after the release"}, got);
  end
endtask

task automatic ids_check_done(int id, string what);
  wait_load(id);
  tb_check(ld_log[id].status == STATUS_DONE, $sformatf("%s: load id %0d answered %s after the stores",
                                                       what, id, ld_log[id].status.name()));
endtask

// ---------------------------------------------------------------------------
// A store that meets the install of its own line
// ---------------------------------------------------------------------------

// A load misses on a new line, and a store to the line is swept one cycle at a
// time across the arrival of the load's fill. Whether the store merges into the
// entry, is retried or hits, it is performed once and in order, with one read
// for an E grant and a READ_UNIQUE after the CompAck for an S grant.
task automatic test_store_meets_install();
  int arrival;
  home_lat_mode = 0;
  prefetcher_off();
  calibrate_fill(arrival);
  for (int round = 0; round < 2; round++) begin
    for (int d = arrival - 8; d <= arrival + 12; d++) begin
      paddr_t target;
      longint line;
      longint since;
      longint at;
      int store_id;
      req_rec_t reads[$];
      string what;
      what = $sformatf("store %0d cycles after the load, %s grant", d, round ? "S" : "E");
      target = make_addr(fresh_tag(), urand(64), 0);
      line = line_key(target);
      since = cycle;
      at = cycle + 3;
      home_grant_shared = round;
      void'(ld(0, 0, target, SIZE_D, 1'b0, at));
      store_id = st(0, target | paddr_t'(8 * (d % 8)), rand64(), (d % 2) ? 8'hff : 8'h3c, at + d);
      void'(ld(0, 1, target | paddr_t'(8 * (d % 8)), SIZE_D, 1'b0, at + d + 1));
      void'(ld(0, 2, target | paddr_t'(8 * (d % 8)), SIZE_D, 1'b0, at + d + 3));
      wait_quiet();
      home_grant_shared = 1'b0;
      tb_check(st_log[store_id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                                 st_log[store_id].status.name()));
      reads_of(0, line, since, reads);
      if (round == 0)
        tb_check(reads.size() == 1, $sformatf("%s: %0d reads", what, reads.size()));
      else
        tb_check(reads.size() == 2 && reads[1].op == REQ_READ_UNIQUE &&
                 ack_after(0, line, since) <= reads[1].at, $sformatf(
                 "%s: %0d reads, expected READ_SHARED then READ_UNIQUE after the CompAck", what,
                 reads.size()));
      wait_load(ld(0, 0, target | paddr_t'(8 * (d % 8))));
    end
  end
endtask

// ---------------------------------------------------------------------------
// A store that meets a fill that is not installed
// ---------------------------------------------------------------------------

// Eight store misses into sets full of dirty lines, whose write-backs fill the
// buffer while their WbAcks are held
task automatic fill_writeback_buffer(int first_set, longint since);
  for (int s = 0; s < WB_ENTRIES; s++)
    wait_store(st(0, make_addr(fresh_tag(), first_set + s, urand(8)), rand64()));
  for (int t = 0; t < 400 && count_requests(0, REQ_WRITE_BACK, since) < WB_ENTRIES; t++) tick();
  tb_check(count_requests(0, REQ_WRITE_BACK, since) >= WB_ENTRIES, "the write-back buffer never filled");
endtask

// Every way of the probed sets is dirty and the write-back buffer is full, so a
// load fill into such a set answers its loads without installing, and its
// CompAck comes only after a release pass. Six such misses leave together, so
// their fills sit in the fill buffer at once, and a store to one of them (with
// three more loads merged into its entry) is swept across its fill. The store
// must not join the entry after the fill has passed it: it is performed once,
// by the fill or by its own READ_UNIQUE after the CompAck.
task automatic test_store_meets_uninstalled_fill();
  localparam int PROBE_SETS = 6;
  localparam int PROBE_BASE = 40;
  int arrival;
  int rounds;
  int uninstalled;
  home_lat_mode = 0;
  prefetcher_off();
  calibrate_fill(arrival);

  // Probed sets and write-back sets full of dirty lines
  for (int s = 0; s < WB_ENTRIES + PROBE_SETS; s++) begin
    int set;
    set = (s < WB_ENTRIES) ? s : PROBE_BASE + s - WB_ENTRIES;
    for (int i = 0; i < NUM_WAYS; i++) void'(st(0, make_addr(fresh_tag(), set, urand(8)), rand64()));
  end
  wait_quiet();

  rounds = 0;
  uninstalled = 0;
  for (int probe = 0; probe < PROBE_SETS; probe++) begin
    for (int d = arrival - 2; d <= arrival + 16; d++) begin
      paddr_t lines[$];
      paddr_t target;
      longint since;
      longint at;
      int store_id;
      int word;
      int ids[$];
      req_rec_t reads[$];
      string what;
      what = $sformatf("store %0d cycles after the miss, fill %0d of %0d", d, probe, PROBE_SETS);
      since = cycle;
      home_hold_wback = 1'b1;
      fill_writeback_buffer(0, since);
      for (int i = 0; i < PROBE_SETS; i++) lines.push_back(make_addr(fresh_tag(), PROBE_BASE + i, 0));
      target = lines[probe];
      word = urand(8);
      since = cycle;
      at = cycle + 4;
      foreach (lines[i])
        ids.push_back(ld(0, i % 3, lines[i] | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + i / 3));
      for (int k = 0; k < 3; k++)
        ids.push_back(ld(0, k, target | paddr_t'(8 * ((word + 1 + k) % 8)), SIZE_D, 1'b0, at + 2));
      store_id = st(0, target | paddr_t'(8 * word), rand64(), (d % 2) ? 8'hff : 8'h3c,
                    at + d + 2 * probe);
      tick(d + 80);
      home_hold_wback = 1'b0;
      wait_quiet();
      rounds++;
      foreach (ids[i]) check_done(ids[i], what);
      tb_check(st_log[store_id].status == STATUS_DONE, $sformatf(
               "%s: store answered %s", what, st_log[store_id].status.name()));
      reads_of(0, line_key(target), since, reads);
      tb_check(reads.size() == 1 || (reads.size() == 2 && reads[1].op == REQ_READ_UNIQUE &&
               ack_after(0, line_key(target), since) <= reads[1].at), $sformatf(
               "%s: %0d reads of the line, expected one, or READ_UNIQUE after the first CompAck",
               what, reads.size()));
      if (rel_log[0].exists(line_key(target)) && rel_log[0][line_key(target)] >= since) uninstalled++;
      wait_load(ld(0, 1, target | paddr_t'(8 * word)));
    end
  end
  figure("store_meets_uninstalled_fill_rounds", real'(uninstalled), "rounds with a released fill");
  tb_check(uninstalled >= rounds / 2, $sformatf(
           "the probed fill was released without install in only %0d of %0d rounds", uninstalled,
           rounds));
endtask

// ---------------------------------------------------------------------------
// A store that meets an untracked fill in the first six fill buffer slots
// ---------------------------------------------------------------------------

// RFOs to new lines in different sets go out untracked (watermark 0), with their
// Data responses held at the home node, and are let go together. The fills take
// the lowest free slots in arrival order, so the target, sent after k others,
// fills slot k. The first fills have left before a seventh arrives, so we sweep
// the first six slots. A store to the target is swept across its fill. Whether
// it adopts the read, retries or hits, it is answered DONE, the line is read
// once, and a load of the word returns the stored value without another read.
task automatic test_store_meets_untracked_fill();
  localparam int SLOTS = 6;
  localparam int SWEEP = 24;
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'h0);
  for (int slot = 0; slot < SLOTS; slot++) begin
    for (int d = 0; d < SWEEP; d++) begin
      paddr_t lines[$];
      paddr_t target;
      longint since;
      longint line;
      int store_id;
      int load_id;
      int reads_before;
      int word;
      req_rec_t reads[$];
      string what;
      what = $sformatf("store %0d cycles after the release, fill slot %0d", d, slot);
      since = cycle;
      for (int i = 0; i <= slot; i++) begin
        lines.push_back(make_addr(fresh_tag(), (8 * i + d) % 64, 0));
        home_hold_line[line_key(lines[i])] = 1'b1;
        void'(rfo(0, lines[i], cycle + 2 * i));
      end
      target = lines[slot];
      line = line_key(target);
      wait_reads(0, line, since, 1);
      tick(4);
      word = urand(8);
      home_hold_line.delete();
      store_id = st(0, target | paddr_t'(8 * word), rand64(), (d % 2) ? 8'hff : 8'h3c, cycle + d);
      wait_quiet();
      tb_check(st_log.exists(store_id) && st_log[store_id].status == STATUS_DONE, $sformatf(
               "%s: store answered %s", what,
               st_log.exists(store_id) ? st_log[store_id].status.name() : "nothing"));
      reads_of(0, line, since, reads);
      tb_check(reads.size() == 1 && reads[0].op == REQ_READ_UNIQUE, $sformatf(
               "%s: %0d reads of the line, expected the RFO's READ_UNIQUE only", what, reads.size()));
      reads_before = reads_since(0, line, since);
      load_id = ld(0, d % NUM_LD_PORTS, target | paddr_t'(8 * word));
      wait_load(load_id);
      tb_check(ld_log[load_id].status == STATUS_DONE && reads_since(0, line, since) == reads_before,
               $sformatf("%s: the line was fetched again after its fill", what));
    end
  end
endtask

// ---------------------------------------------------------------------------
// A partial store whose read loses its bank
// ---------------------------------------------------------------------------

// Two stores to lines held in M come on both ports in one cycle and use one
// bank: port 1 is a partial store, whose read of the word meets port 0's partial
// read or full write. Loads of other lines in the bank and a fill stream into
// other sets come around them. A store that loses its bank is answered RETRY,
// and the stores behind it are resent in order with restart. Each round ends
// with a read of every word against the model.
task automatic test_partial_store_bank_loss();
  paddr_t hot[2];
  paddr_t readers[NUM_LD_PORTS];
  int retried;
  home_lat_mode = 0;
  prefetcher_off();
  for (int i = 0; i < 2; i++) begin
    hot[i] = make_addr(fresh_tag(), 1 + i, 0);
    warm(0, hot[i], 1'b1);
  end
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    readers[p] = make_addr(fresh_tag(), 4 + p, 0);
    warm(0, readers[p]);
  end
  wait_quiet();
  retried = 0;
  for (int d = 0; d < 48; d++) begin
    int bank;
    int ids[3];
    longint at;
    bank = d % NUM_BANKS;
    at = cycle + 4;
    if (d >= 16) begin
      for (int i = 0; i < 6; i++)
        void'(ld(0, i % 3, make_addr(fresh_tag(), 8 + (d + i) % 48, 0), SIZE_D, 1'b0, at + i));
    end
    if (d >= 32) begin
      for (int p = 0; p < NUM_LD_PORTS; p++)
        void'(ld(0, p, readers[p] | paddr_t'(8 * bank), SIZE_D, 1'b0, at + 2 + d % 4));
    end
    ids[0] = st(0, hot[0] | paddr_t'(8 * bank), rand64(), (d % 2) ? 8'hff : 8'h81, at + 2);
    ids[1] = st(0, hot[1] | paddr_t'(8 * bank), rand64(), 8'h18, at + 2);
    ids[2] = st(0, hot[0] | paddr_t'(8 * ((bank + 1) % NUM_BANKS)), rand64(), 8'h0f, at + 2);
    wait_quiet();
    foreach (ids[i])
      tb_check(st_log[ids[i]].status == STATUS_DONE, $sformatf("round %0d: store %0d answered %s", d,
                                                               i, st_log[ids[i]].status.name()));
    if (st_log[ids[1]].attempts > 1) begin
      retried++;
      tb_check(st_log[ids[2]].attempts > 1, $sformatf(
               "round %0d: the store behind a retried store was performed on its first pass", d));
    end
    for (int i = 0; i < 2; i++)
      for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, hot[i] | paddr_t'(8 * w)));
    wait_quiet();
  end
  figure("partial_store_bank_loss_rounds", real'(retried), "rounds");
  tb_check(retried > 0, "no partial store on port 1 lost its bank to port 0");
endtask

// ---------------------------------------------------------------------------
// Retry-queue parity
// ---------------------------------------------------------------------------

// Standard mode with every entry held by a demand, so misses wait in the retry
// queue and send nothing. The injection lands on the next push.
//
// Loads: three loads wait, the flip on the second. As entries free one at a
// time, the second is answered ERROR on its own port with no read, the others
// miss and are answered DONE, and one record names its line.
//
// Store: a store miss waits in the queue as the pending store miss, and the
// younger stores behind it, to a line held in M, are answered RETRY. The flip
// ends the pending store miss with ERROR and the store is not performed. The
// cache is still in the retry state, so the oldest younger store resent
// without restart is answered RETRY again. Resent with restart, the younger
// stores are performed in order.
task automatic test_rq_parity_error();
  home_lat_mode = 0;
  for (int round = 0; round < 4; round++) begin
    paddr_t fillers[$];
    paddr_t targets[$];
    paddr_t hot;
    longint since;
    int ids[$];
    int bad;
    string what;
    err_record_t got[$];
    bit store_round;
    store_round = round % 2;
    what = $sformatf("retry-queue parity round %0d (%s)", round, store_round ? "store" : "loads");
    fresh_error_case();
    apb_write(0, REG_MODE, 32'(MODE_STANDARD));
    hot = make_addr(fresh_tag(), urand(64), 0);
    if (store_round) warm(0, hot, 1'b1);
    wait_quiet();
    hold_demands(MSHR_ENTRIES, fillers);
    tick(40);
    since = cycle;

    if (!store_round) begin
      for (int i = 0; i < 3; i++) targets.push_back(make_addr(fresh_tag(), urand(64), 0));
      bad = 1;
      ids.push_back(ld(0, 0, targets[0] | 8));
      tick(20);
      refm.error_response(line_key(targets[bad]), 0, cycle);
      arm_queue_injection(QUEUE_RETRY, 0, 1'b0);
      ids.push_back(ld(0, 1, targets[1] | 16));
      wait_injected(0);
      ids.push_back(ld(0, 2, targets[2] | 24));
      tick(20);
      foreach (ids[i]) tb_check(!ld_log.exists(ids[i]), $sformatf(
                                "%s: load %0d answered while every entry is busy", what, i));
      for (int i = 0; i < 3; i++) begin
        home_hold_line.delete(line_key(fillers[i]));
        tick(30);
      end
      home_hold_line.delete();
      wait_quiet();
      refm.error_acked(line_key(targets[bad]), 0, cycle);
      foreach (ids[i]) begin
        status_e want;
        want = (i == bad) ? STATUS_ERROR : STATUS_DONE;
        tb_check(ld_log.exists(ids[i]) && ld_log[ids[i]].status == want, $sformatf(
                 "%s: load %0d answered %s, expected %s", what, i, ld_log.exists(ids[i]) ?
                 ld_log[ids[i]].status.name() : "nothing", want.name()));
        tb_check(reads_since(0, line_key(targets[i]), since) == (i == bad ? 0 : 1), $sformatf(
                 "%s: load %0d's line has %0d reads", what, i,
                 reads_since(0, line_key(targets[i]), since)));
      end
      expect_record(1 << CLASS_RQ_PARITY, 1 << UNIT_RETRY_QUEUE, line_key(targets[bad]), 0, 0, 1'b0,
                    -1, 1'b0, "the failed retry-queue entry");
    end else begin
      int store_id;
      int younger[$];
      targets.push_back(make_addr(fresh_tag(), urand(64), 0));
      refm.error_response(line_key(targets[0]), 0, cycle);
      arm_queue_injection(QUEUE_RETRY, 0, 1'b0);
      // The younger stores are resent only after the pending store has ended
      st_resend_delay_max = 100000;
      store_id = st(0, targets[0] | paddr_t'(8 * urand(8)), rand64(), (round % 4 == 1) ? 8'hff : 8'h3c);
      for (int i = 0; i < 3; i++) younger.push_back(st(0, hot | paddr_t'(8 * i), rand64(), 8'hff));
      wait_injected(0);
      tick(30);
      tb_check(!st_log.exists(store_id), $sformatf("%s: the store was answered while it waited", what));
      home_hold_line.delete(line_key(fillers[0]));
      wait_store(store_id);

      // The cache stays in the retry state: the oldest resend without restart
      // is answered RETRY, and again with restart it is performed
      st_resend_delay_max = 4;
      st_drop_restart = 1'b1;
      g_cache[0].u_store.resend_at = cycle;
      foreach (younger[i]) wait_store(younger[i]);
      tb_check(st_log[younger[0]].attempts == 3, $sformatf(
               "%s: the oldest younger store took %0d attempts, expected RETRY while the pending store waited, RETRY without restart, DONE with it",
               what, st_log[younger[0]].attempts));
      home_hold_line.delete();
      wait_quiet();
      refm.error_acked(line_key(targets[0]), 0, cycle);
      tb_check(st_log[store_id].status == STATUS_ERROR, $sformatf("%s: the store answered %s", what,
                                                                  st_log[store_id].status.name()));
      tb_check(reads_since(0, line_key(targets[0]), since) == 0, $sformatf(
               "%s: the failed store sent a read", what));
      foreach (younger[i])
        tb_check(st_log[younger[i]].status == STATUS_DONE && st_log[younger[i]].attempts >= 2, $sformatf(
                 "%s: younger store %0d answered %s after %0d attempts, expected DONE on a resend", what,
                 i, st_log[younger[i]].status.name(), st_log[younger[i]].attempts));
      expect_record(1 << CLASS_RQ_PARITY, 1 << UNIT_RETRY_QUEUE, line_key(targets[0]), 0, 0, 1'b0, 0,
                    1'b0, "the failed pending store");
      // The store had no effect
      for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, targets[0] | paddr_t'(8 * w)));
      for (int w = 0; w < 3; w++) void'(ld(0, w % 3, hot | paddr_t'(8 * w)));
      wait_quiet();
    end
    check_error_records(0, what, got);
    foreach (got[g])
      if (got[g].cls == CLASS_RQ_PARITY)
        tb_check(got[g].info < RQ_ENTRIES && got[g].addr[LINE_OFF_W-1:0] == 0, $sformatf(
                 "%s: record %s", what, show_record(got[g])));
    apb_write(0, REG_MODE, 32'(MODE_RECLAIM));
  end
endtask

// ---------------------------------------------------------------------------
// Repair of a set under a fill stream
// ---------------------------------------------------------------------------

// Loads of new lines in one set miss and their Data are held. A clean line of
// the set is then installed with a bad state, and the held Data are let go, so
// fills stream into the set and the first fill pass that meets the bad state
// asks for the repair. The repair invalidates the line, which gives its release.
// Fills to the set may not go ahead of the repair once it is asked for, so it
// waits at most for the pass or line move already holding the set: one M-lane
// pass (S0 to S4) and the eight words of its line move, plus the repair's own
// pass. The delay from the first fill's beat to the release is measured with one
// fill and with the stream, and the stream may add no more than that.
localparam int MAINT_PASS_CYCLES = 5;

task automatic repair_round(int set, int fills, output int delay);
  paddr_t target;
  longint line;
  longint since;
  longint first_beat;
  longint released;
  paddr_t stream[$];
  err_record_t got[$];
  fresh_error_case();
  for (int i = 0; i < fills; i++) begin
    stream.push_back(make_addr(fresh_tag(), set, 0));
    home_hold_line[line_key(stream[i])] = 1'b1;
    void'(ld(0, 1 + i % 2, stream[i] | paddr_t'(8 * urand(8))));
  end
  tick(20);
  target = make_addr(fresh_tag(), set, 0);
  line = line_key(target);
  arm_injection(INJ_STATE, 0, 1'b0);
  wait_load(ld(0, 0, target | 8));
  wait_injected(0);
  tick(10);
  since = cycle;
  home_hold_line.delete();
  wait_quiet();
  first_beat = -1;
  foreach (ack_log[i]) begin
    foreach (stream[k]) begin
      if (ack_log[i].line == line_key(stream[k]) && ack_log[i].beat0 >= since &&
          (first_beat < 0 || ack_log[i].beat0 < first_beat))
        first_beat = ack_log[i].beat0;
    end
  end
  released = last_release(0, line, since);
  tb_check(first_beat >= 0 && released >= first_beat, $sformatf(
           "repair with %0d fills: first beat %0d, release of the bad line %0d", fills, first_beat,
           released));
  delay = (first_beat >= 0 && released >= 0) ? int'(released - first_beat) : 1 << 20;
  expect_record(1 << CLASS_STATE_PARITY, 0, -1, set, -1, 1'b0, -1, 1'b0, "the bad state");
  check_error_records(0, $sformatf("repair with %0d fills", fills), got);
endtask

task automatic test_repair_under_fill_stream();
  int alone;
  int worst;
  home_lat_mode = 0;
  worst = 0;
  for (int round = 0; round < 6; round++) begin
    int set;
    int delay;
    set = urand(64);
    repair_round(set, 1, alone);
    repair_round(set, MSHR_ENTRIES - 1, delay);
    if (delay - alone > worst) worst = delay - alone;
    tb_check(delay <= alone + 2 * MAINT_PASS_CYCLES + WORDS_PER_LINE, $sformatf(
             "set %0d: the repair came %0d cycles after the first fill's beat under a stream, %0d alone",
             set, delay, alone));
  end
  figure("repair_delay_under_fill_stream", real'(worst), "cycles over a single fill");
endtask

// ---------------------------------------------------------------------------
// An MSHR entry that fails parity and is freed and used again
// ---------------------------------------------------------------------------

// In standard mode every entry holds a load miss with its Data held, and a
// load to a new line waits in the retry queue for an entry. The injection is
// armed at a swept offset from the release of the first miss's Data, so the
// flip lands on that entry before its Data, or, once they arrive, on the next
// entry or on the entry after the waiting load has taken it. Whichever entry
// fails, its loads alone are answered ERROR, and the one MSHR record names the
// line whose loads those were, never the line of a load that took the entry
// after it.
task automatic test_mshr_parity_reuse();
  home_lat_mode = 0;
  for (int round = 0; round < 28; round++) begin
    paddr_t fillers[$];
    paddr_t waiting;
    longint released;
    longint since;
    int gap;
    int waiting_id;
    int failed;
    longint failed_line;
    string what;
    err_record_t got[$];
    gap = round - 6;
    what = $sformatf("MSHR parity round %0d, armed %0d cycles after the release", round, gap);
    fresh_error_case();
    apb_write(0, REG_MODE, 32'(MODE_STANDARD));
    hold_demands(MSHR_ENTRIES, fillers);
    tick(40);
    waiting = make_addr(fresh_tag(), urand(64), 0);
    waiting_id = ld(0, 0, waiting | 8);
    tick(20);
    foreach (fillers[i]) refm.error_response(line_key(fillers[i]), 0, cycle);
    refm.error_response(line_key(waiting), 0, cycle);
    since = cycle;
    released = cycle + 8;
    if (gap < 0) begin
      while (cycle < released + gap) tick();
      arm_queue_injection(QUEUE_MSHR, 0, 1'b0);
      while (cycle < released) tick();
      home_hold_line.delete(line_key(fillers[0]));
    end else begin
      while (cycle < released) tick();
      home_hold_line.delete(line_key(fillers[0]));
      tick(gap);
      arm_queue_injection(QUEUE_MSHR, 0, 1'b0);
    end
    wait_injected(0);
    tick(20);
    home_hold_line.delete();
    wait_quiet();
    foreach (fillers[i]) refm.error_acked(line_key(fillers[i]), 0, cycle);
    refm.error_acked(line_key(waiting), 0, cycle);

    // The injection takes only an entry whose Data has not begun to arrive, so
    // the loads of exactly one line are answered ERROR, and the record names it
    failed = 0;
    failed_line = -1;
    foreach (ld_log[i]) begin
      if (ld_log[i].accept < since - 80 || ld_log[i].status != STATUS_ERROR) continue;
      if (line_key(ld_log[i].paddr) != failed_line) failed++;
      failed_line = line_key(ld_log[i].paddr);
    end
    tb_check(failed == 1, $sformatf("%s: loads of %0d lines answered ERROR, expected one line", what,
                                    failed));
    tb_check(ld_log.exists(waiting_id), $sformatf("%s: the waiting load was never answered", what));
    expect_record(1 << CLASS_MSHR_PARITY, 1 << UNIT_MSHR, failed_line, 0, 0, 1'b0, -1, 1'b0,
                  $sformatf("the failed entry, with the line %h of its loads answered ERROR",
                            failed_line));
    check_error_records(0, what, got);
    foreach (got[g]) begin
      bit known;
      if (got[g].cls != CLASS_MSHR_PARITY) continue;
      known = longint'(got[g].addr[PA_W-1:LINE_OFF_W]) == line_key(waiting);
      foreach (fillers[i]) if (longint'(got[g].addr[PA_W-1:LINE_OFF_W]) == line_key(fillers[i])) known = 1'b1;
      tb_check(known && got[g].info < MSHR_ENTRIES, $sformatf(
               "%s: record %s names no line of an entry", what, show_record(got[g])));
    end
    apb_write(0, REG_MODE, 32'(MODE_RECLAIM));
  end
  // Every entry holds a sent RFO, and a demand to a new line reclaims the lowest
  // entry at a swept offset from the injection, so the flip may land on the
  // entry just before the demand is written into it. If the record names the
  // demand's line, the demand is answered ERROR, and otherwise DONE.
  for (int round = 0; round < 14; round++) begin
    paddr_t rfo_lines[$];
    paddr_t demand;
    longint mark;
    int gap;
    int id;
    int reclaims;
    bit named;
    string what;
    err_record_t got[$];
    gap = round - 7;
    what = $sformatf("MSHR parity under a reclaim, demand %0d cycles after the injection", gap);
    fresh_error_case();
    apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
    hold_rfos(MSHR_ENTRIES, rfo_lines);
    tick(2 * MSHR_ENTRIES + 20);
    demand = make_addr(fresh_tag(), urand(64), 0);
    refm.error_response(line_key(demand), 0, cycle);
    mark = cycle + 12;
    id = ld(0, 0, demand | 8, SIZE_D, 1'b0, mark + gap);
    while (cycle < mark - 3) tick();
    arm_queue_injection(QUEUE_MSHR, 0, 1'b0);
    wait_injected(0);
    tick(30);
    home_hold_line.delete();
    wait_quiet();
    refm.error_acked(line_key(demand), 0, cycle);
    read_counter(0, CNT_RECLAIM, reclaims);
    tb_check(reclaims == 1, $sformatf("%s: %0d reclaims", what, reclaims));
    expect_record(1 << CLASS_MSHR_PARITY, 1 << UNIT_MSHR, -1, 0, 0, 1'b0, -1, 1'b0, "the failed entry");
    check_error_records(0, what, got);
    named = 1'b0;
    foreach (got[g]) begin
      bit known;
      if (got[g].cls != CLASS_MSHR_PARITY) continue;
      named = longint'(got[g].addr[PA_W-1:LINE_OFF_W]) == line_key(demand);
      known = named;
      foreach (rfo_lines[i]) if (longint'(got[g].addr[PA_W-1:LINE_OFF_W]) == line_key(rfo_lines[i])) known = 1'b1;
      tb_check(known, $sformatf("%s: record %s names no line of an entry", what, show_record(got[g])));
    end
    tb_check(ld_log.exists(id) && ld_log[id].status == (named ? STATUS_ERROR : STATUS_DONE), $sformatf(
             "%s: the demand answered %s, and the record %s its line", what,
             ld_log.exists(id) ? ld_log[id].status.name() : "nothing", named ? "names" : "does not name"));
  end
endtask

`include "untracked_tests.svh"

// Dispatch
`MDL_TEST("untracked_fill_after_alloc", test_untracked_fill_after_alloc())
`MDL_TEST("snoop_after_reclaim", test_snoop_after_reclaim())
`MDL_TEST("dirty_victim_uncorrectable", test_dirty_victim_uncorrectable())
`MDL_TEST("reset_with_misses_in_flight", test_reset_with_misses_in_flight())
`MDL_TEST("lost_way", test_lost_way())
`MDL_TEST("store_meets_install", test_store_meets_install())
`MDL_TEST("partial_store_bank_loss", test_partial_store_bank_loss())
`MDL_TEST("store_meets_uninstalled_fill", test_store_meets_uninstalled_fill())
`MDL_TEST("store_meets_untracked_fill", test_store_meets_untracked_fill())
`MDL_TEST("rq_parity_error", test_rq_parity_error())
`MDL_TEST("repair_under_fill_stream", test_repair_under_fill_stream())
`MDL_TEST("mshr_parity_reuse", test_mshr_parity_reuse())
