// Hit path: latency, bandwidth, bank conflicts, stores, forwarding, correctable errors

// Lines warmed by a test, one per set so that nothing is evicted
paddr_t warm_lines[$];

task automatic warm_set_of_lines(int count, bit dirty, int first_set = 0);
  warm_lines.delete();
  for (int i = 0; i < count; i++) begin
    paddr_t addr;
    addr = make_addr(fresh_tag(), (first_set + i) % 64, 0);
    warm_lines.push_back(addr);
    warm(0, addr, dirty);
  end
  wait_quiet();
endtask

// Every port, every bank, one load at a time: each hit answered in t+5
task automatic test_hit_latency();
  int ids[$];
  int worst;
  warm_set_of_lines(8, 1'b0);
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    foreach (warm_lines[l]) begin
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        int id;
        id = ld(0, p, warm_lines[l] | paddr_t'(8 * w), SIZE_D);
        wait_load(id);
        ids.push_back(id);
      end
    end
  end

  // Sizes and sign extension at every offset
  foreach (warm_lines[l]) begin
    for (int o = 0; o < 8; o++) begin
      for (int s = 0; s < 4; s++) begin
        int id;
        if (o % (1 << s) != 0) continue;
        id = ld(0, (o + s) % NUM_LD_PORTS, warm_lines[l] | paddr_t'(8 * (o % 8) + o), size_e'(s),
                o[0]);
        wait_load(id);
        ids.push_back(id);
      end
    end
  end

  worst = 0;
  foreach (ids[i]) begin
    int latency;
    latency = int'(ld_log[ids[i]].resp - ld_log[ids[i]].accept);
    if (latency > worst) worst = latency;
    tb_check(ld_log[ids[i]].status == STATUS_DONE && latency == 5,
             $sformatf("hit load id %0d port %0d addr %h: %s after %0d cycles, expected DONE after 5",
                       ids[i], ld_log[ids[i]].port, ld_log[ids[i]].paddr,
                       ld_log[ids[i]].status.name(), latency));
  end
  figure("hit_latency", real'(worst), "cycles");
endtask

// Three loads a cycle to three banks, sustained
task automatic test_hit_bandwidth();
  int ids[$];
  longint first;
  longint last;
  longint start;
  int late;
  warm_set_of_lines(12, 1'b0);
  start = cycle + 4;
  for (int i = 0; i < 300; i++) begin
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      int bank;
      paddr_t line;
      // Port p keeps to banks p, p+3 and p+6, so no two ports meet on a bank
      bank = (p + 3 * urand(3)) % 8;
      if (p == 2 && bank == 0) bank = 2;
      line = warm_lines[urand(warm_lines.size())];
      ids.push_back(ld(0, p, line | paddr_t'(8 * bank), SIZE_D, 1'b0, start));
    end
  end
  wait_quiet();
  first = -1;
  last = 0;
  late = 0;
  foreach (ids[i]) begin
    if (first < 0 || ld_log[ids[i]].accept < first) first = ld_log[ids[i]].accept;
    if (ld_log[ids[i]].accept > last) last = ld_log[ids[i]].accept;
    if (ld_log[ids[i]].resp - ld_log[ids[i]].accept != 5) late++;
  end
  tb_check(late == 0, $sformatf("%0d of %0d conflict-free hits were not answered in t+5", late,
                                ids.size()));
  figure("loads_per_cycle", real'(ids.size()) / real'(last - first + 1), "loads/cycle");
  tb_check(last - first + 1 <= ids.size() / 3 + 2,
           $sformatf("%0d loads took %0d cycles to accept, expected %0d", ids.size(),
                     last - first + 1, ids.size() / 3));
endtask

// Loads meeting on one bank replay and are answered later, in a bounded time
task automatic test_bank_conflict();
  int groups[$][$];
  int worst;
  int on_time;
  int bound;
  warm_set_of_lines(12, 1'b0);

  // Three loads in one cycle on one bank, different lines, and the same word
  for (int i = 0; i < 60; i++) begin
    int group[$];
    longint at;
    int bank;
    at = cycle + 4 + 12 * i;
    bank = urand(8);
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      paddr_t line;
      line = (i % 2 == 0) ? warm_lines[urand(warm_lines.size())] : warm_lines[i % 12];
      group.push_back(ld(0, p, line | paddr_t'(8 * bank), SIZE_D, 1'b0, at));
    end
    groups.push_back(group);
  end
  wait_quiet();

  // Sustained: every port on bank 0 for 200 loads each
  begin
    int group[$];
    for (int i = 0; i < 200; i++) begin
      for (int p = 0; p < NUM_LD_PORTS; p++)
        group.push_back(ld(0, p, warm_lines[urand(warm_lines.size())], SIZE_D));
    end
    groups.push_back(group);
  end
  wait_quiet();

  // A load replays at most four times, a replay costing at most four cycles
  bound = 5 + 4 * 4;
  worst = 0;
  foreach (groups[g]) begin
    int group[$];
    group = groups[g];
    on_time = 0;
    foreach (group[i]) begin
      ld_log_t rec;
      int latency;
      rec = ld_log[group[i]];
      latency = int'(rec.resp - rec.accept);
      if (latency > worst) worst = latency;
      if (latency == 5) on_time++;
      tb_check(rec.status == STATUS_DONE && latency <= bound,
               $sformatf("conflicting load id %0d: %s after %0d cycles, bound %0d", rec.id,
                         rec.status.name(), latency, bound));
    end
    if (g < 60)
      tb_check(on_time >= 1, $sformatf("no load of conflict group %0d was answered in t+5", g));
  end
  figure("bank_conflict_worst_latency", real'(worst), "cycles");
endtask

// Partial and full stores to warm lines, with loads racing them
task automatic test_store_forward();
  int store_ids[$];
  warm_set_of_lines(8, 1'b1);
  for (int i = 0; i < 400; i++) begin
    paddr_t addr;
    logic [7:0] mask;
    int kind;
    addr = warm_lines[urand(4)] | paddr_t'(8 * urand(2));
    kind = urand(4);
    mask = kind == 0 ? 8'hff : kind == 1 ? 8'h0f << (4 * urand(2)) :
           kind == 2 ? 8'h03 << (2 * urand(4)) : 8'h01 << urand(8);
    store_ids.push_back(st(0, addr, rand64(), mask));
    // A load of the same word in the same cycle or the next ones
    if (chance(70)) void'(ld(0, urand(3), addr, SIZE_D, 1'b0, cycle + urand(4)));
    if (chance(30)) void'(ld(0, urand(3), addr | paddr_t'(urand(8) & 4), SIZE_W, 1'b1));
    if (i % 50 == 49) tick(20);
  end
  wait_quiet();

  // Final values after every store completed
  foreach (warm_lines[l]) begin
    for (int w = 0; w < 2; w++) void'(ld(0, w % 3, warm_lines[l] | paddr_t'(8 * w)));
  end
  wait_quiet();

  // Stores to lines held in M are hits, answered DONE in t+5 unless a conflict retried them
  foreach (store_ids[i]) begin
    st_log_t rec;
    rec = st_log[store_ids[i]];
    tb_check(rec.status == STATUS_DONE,
             $sformatf("store id %0d answered %s", rec.id, rec.status.name()));
    if (rec.attempts == 1)
      tb_check(rec.resp - rec.accept == 5,
               $sformatf("store hit id %0d answered after %0d cycles, expected 5", rec.id,
                         rec.resp - rec.accept));
  end
endtask

// Review finding 2: the older store of a pair replays on a maintenance-lane conflict
// while the younger one could hit. A snoop to another line of the older store's set
// is swept across the pair's pipeline.
task automatic test_store_order_replay();
  int retried_before;
  warm_set_of_lines(16, 1'b1);
  retried_before = stores_retried;
  for (int round = 0; round < 3; round++) begin
    for (int d = -4; d <= 12; d++) begin
      paddr_t older;
      paddr_t younger;
      paddr_t other;
      longint at;
      older = warm_lines[urand(8)] | paddr_t'(8 * urand(8));
      younger = warm_lines[8 + urand(8)] | paddr_t'(8 * urand(8));
      other = make_addr(fresh_tag(), int'(older[11:6]), 0);
      at = cycle + 6;
      void'(st(0, older, rand64(), 8'hff, at));
      void'(st(0, younger, rand64(), 8'hff, at));
      void'(st(0, younger, rand64(), 8'h0f, at));
      snoop(0, other, (d % 2 == 0) ? SNP_SHARED : SNP_UNIQUE, at + d);
      wait_quiet();
      void'(ld(0, 0, older));
      void'(ld(0, 1, younger));
      wait_quiet();
    end
  end
  if (stores_retried == retried_before)
    $display("NOTE: no store was retried by the snoop sweep, the conflict window was not met");
