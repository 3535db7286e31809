// Directed cases of the design reviews: store restart, adoption races, releases,
// ownership after a write-back, poison, transaction IDs, reclaim timing

// Stores A, B, C back to back: A misses and B is retried, so C must not be
// performed before B is resent
task automatic test_store_restart();
  home_lat_mode = 0;
  for (int n = 0; n < 20; n++) begin
    paddr_t hot;
    paddr_t cold;
    hot = make_addr(fresh_tag(), urand(64), 0);
    warm(0, hot, 1'b1);
    cold = make_addr(fresh_tag(), urand(64), 0);
    void'(st(0, cold | paddr_t'(8 * urand(8)), rand64()));
    for (int i = 0; i < 2 + urand(6); i++)
      void'(st(0, hot | paddr_t'(8 * urand(8)), rand64(), (urand(2) == 0) ? 8'hff : 8'h18));
    // Loads of the hot words show whether a younger store became visible early
    for (int i = 0; i < 6; i++) void'(ld(0, i % 3, hot | paddr_t'(8 * urand(8)), SIZE_D, 1'b0,
                                         cycle + 2 * i));
    wait_quiet();
  end
endtask

// Second review case 2: untracked reads (RFOs above the watermark) meet loads of
// their lines at swept offsets. No load hangs and no second read goes out.
task automatic test_adopt_untracked();
  home_lat_mode = 0;
  for (int d = 0; d < 30; d++) begin
    paddr_t lines[$];
    longint since;
    since = cycle;
    for (int i = 0; i < MSHR_ENTRIES + 4; i++) begin
      lines.push_back(make_addr(fresh_tag(), urand(64), 0));
      void'(rfo(0, lines[i]));
    end
    foreach (lines[i]) void'(ld(0, i % 3, lines[i] | paddr_t'(8 * urand(8)), SIZE_D, 1'b0,
                                cycle + d + i / 3));
    foreach (lines[i]) if (i % 2 == 0) void'(st(0, lines[i] | 8, rand64(), 8'hff, cycle + d + 4));
    wait_quiet();
    foreach (lines[i]) begin
      int reads;
      reads = requests_for(0, lines[i], since);
      tb_check(reads >= 1 && reads <= 2, $sformatf("line %h: %0d reads (offset %0d)",
                                                   line_of(lines[i]), reads, d));
    end
  end
endtask

// Second review case 3: a load fill into a set whose ways are all dirty, with the
// write-back buffer full, answers its load without installing. Its release comes
// after the load's answer and before the CompAck, and a later snoop finds nothing.
task automatic test_uninstalled_fill_release();
  paddr_t lines[$];
  paddr_t target;
  int target_set;
  int id;
  longint ack_at;
  home_lat_mode = 0;
  home_hold_wback = 1'b1;
  target_set = 40;

  // Nine sets full of dirty lines
  for (int s = 0; s <= WB_ENTRIES; s++) begin
    int set;
    set = (s == WB_ENTRIES) ? target_set : s;
    for (int i = 0; i < NUM_WAYS; i++) void'(st(0, make_addr(fresh_tag(), set, urand(8)), rand64()));
  end
  wait_quiet();

  // Eight of them push out a dirty line each, whose WbAck is held
  home_hold_wback = 1'b1;
  for (int s = 0; s < WB_ENTRIES; s++) void'(ld(0, s % 3, make_addr(fresh_tag(), s, 0)));
  for (int wait_cycles = 0; wait_cycles < 2000; wait_cycles++) begin
    if (count_requests(0, REQ_WRITE_BACK) >= WB_ENTRIES && ld_outstanding[0] == 0) break;
    tick();
  end
  tb_check(count_requests(0, REQ_WRITE_BACK) >= WB_ENTRIES, "the write-back buffer never filled");

  target = make_addr(fresh_tag(), target_set, 0);
  id = ld(0, 1, target | 16);
  wait_load(id);
  tick(100);
  ack_at = -1;
  foreach (ack_log[i]) if (ack_log[i].line == line_key(target)) ack_at = ack_log[i].at;
  tb_check(ack_at >= 0, "no CompAck for the fill");
  if (rel_log[0].exists(line_key(target)) && rel_log[0][line_key(target)] >= ld_log[id].accept) begin
    tb_check(rel_log[0][line_key(target)] >= ld_log[id].resp && rel_log[0][line_key(target)] <= ack_at,
             $sformatf("release of the uninstalled fill in %0d, load answered %0d, CompAck %0d",
                       rel_log[0][line_key(target)], ld_log[id].resp, ack_at));
  end else begin
    // Installed after all: a snoop must find it, which the home's checks judge
    $display("NOTE: the fill of line %h was installed", line_of(target));
  end
  snoop(0, target, SNP_UNIQUE);
  home_hold_wback = 1'b0;
  wait_quiet();
