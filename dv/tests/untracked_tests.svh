// Untracked reads: the ID limits and an untracked fill that cannot be installed

// RFOs to new lines, one every few cycles so that none meets a full miss port or
// one-shot queue, with every Data response held at the home node. With watermark W
// the first W take entries and the rest go untracked while both ID limits hold:
// 56 - MSHR_ENTRIES IDs in all, and 32 untracked. Demands to new lines then take the
// free entries and reclaim every RFO entry, which moves the untracked count past 32
// without a check, and every demand still sends its read at once.
task automatic test_id_limits();
  paddr_t rfo_lines[$];
  paddr_t demand_lines[$];
  logic [APB_DATA_W-1:0] value;
  int watermark;
  int expected;
  int rfo_count;
  int rfo_reads;
  int untracked_before;
  int untracked_after;
  int drops_before;
  int drops_after;
  int reclaims_before;
  int reclaims_after;
  longint since;
  home_lat_mode = 0;
  prefetcher_off();
  if ($value$plusargs("WATERMARK=%d", watermark)) apb_write(0, REG_WATERMARK, 32'(watermark));
  apb_read(0, REG_WATERMARK, value);
  watermark = int'(value);
  expected = watermark + UNTRACKED_MAX;
  if (expected > WB_ID_BASE - MSHR_ENTRIES) expected = WB_ID_BASE - MSHR_ENTRIES;
  rfo_count = expected + 6;
  tb_info($sformatf("watermark %0d, %0d RFOs, %0d reads expected", watermark, rfo_count, expected));

  // RFOs up to the limits, and a few past them that must be dropped
  read_counter(0, CNT_UNTRACKED, untracked_before);
  read_counter(0, CNT_PF_DROP, drops_before);
  since = cycle;
  for (int i = 0; i < rfo_count; i++) begin
    rfo_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
    home_hold_line[line_key(rfo_lines[i])] = 1'b1;
    void'(rfo(0, rfo_lines[i], cycle + 4 * i));
  end
  tick(4 * rfo_count + 40);
  rfo_reads = 0;
  foreach (rfo_lines[i]) rfo_reads += requests_for(0, rfo_lines[i], since);
  read_counter(0, CNT_UNTRACKED, untracked_after);
  read_counter(0, CNT_PF_DROP, drops_after);
  tb_check(rfo_reads == expected, $sformatf("%0d RFO reads with watermark %0d, %0d expected",
                                            rfo_reads, watermark, expected));
  tb_check(untracked_after - untracked_before == expected - watermark, $sformatf(
           "CNT_UNTRACKED rose by %0d, %0d untracked reads expected",
           untracked_after - untracked_before, expected - watermark));
  tb_check(drops_after - drops_before == rfo_count - expected, $sformatf(
           "CNT_PF_DROP rose by %0d for %0d RFOs past the limits", drops_after - drops_before,
           rfo_count - expected));

  // One demand per entry: the free ones first, then a reclaim of each RFO entry
  read_counter(0, CNT_RECLAIM, reclaims_before);
  since = cycle;
  for (int i = 0; i < MSHR_ENTRIES; i++) begin
    demand_lines.push_back(make_addr(fresh_tag(), (i + 32) % 64, 0));
    void'(ld(0, i % 3, demand_lines[i]));
  end
  tick(100);
  foreach (demand_lines[i]) begin
    tb_check(requests_for(0, demand_lines[i], since) == 1, $sformatf(
             "demand %0d sent %0d reads with the ID limits reached", i,
             requests_for(0, demand_lines[i], since)));
  end
  read_counter(0, CNT_RECLAIM, reclaims_after);
  tb_check(reclaims_after - reclaims_before == watermark, $sformatf(
           "%0d reclaims for %0d demands with %0d RFO entries", reclaims_after - reclaims_before,
           MSHR_ENTRIES, watermark));

  home_hold_line.delete();
  wait_quiet();

  // Every line is usable afterwards: each RFO line once more, by a load
  foreach (rfo_lines[i]) void'(ld(0, i % 3, rfo_lines[i] | 8));
  wait_quiet();
endtask

// Nine sets are filled with dirty lines and eight of them push a write-back whose
// WbAck is held, so the write-back buffer is full. An RFO to a new line of the
// ninth set goes untracked (watermark 0), and its fill finds only dirty victims and
// no write-back slot. It is dropped: acknowledged, never installed and never
// released. A store to the line afterwards misses and asks again.
task automatic test_untracked_fill_drop();
  paddr_t target;
  int target_set;
  int id;
  longint since;
  longint ack_at;
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'h0);
  for (int round = 0; round < 4; round++) begin
    home_hold_wback = 1'b1;
    target_set = (WB_ENTRIES + 1) * round + WB_ENTRIES;
    for (int s = 0; s <= WB_ENTRIES; s++) begin
      int set;
      set = (WB_ENTRIES + 1) * round + s;
      for (int i = 0; i < NUM_WAYS; i++) void'(st(0, make_addr(fresh_tag(), set, urand(8)), rand64()));
    end
    wait_quiet();
    since = cycle;
    for (int s = 0; s < WB_ENTRIES; s++)
      void'(ld(0, s % 3, make_addr(fresh_tag(), (WB_ENTRIES + 1) * round + s, 0)));
    for (int t = 0; t < 2000; t++) begin
      if (count_requests(0, REQ_WRITE_BACK, since) >= WB_ENTRIES && ld_outstanding[0] == 0) break;
      tick();
    end
    tb_check(count_requests(0, REQ_WRITE_BACK, since) >= WB_ENTRIES,
             $sformatf("round %0d: the write-back buffer never filled", round));

    // The untracked read and its fill
    target = make_addr(fresh_tag(), target_set, 0);
    since = cycle;
    void'(rfo(0, target));
    for (int t = 0; t < 400 && ack_after(0, line_key(target), since) < 0; t++) tick();
    ack_at = ack_after(0, line_key(target), since);
    tb_check(ack_at >= 0, $sformatf("round %0d: no CompAck for the untracked fill", round));
    tb_check(reads_since(0, line_key(target), since) == 1,
             $sformatf("round %0d: the RFO sent %0d reads", round,
                       reads_since(0, line_key(target), since)));
    tick(20);
    tb_check(last_release(0, line_key(target), since) < 0,
             $sformatf("round %0d: the dropped fill gave a release", round));

    // Not installed: a store misses, waits for a write-back slot and sends its own read
    since = cycle;
    id = st(0, target | paddr_t'(8 * urand(8)), rand64());
    tick(50);
    home_hold_wback = 1'b0;
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE,
             $sformatf("round %0d: store answered %s", round, st_log[id].status.name()));
    tb_check(reads_since(0, line_key(target), since) == 1,
             $sformatf("round %0d: the store sent %0d reads, the fill was installed", round,
                       reads_since(0, line_key(target), since)));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
    wait_quiet();
  end
endtask

// Dispatch
`MDL_TEST("id_limits", test_id_limits())
`MDL_TEST("untracked_fill_drop", test_untracked_fill_drop())