endtask

// Review finding 1: a load reads its set's tags in the cycle the line is installed.
// Loads of the missing line are swept across the fill, and exactly one read must go out.
task automatic test_load_meets_install();
  home_lat_mode = 0;
  for (int d = 0; d < 40; d++) begin
    paddr_t addr;
    longint at;
    longint since;
    addr = make_addr(fresh_tag(), d % 64, 0);
    at = cycle + 4;
    since = cycle;
    void'(ld(0, 0, addr, SIZE_D, 1'b0, at));
    void'(ld(0, 1, addr | 8, SIZE_D, 1'b0, at + d));
    void'(ld(0, 2, addr | 16, SIZE_D, 1'b0, at + d + 1));
    void'(ld(0, 1, addr | 24, SIZE_D, 1'b0, at + d + 2));
    wait_quiet();
    tb_check(requests_for(0, addr, since) == 1,
             $sformatf("line %h: %0d reads sent for one miss (load offset %0d)", line_of(addr),
                       requests_for(0, addr, since), d));
  end
endtask

// Single-bit error in each bank: DONE with corrected data in t+6
task automatic test_ecc_load_correctable();
  int worst;
  warm_set_of_lines(8, 1'b1);
  worst = 0;
  for (int bank = 0; bank < NUM_BANKS; bank++) begin
    paddr_t addr;
    int id;
    int latency;
    addr = warm_lines[bank] | paddr_t'(8 * bank);
    inject_data(0, bank, 1'b0);
    wait_store(st(0, addr, rand64()));
    wait_injected(0);
    id = ld(0, bank % 3, addr);
    wait_load(id);
    latency = int'(ld_log[id].resp - ld_log[id].accept);
    if (latency > worst) worst = latency;
    tb_check(ld_log[id].status == STATUS_DONE && latency == 6,
             $sformatf("load of corrected word in bank %0d: %s after %0d cycles, expected DONE after 6",
                       bank, ld_log[id].status.name(), latency));
    // Partial loads of the corrected word
    for (int o = 0; o < 8; o += 2) begin
      id = ld(0, o % 3, addr | paddr_t'(o), SIZE_H, 1'b1);
      wait_load(id);
      latency = int'(ld_log[id].resp - ld_log[id].accept);
      tb_check(latency <= 6, $sformatf("corrected half-word load after %0d cycles", latency));
    end
  end
  figure("ecc_correctable_latency", real'(worst), "cycles");
endtask

// A full store over a word with a single-bit error writes fresh check bits
task automatic test_ecc_full_store_correctable();
  warm_set_of_lines(8, 1'b1);
  for (int bank = 0; bank < NUM_BANKS; bank++) begin
    paddr_t addr;
    int id;
    addr = warm_lines[bank] | paddr_t'(8 * bank);
    inject_data(0, bank, 1'b0);
    wait_store(st(0, addr, rand64()));
    wait_injected(0);
    id = st(0, addr, rand64());
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE, "full store over a correctable word not DONE");
    id = ld(0, bank % 3, addr);
    wait_load(id);
    tb_check(ld_log[id].resp - ld_log[id].accept == 5,
             $sformatf("load after a full store over a corrected word took %0d cycles",
                       ld_log[id].resp - ld_log[id].accept));
  end
endtask

// A partial store into a word with a single-bit error is retried until the scrub
// has cleaned the word, then performed
task automatic test_ecc_partial_store_correctable();
  warm_set_of_lines(8, 1'b1);
  for (int bank = 0; bank < NUM_BANKS; bank++) begin
    paddr_t addr;
    int id;
    addr = warm_lines[bank] | paddr_t'(8 * bank);
    inject_data(0, bank, 1'b0);
    wait_store(st(0, addr, rand64()));
    wait_injected(0);
    id = st(0, addr, rand64(), 8'h3c);
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE, "partial store over a correctable word not DONE");
    wait_load(ld(0, 0, addr));
  end
endtask

// Review finding 6: a double-bit flip in a dirty word. Loads are answered ERROR, a
// partial store keeps the word poisoned, snoop and write-back data carry the
// poison, and a full store clears it.
task automatic test_ecc_double_bit();
  for (int n = 0; n < 8; n++) begin
    paddr_t addr;
    int set;
    int id;
    set = urand(64);
    addr = make_addr(fresh_tag(), set, n);
    warm(0, addr, 1'b1);
    inject_data(0, n, 1'b1);
    wait_store(st(0, addr, rand64()));
    wait_injected(0);
    refm.mark_poison(word_index(addr));
    id = ld(0, n % 3, addr | 4, SIZE_W);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_ERROR,
             $sformatf("load of a double-bit word answered %s", ld_log[id].status.name()));
    id = st(0, addr, rand64(), 8'h10);
    wait_store(id);
    tb_check(st_log[id].status == STATUS_DONE,
             $sformatf("partial store into an uncorrectable word answered %s",
                       st_log[id].status.name()));
    id = ld(0, 0, addr);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_ERROR, "partial store cleared an uncorrectable word");
    if (n % 2 == 0) begin
      // The snoop's data carry the poison bit, which the home model checks
      snoop(0, addr, SNP_SHARED);
      wait_quiet();
      tb_check(snp_log[snp_log.size()-1].has_data, "snoop of the poisoned dirty line has no data");
    end else begin
      // Evict it: the write-back carries the poison bit
      for (int i = 0; i < NUM_WAYS; i++) void'(st(0, make_addr(fresh_tag(), set, 0), rand64()));
      wait_quiet();
    end
    id = ld(0, 1, addr);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_ERROR, "poison lost on its way through the home node");
    wait_store(st(0, addr, rand64()));
    id = ld(0, 2, addr);
    wait_load(id);
    tb_check(ld_log[id].status == STATUS_DONE, "full store did not clear the poison");
  end
endtask

// TLB misses and faults are answered without touching the cache
task automatic test_tlb_miss_fault();
  tlb_entry_t entry;
  paddr_t base;
  int ids[$];
  base = make_addr(fresh_tag(), 3, 0);
  entry.hit = 1'b0;
  entry.fault = 1'b0;
  entry.ppn = '0;
  tlb_map[0][longint'(base[PA_W-1:PAGE_OFF_W])] = entry;
  entry.fault = 1'b1;
  tlb_map[0][longint'(base[PA_W-1:PAGE_OFF_W]) + 1] = entry;

  // A remapped page reads the physical page it points to
  entry.hit = 1'b1;
  entry.fault = 1'b0;
  entry.ppn = fresh_tag();
  tlb_map[0][longint'(base[PA_W-1:PAGE_OFF_W]) + 2] = entry;
  for (int i = 0; i < 30; i++) begin
    paddr_t addr;
    addr = base + paddr_t'(4096 * urand(3)) + paddr_t'(8 * urand(512));
    ids.push_back(ld(0, urand(3), addr));
  end
  wait_quiet();
  foreach (ids[i]) begin
    if (ld_log[ids[i]].status inside {STATUS_TLB_MISS, STATUS_TLB_FAULT})
      tb_check(ld_log[ids[i]].resp - ld_log[ids[i]].accept == 5,
               $sformatf("TLB miss or fault answered after %0d cycles",
                         ld_log[ids[i]].resp - ld_log[ids[i]].accept));
  end
  tb_check(requests_for(0, base) == 0 && requests_for(0, base + 4096) == 0,
           "a load with a TLB miss or fault sent a read");
endtask

// Register reset values, read-write fields, unmapped offsets
task automatic test_apb_registers();
  logic [APB_DATA_W-1:0] value;
  bit err;
  logic [APB_DATA_W-1:0] rdata;
  apb_read(0, REG_ID, value);
  tb_check(value == BLOCK_ID, $sformatf("ID reads %h", value));
  apb_read(0, REG_MODE, value);
  tb_check(value == 3, $sformatf("MODE resets to %0d", value));
  apb_read(0, REG_WATERMARK, value);
  tb_check(value == (MSHR_ENTRIES * 7) / 10, $sformatf("WATERMARK resets to %0d", value));
  apb_read(0, REG_PF_CTRL, value);
  tb_check(value == 32'h2001, $sformatf("PF_CTRL resets to %h", value));
  apb_read(0, REG_LR_HOLDOFF, value);
  tb_check(value == 64, $sformatf("LR_HOLDOFF resets to %0d", value));
  apb_read(0, REG_WD_LIMIT, value);
  tb_check(value == 1024, $sformatf("WD_LIMIT resets to %0d", value));
  apb_read(0, REG_INJ_CTRL, value);
  tb_check(value == 0, $sformatf("INJ_CTRL resets to %h", value));
  for (int i = 0; i < NUM_COUNTERS; i++) begin
    apb_read(0, REG_CNT_BASE + 12'(4 * i), value);
    tb_check(value == 0, $sformatf("counter %0d resets to %0d", i, value));
  end

  apb_write(0, REG_MODE, 32'h0000_0001);
  apb_read(0, REG_MODE, value);
  tb_check(value == 1, $sformatf("MODE reads %h after writing 1", value));
  apb_write(0, REG_MODE, 32'hffff_fff3);
  apb_read(0, REG_MODE, value);
  tb_check(value == 3, $sformatf("MODE reads %h after writing ...f3", value));
  apb_write(0, REG_WATERMARK, 32'h0000_00e5);
  apb_read(0, REG_WATERMARK, value);
  tb_check(value == 5, $sformatf("WATERMARK reads %h after writing e5", value));
  apb_write(0, REG_LR_HOLDOFF, 32'h1234_5678);
  apb_read(0, REG_LR_HOLDOFF, value);
  tb_check(value == 32'h5678, $sformatf("LR_HOLDOFF reads %h", value));
  apb_write(0, REG_ID, 32'h0);
  apb_read(0, REG_ID, value);
  tb_check(value == BLOCK_ID, "ID changed by a write");

  apb_access(0, 1'b0, 12'h0f0, '0, rdata, err);
  tb_check(err && rdata == 0, $sformatf("unmapped read: err %0d data %h", err, rdata));
  apb_access(0, 1'b1, 12'h0f4, 32'hffff_ffff, rdata, err);
  tb_check(err, "unmapped write not answered PSLVERR");

  // Counters count hits and clear
  apb_write(0, REG_MODE, 32'h3);
  warm_set_of_lines(2, 1'b0);
  for (int i = 0; i < 10; i++) wait_load(ld(0, 0, warm_lines[0]));
  apb_read(0, REG_CNT_BASE + 12'(4 * int'(CNT_LD_HIT)), value);
  tb_check(value == 10, $sformatf("CNT_LD_HIT counts %0d for 10 hits", value));
  apb_read(0, REG_CNT_BASE + 12'(4 * int'(CNT_LD_MISS)), value);
  tb_check(value == 2, $sformatf("CNT_LD_MISS counts %0d for 2 misses", value));
  apb_write(0, REG_CNT_CLEAR, 32'h1);
  apb_read(0, REG_CNT_BASE + 12'(4 * int'(CNT_LD_HIT)), value);
  tb_check(value == 0, $sformatf("CNT_LD_HIT reads %0d after clear", value));
endtask