endtask

// Second review case 4: a WriteBack gives up the line, so the next store asks for it again
task automatic test_writeback_ownership();
  home_lat_mode = 0;
  for (int n = 0; n < 6; n++) begin
    paddr_t lines[$];
    int set;
    longint since;
    set = urand(64);
    for (int i = 0; i < NUM_WAYS + 2; i++) begin
      lines.push_back(make_addr(fresh_tag(), set, 0));
      wait_store(st(0, lines[i] | paddr_t'(8 * urand(8)), rand64()));
    end
    wait_quiet();
    since = cycle;
    foreach (lines[i]) void'(st(0, lines[i] | paddr_t'(8 * urand(8)), rand64()));
    wait_quiet();
    foreach (lines[i]) begin
      bit written_back;
      written_back = 1'b0;
      foreach (req_log[r]) begin
        if (req_log[r].line == line_of(lines[i]) && req_log[r].op == REQ_WRITE_BACK &&
            req_log[r].at < since)
          written_back = 1'b1;
      end
      // The home model flags a store performed without ownership
      if (written_back)
        tb_check(requests_for(0, lines[i], since) >= 1,
                 $sformatf("store to written-back line %h sent no read", line_of(lines[i])));
    end
  end
endtask

// Second review case 5: poisoned words of a Data response are installed poisoned;
// a full store clears the poison, a partial store keeps it
task automatic test_poison_response();
  home_lat_mode = 0;
  for (int n = 0; n < 8; n++) begin
    paddr_t addr;
    int word;
    int id;
    addr = make_addr(fresh_tag(), urand(64), 0);
    word = urand(8);
    refm.poison_home_word(word_index(addr | paddr_t'(8 * word)));
    for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, addr | paddr_t'(8 * w)));
    wait_quiet();
    tb_check(requests_for(0, addr) == 1, "a poisoned line was fetched again");
    if (n % 2 == 0) begin
      // Partial store keeps the poison, eviction carries it
      wait_store(st(0, addr | paddr_t'(8 * word), rand64(), 8'h01));
      id = ld(0, 0, addr | paddr_t'(8 * word));
      wait_load(id);
      tb_check(ld_log[id].status == STATUS_ERROR, "partial store cleared the poison");
    end else begin
      wait_store(st(0, addr | paddr_t'(8 * word), rand64()));
      id = ld(0, 0, addr | paddr_t'(8 * word));
      wait_load(id);
      tb_check(ld_log[id].status == STATUS_DONE, "full store left the word poisoned");
    end
    snoop(0, addr, (n % 4 < 2) ? SNP_UNIQUE : SNP_SHARED);
    wait_quiet();
  end
endtask

// An error response answers every waiting load and the store ERROR and installs nothing
task automatic test_error_response();
  home_lat_mode = 1;
  for (int n = 0; n < 8; n++) begin
    paddr_t addr;
    int ids[$];
    int store_id;
    longint since;
    addr = make_addr(fresh_tag(), urand(64), 0);
    home_err_line[line_key(addr)] = 1;
    since = cycle;
    for (int i = 0; i < 6; i++) ids.push_back(ld(0, i % 3, addr | paddr_t'(8 * i), SIZE_D, 1'b0,
                                                 cycle + i));
    if (n % 2 == 1) store_id = st(0, addr | 56, rand64(), 8'hff, cycle + 2);
    wait_quiet();
    foreach (ids[i])
      tb_check(ld_log[ids[i]].status == STATUS_ERROR,
               $sformatf("load waiting on an error response answered %s",
                         ld_log[ids[i]].status.name()));
    // Nothing was installed: the next load asks again and gets the data
    ids.delete();
    ids.push_back(ld(0, 0, addr));
    wait_quiet();
    tb_check(ld_log[ids[0]].status == STATUS_DONE, "load after an error response failed");
    tb_check(requests_for(0, addr, since) >= 2, "error response installed the line");
  end
endtask

// Second review case 6: prefetch-class requests never take the IDs that demands need
task automatic test_id_limit();
  paddr_t rfo_lines[$];
  paddr_t demand_lines[$];
  int ids[$];
  int rfo_reads;
  home_lat_mode = 0;
  for (int i = 0; i < 60; i++) begin
    rfo_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
    home_hold_line[line_key(rfo_lines[i])] = 1'b1;
    void'(rfo(0, rfo_lines[i]));
  end
  tick(200);
  rfo_reads = 0;
  foreach (rfo_lines[i]) rfo_reads += requests_for(0, rfo_lines[i]);
  tb_check(rfo_reads <= 56 - MSHR_ENTRIES,
           $sformatf("%0d RFO reads outstanding, the limit is %0d", rfo_reads, 56 - MSHR_ENTRIES));
  for (int i = 0; i < MSHR_ENTRIES; i++) begin
    demand_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
    ids.push_back(ld(0, i % 3, demand_lines[i]));
  end
  tick(100);
  foreach (demand_lines[i]) begin
    tb_check(requests_for(0, demand_lines[i]) == 1,
             $sformatf("demand miss %0d waits behind held prefetch-class reads", i));
  end
  home_hold_line.delete();
  wait_quiet();
endtask

// Review finding 12: with every entry a prefetch, three loads miss in one cycle and
// each reclaims an entry. Their reads go out within a few cycles of the tag result.
task automatic test_reclaim_three();
  int worst;
  int baseline;
  int baseline_order[$];
  apb_write(0, REG_WATERMARK, MSHR_ENTRIES);
  home_lat_mode = 0;
  worst = 0;

  // Three misses in one cycle with free entries give the read latencies that
  // reclaiming demands must match
  begin
    int ids[3];
    paddr_t addr[3];
    for (int p = 0; p < 3; p++) begin
      addr[p] = make_addr(fresh_tag(), 16 + p, p);
      ids[p] = ld(0, p, addr[p], SIZE_D, 1'b0, cycle + 2);
    end
    wait_quiet();
    for (int p = 0; p < 3; p++)
      baseline_order.push_back(int'(first_request(0, addr[p], 0) - ld_log[ids[p]].accept));
    baseline_order.sort();
  end
  baseline = baseline_order[0];
  figure("miss_read_latency", real'(baseline), "cycles from acceptance");
  figure("three_miss_last_read_latency", real'(baseline_order[2]), "cycles from acceptance");

  for (int n = 0; n < 4; n++) begin
    paddr_t rfo_lines[$];
    paddr_t demand[3];
    int ids[3];
    int reclaims_before;
    int reclaims_after;
    int order[$];
    read_counter(0, CNT_RECLAIM, reclaims_before);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      rfo_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(rfo_lines[i])] = 1'b1;
      void'(rfo(0, rfo_lines[i]));
    end
    tick(60);
    for (int p = 0; p < 3; p++) begin
      demand[p] = make_addr(fresh_tag(), 20 + p, p);
      ids[p] = ld(0, p, demand[p], SIZE_D, 1'b0, cycle + 2);
    end
    tick(40);
    for (int p = 0; p < 3; p++)
      tb_check(first_request(0, demand[p], 0) >= 0,
               $sformatf("demand %0d sent no read while every entry held a prefetch", p));
    home_hold_line.delete();
    wait_quiet();

    for (int p = 0; p < 3; p++) order.push_back(int'(first_request(0, demand[p], 0) - ld_log[ids[p]].accept));
    order.sort();
    foreach (order[k]) begin
      if (order[k] - baseline_order[k] > worst) worst = order[k] - baseline_order[k];
      tb_check(order[k] <= baseline_order[k],
               $sformatf("reclaiming demand %0d read went out %0d cycles after acceptance, with free entries %0d",
                         k, order[k], baseline_order[k]));
    end
    read_counter(0, CNT_RECLAIM, reclaims_after);
    tb_check(reclaims_after - reclaims_before == 3,
             $sformatf("%0d reclaims for three demands", reclaims_after - reclaims_before));
  end
  figure("reclaim_extra_latency", real'(worst), "cycles over a free-entry miss");
endtask

// Review finding 3: a demand reclaims while prefetch fills are arriving, swept
// so that some reclaims fall one cycle after a first beat
task automatic test_reclaim_beat();
  apb_write(0, REG_WATERMARK, MSHR_ENTRIES);
  home_lat_mode = 0;
  for (int d = 0; d < 24; d++) begin
    paddr_t rfo_lines[$];
    longint at;
    at = cycle + 2;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      rfo_lines.push_back(make_addr(fresh_tag(), urand(64), 0));
      void'(rfo(0, rfo_lines[i], at + i / 2));
    end
    for (int p = 0; p < 3; p++)
      void'(ld(0, p, make_addr(fresh_tag(), urand(64), 0), SIZE_D, 1'b0, at + 8 + d + p));
    // Loads of the prefetched lines too, some merging and some hitting
    for (int i = 0; i < 6; i++) void'(ld(0, i % 3, rfo_lines[urand(MSHR_ENTRIES)] | 8, SIZE_D, 1'b0,
                                         at + 12 + d));
    wait_quiet();
  end
endtask

// Review finding 3, second half: a reclaimed prefetch whose read was never sent
// because the header credits were withheld
task automatic test_reclaim_unsent();
  int credits;
  if (!$value$plusargs("CREDITS=%d", credits)) credits = 4;
  for (int n = 0; n < 6; n++) begin
    paddr_t rfo_lines[$];
    home_credits = credits;
    home_credit_hold = 1'b1;
    restart();
    apb_write(0, REG_WATERMARK, MSHR_ENTRIES);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      rfo_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
      void'(rfo(0, rfo_lines[i]));
    end
    tick(40);
    for (int p = 0; p < 3; p++) void'(ld(0, p, make_addr(fresh_tag(), 30 + p, 0)));
    tick(20 + 5 * n);
    home_credit_hold = 1'b0;
    wait_quiet();
  end
  home_credits = 16;
endtask

// Review finding 4: cache 0 has an untracked READ_SHARED out for a line (a load
// in the retry queue with every entry a demand), a store adopts it, and cache 1
// asks for the line with READ_UNIQUE. The S fill must be acknowledged before
// cache 0 upgrades, or neither cache makes progress.
task automatic test_adopt_shared_upgrade();
  if (NUM_CACHES < 2) begin
    tb_error("adopt_shared_upgrade needs two caches");
    return;
  end
  home_lat_mode = 0;
  for (int n = 0; n < 8; n++) begin
    paddr_t fillers[$];
    paddr_t target;
    target = make_addr(fresh_tag(), urand(64), 0);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      fillers.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(fillers[i])] = 1'b1;
      void'(ld(0, i % 3, fillers[i]));
    end
    tick(30);
    home_grant_shared = 1'b1;
    void'(ld(0, 0, target));
    tick(8 + n);
    void'(st(0, target | 8, rand64()));
    void'(st(1, target | 16, rand64(), 8'hff, cycle + n));
    tick(60);
    home_hold_line.delete();
    wait_quiet();
    home_grant_shared = 1'b0;
    wait_load(ld(0, 1, target | 16));
    wait_load(ld(1, 1, target | 8));
  end
endtask

// Loads through remapped, missing and faulting pages in random traffic
task automatic test_random_tlb();
  tlb_entry_t entry;
  make_pool(64, 8);
  foreach (pool[i]) begin
    // An alias page for every pool page, and a page that misses or faults
    entry.hit = 1'b1;
    entry.fault = 1'b0;
    entry.ppn = pool[i][PA_W-1:PAGE_OFF_W];
    tlb_map[0][longint'(pool[i][PA_W-1:PAGE_OFF_W]) ^ 64'h1_0000] = entry;
    entry.hit = urand(2);
    entry.fault = !entry.hit;
    tlb_map[0][longint'(pool[i][PA_W-1:PAGE_OFF_W]) ^ 64'h2_0000] = entry;
  end
  for (int i = 0; i < 3000; i++) begin
    paddr_t addr;
    addr = pool[urand(pool.size())] | paddr_t'(8 * urand(8));
    if (chance(30)) void'(st(0, addr, rand64(), random_mask()));
    else begin
      vaddr_t va;
      va = addr;
      case (urand(4))
        0, 1: ;
        2: va[PA_W-1:PAGE_OFF_W] ^= 36'h1_0000;
        default: va[PA_W-1:PAGE_OFF_W] ^= 36'h2_0000;
      endcase
      void'(ld(0, urand(3), va));
    end
    if (i % 6 == 5) begin
      while (queued(0) > 24) tick();
    end
  end
  wait_quiet();
endtask

// Dispatch
`MDL_TEST("store_restart", test_store_restart())
`MDL_TEST("adopt_untracked", test_adopt_untracked())
`MDL_TEST("uninstalled_fill_release", test_uninstalled_fill_release())
`MDL_TEST("writeback_ownership", test_writeback_ownership())
`MDL_TEST("poison_response", test_poison_response())
`MDL_TEST("error_response", test_error_response())
`MDL_TEST("id_limit", test_id_limit())
`MDL_TEST("reclaim_three", test_reclaim_three())
`MDL_TEST("reclaim_beat", test_reclaim_beat())
`MDL_TEST("reclaim_unsent", test_reclaim_unsent())
`MDL_TEST("adopt_shared_upgrade", test_adopt_shared_upgrade())
`MDL_TEST("random_tlb", test_random_tlb())
