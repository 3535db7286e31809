// Store order, TLB answers and fill answers at the core ports

// Releases seen on the line release port, for checks that need every one
typedef struct {
  longint line;
  longint at;
} release_rec_t;

release_rec_t release_seen[$];
bit release_watch;

task automatic watch_releases();
  release_seen.delete();
  release_watch = 1'b1;
  fork
    while (release_watch) begin
      @(posedge clk);
      if (rel_valid[0] === 1'b1) release_seen.push_back('{longint'(rel_line[0]), cycle});
    end
  join_none
endtask

// Cycle of the CompAck of the first Data response for a line at or after a
// cycle, or -1
function automatic longint compack_of(longint line, longint since, output longint beat0);
  beat0 = -1;
  foreach (ack_log[i]) begin
    if (ack_log[i].cache == 0 && ack_log[i].line == line && ack_log[i].beat0 >= since) begin
      beat0 = ack_log[i].beat0;
      return ack_log[i].at;
    end
  end
  return -1;
endfunction

// A load answered after a release of its line that came while it was in
// flight must come from a fill whose data arrived after that release
function automatic int check_release_order(int ids[$], string what);
  int stale;
  stale = 0;
  foreach (ids[i]) begin
    ld_log_t rec;
    if (!ld_log.exists(ids[i]) || ld_log[ids[i]].status != STATUS_DONE) continue;
    rec = ld_log[ids[i]];
    foreach (release_seen[r]) begin
      bit refetched;
      if (release_seen[r].line != line_key(rec.paddr) || release_seen[r].at < rec.accept ||
          release_seen[r].at >= rec.resp)
        continue;
      refetched = 1'b0;
      foreach (ack_log[a]) begin
        if (ack_log[a].cache == 0 && ack_log[a].line == line_key(rec.paddr) &&
            ack_log[a].beat0 > release_seen[r].at && ack_log[a].beat0 < rec.resp)
          refetched = 1'b1;
      end
      if (!refetched) stale++;
      tb_check(refetched, $sformatf(
               "%s: load id %0d of line %h accepted in %0d answered in %0d, after the release in %0d, with no fill since",
               what,
               rec.id,
               line_key(rec.paddr),
               rec.accept,
               rec.resp,
               release_seen[r].at
               ));
    end
  end
  return stale;
endfunction

// ---------------------------------------------------------------------------
// TLB answer of a load that follows a corrected load
// ---------------------------------------------------------------------------

// On each port, a load of a word with an injected single-bit error, and right
// behind it on the same port a load whose page the TLB answers with fault set
// or hit clear. The page number of that answer names a line the cache holds,
// or one it does not, so that a wrong pass either reads it or sends a read.
// Hits follow on the port. The second load is placed one cycle before the
// corrected one, and one, two and three cycles after it.
task automatic test_corrected_load_tlb();
  int gaps[4] = '{-1, 1, 2, 3};
  int cases;
  prefetcher_off();
  home_lat_mode = 0;
  cases = 0;
  for (int port = 0; port < NUM_LD_PORTS; port++) begin
    foreach (gaps[g]) begin
      for (int kind = 0; kind < 4; kind++) begin
        paddr_t line_addr;
        paddr_t word_addr;
        paddr_t target;
        paddr_t vaddr;
        tlb_entry_t entry;
        longint vpn;
        longint at;
        longint since;
        int gap;
        int bank;
        int id_corrected;
        int id_tlb;
        int hits[$];
        string what;

        // Word with a single-bit error, and a line for the answer's page
        gap = gaps[g];
        bank = urand(NUM_BANKS);
        line_addr = make_addr(fresh_tag(), urand(NUM_SETS), 0);
        word_addr = line_addr | paddr_t'(8 * bank);
        warm(0, line_addr | paddr_t'(8 * ((bank + 1) % 8)), 1'b1);
        inject_data(0, bank, 1'b0);
        wait_store(st(0, word_addr, rand64()));
        wait_injected(0);
        target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
        if (kind < 2) warm(0, target);
        wait_quiet();

        vpn = longint'(fresh_tag());
        entry.hit = !kind[0];
        entry.fault = !kind[0];
        entry.ppn = target[PA_W-1:PAGE_OFF_W];
        tlb_map[0][vpn] = entry;
        vaddr = {vpn[TAG_W-1:0], target[PAGE_OFF_W-1:0]};
        what = $sformatf("port %0d, %s load %0d cycles from a corrected load, page %s",
                         port, entry.fault ? "faulting" : "TLB-missing", gap,
                         kind < 2 ? "held" : "absent");

        since = cycle;
        at = cycle + 4;
        if (gap < 0) id_tlb = ld(0, port, vaddr, SIZE_D, 1'b0, at + gap);
        id_corrected = ld(0, port, word_addr, SIZE_D, 1'b0, at);
        if (gap > 0) id_tlb = ld(0, port, vaddr, SIZE_D, 1'b0, at + gap);
        for (int i = 0; i < 4; i++)
          hits.push_back(ld(0, port, line_addr | paddr_t'(8 * ((bank + 1) % 8)), SIZE_D, 1'b0,
                            at + gap + 1 + i));
        wait_quiet();

        if (!tb_ran(ld_log.exists(id_corrected) && ld_log.exists(id_tlb), what)) continue;
        tb_check(ld_log[id_corrected].status == STATUS_DONE &&
                 ld_log[id_corrected].resp == ld_log[id_corrected].accept + 6, $sformatf(
                 "%s: corrected load answered %s after %0d cycles, expected DONE after 6",
                 what,
                 ld_log[id_corrected].status.name(),
                 ld_log[id_corrected].resp - ld_log[id_corrected].accept
                 ));
        tb_check(ld_log[id_tlb].accept == ld_log[id_corrected].accept + gap, $sformatf(
                 "%s: loads accepted in %0d and %0d", what, ld_log[id_corrected].accept,
                 ld_log[id_tlb].accept));
        tb_check(ld_log[id_tlb].status == (entry.fault ? STATUS_TLB_FAULT : STATUS_TLB_MISS),
                 $sformatf(
                 "%s: answered %s in %0d (accepted in %0d), data %h",
                 what,
                 ld_log[id_tlb].status.name(),
                 ld_log[id_tlb].resp,
                 ld_log[id_tlb].accept,
                 ld_log[id_tlb].data
                 ));
        tb_check(requests_for(0, target, since) == 0, $sformatf(
                 "%s: a read of line %h was sent", what, line_key(target)));
        cases++;
      end
    end
  end
  figure("corrected_load_tlb_cases", real'(cases), "cases");
endtask

// A check that could not run fails the test
function automatic bit tb_ran(bit ran, string what);
  tb_check(ran, $sformatf("%s: the case did not run", what));
  return ran;
endfunction

// ---------------------------------------------------------------------------
// Loads merged into a fill
// ---------------------------------------------------------------------------

// A miss and one to seven more loads of its line, on one port or spread over
// three, alone, beside hits to another line, or with a SnpUnique that the home
// node sends as soon as the fill is acknowledged. Every load of the line
// accepted before the fill's data must be answered before its CompAck, and
// none answered after a release of its line may come from the fill before
// it. The same checks follow for fourteen lines of one set with merged loads
// on every port, for the same lines loaded over and over so that fills evict
// lines just installed, and for a fill that answers its loads without
// installing because every way is dirty and the write-back buffer is full.
task automatic test_merged_loads_before_compack();
  paddr_t other;
  int merged;
  int late;
  int stale;
  int evicted;
  int thrashed;
  int evicted_early;
  int uninstalled;
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 40;
  watch_releases();
  other = make_addr(fresh_tag(), 1, 0);
  warm(0, other);
  merged = 0;
  late = 0;
  stale = 0;
  evicted = 0;
  thrashed = 0;
  evicted_early = 0;
  uninstalled = 0;

  for (int count = 2; count <= 8; count++) begin
    for (int spread = 0; spread < 2; spread++) begin
      for (int busy = 0; busy < 3; busy++) begin
        paddr_t line_addr;
        longint at;
        longint since;
        longint beat0;
        longint ack;
        int ids[$];
        string what;
        line_addr = make_addr(fresh_tag(), 2 + urand(NUM_SETS - 2), 0);
        what = $sformatf("%0d loads of line %h on %0d port%s%s", count, line_key(line_addr),
                         spread ? 3 : 1, spread ? "s" : "",
                         busy == 1 ? " beside hits" : busy == 2 ? ", SnpUnique after the CompAck" : "");
        since = cycle;
        at = cycle + 4;
        for (int i = 0; i < count; i++) begin
          int port;
          port = spread ? i % NUM_LD_PORTS : 0;
          ids.push_back(ld(0, port, line_addr | paddr_t'(8 * (i % 8)), SIZE_D, 1'b0,
                           at + (spread ? i / NUM_LD_PORTS : i)));
        end
        // The home node holds a snoop of the line until the fill's CompAck
        if (busy == 2) snoop(0, line_addr, SNP_UNIQUE, at + 20);
        if (busy == 1) begin
          for (int i = 0; i < 60; i++)
            void'(ld(0, spread ? i % NUM_LD_PORTS : 1 + i % 2, other | paddr_t'(8 * urand(8)),
                     SIZE_D, 1'b0, at + i / 2));
        end
        wait_quiet();

        ack = compack_of(line_key(line_addr), since, beat0);
        if (!tb_ran(ack >= 0, what)) continue;
        foreach (release_seen[r])
          if (release_seen[r].line == line_key(line_addr) && release_seen[r].at > ack) evicted++;
        foreach (ids[i]) begin
          if (!tb_ran(ld_log.exists(ids[i]), what)) continue;
          // Only loads that missed before the data came were merged
          if (ld_log[ids[i]].accept + 5 >= beat0) continue;
          merged++;
          if (ld_log[ids[i]].resp >= ack) late++;
          tb_check(ld_log[ids[i]].status == STATUS_DONE && ld_log[ids[i]].resp < ack, $sformatf(
                   "%s: load id %0d on port %0d accepted in %0d answered %s in %0d, CompAck in %0d (data in %0d)",
                   what,
                   ids[i],
                   ld_log[ids[i]].port,
                   ld_log[ids[i]].accept,
                   ld_log[ids[i]].status.name(),
                   ld_log[ids[i]].resp,
                   ack,
                   beat0
                   ));
        end
        stale += check_release_order(ids, what);
      end
    end
  end

  // Fills that evict lines just installed
  for (int round = 0; round < 8; round++) begin
    paddr_t lines[$];
    int ids[$];
    int count;
    int set;
    longint at;
    longint since;
    string what;
    set = 2 + urand(NUM_SETS - 2);
    count = (MSHR_ENTRIES < 14) ? MSHR_ENTRIES : 14;
    // At a small MSHR file the set is partly filled first, so that the
    // crowd's fills still go past its ways
    for (int i = count; i < 14; i++) warm(0, make_addr(fresh_tag(), set, 0));
    wait_quiet();
    what = $sformatf("round %0d of %0d lines in set %0d", round, count, set);
    since = cycle;
    at = cycle + 4;
    for (int i = 0; i < count; i++) begin
      lines.push_back(make_addr(fresh_tag(), set, 0));
      for (int p = 0; p < NUM_LD_PORTS; p++)
        ids.push_back(ld(0, p, lines[i] | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0,
                         at + i + round % 3 * p));
    end
    wait_quiet();
    foreach (lines[l]) begin
      longint beat0;
      longint ack;
      ack = compack_of(line_key(lines[l]), since, beat0);
      if (!tb_ran(ack >= 0, what)) continue;
      foreach (ids[i]) begin
        if (!tb_ran(ld_log.exists(ids[i]), what)) continue;
        if (line_key(ld_log[ids[i]].paddr) != line_key(lines[l]) ||
            ld_log[ids[i]].accept + 5 >= beat0)
          continue;
        merged++;
        if (ld_log[ids[i]].resp >= ack) late++;
        tb_check(ld_log[ids[i]].status == STATUS_DONE && ld_log[ids[i]].resp < ack, $sformatf(
                 "%s: load id %0d of line %h on port %0d accepted in %0d answered %s in %0d, CompAck in %0d (data in %0d)",
                 what,
                 ids[i],
                 line_key(lines[l]),
                 ld_log[ids[i]].port,
                 ld_log[ids[i]].accept,
                 ld_log[ids[i]].status.name(),
                 ld_log[ids[i]].resp,
                 ack,
                 beat0
                 ));
      end
    end
    stale += check_release_order(ids, what);
  end

  // Fourteen lines of one set loaded over and over on every port, so that
  // fills keep evicting lines that were installed just before
  home_lat_mode = 3;
  home_l2_lat = 20;
  home_llc_lat = 60;
  for (int round = 0; round < 8; round++) begin
    paddr_t lines[$];
    int ids[$];
    int set;
    longint at;
    set = 2 + urand(NUM_SETS - 2);
    for (int i = 0; i < 14; i++) lines.push_back(make_addr(fresh_tag(), set, 0));
    at = cycle + 4;
    for (int k = 0; k < 80; k++) begin
      for (int p = 0; p < NUM_LD_PORTS; p++)
        ids.push_back(ld(0, p, lines[(k * NUM_LD_PORTS + p + urand(2)) % 14] |
                                   paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0, at + k));
    end
    wait_quiet();
    foreach (ack_log[a]) begin
      if (ack_log[a].cache != 0 || ack_log[a].at < at || int'(ack_log[a].line[SET_W-1:0]) != set)
        continue;
      foreach (release_seen[r])
        if (release_seen[r].line == ack_log[a].line && release_seen[r].at > ack_log[a].at &&
            release_seen[r].at <= ack_log[a].at + 3)
          evicted_early++;
    end
    thrashed += ids.size();
    stale += check_release_order(ids, $sformatf("thrash round %0d in set %0d", round, set));
  end

  // A fill into a set of dirty lines while the write-back buffer is full
  // answers its loads without installing and releases the line, so every
  // merged load must be answered by the release
  for (int round = 0; round < 4; round++) begin
    paddr_t line_addr;
    longint since;
    longint at;
    longint beat0;
    longint ack;
    int ids[$];
    int target_set;
    int dirty_sets;
    int tries;
    string what;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    target_set = urand(NUM_SETS);
    dirty_sets = (NUM_SETS < WB_ENTRIES + 1) ? NUM_SETS : WB_ENTRIES + 1;
    for (int k = 0; k < dirty_sets; k++)
      for (int i = 0; i < NUM_WAYS; i++)
        void'(st(0, make_addr(fresh_tag(), (target_set + k) % NUM_SETS, urand(8)), rand64()));
    wait_quiet();
    home_hold_wback = 1'b1;
    since = cycle;
    tries = 0;
    while (count_requests(0, REQ_WRITE_BACK, since) < WB_ENTRIES && tries < 4 * WB_ENTRIES) begin
      int set;
      set = (target_set + 1 + tries % (dirty_sets - 1)) % NUM_SETS;
      wait_load(ld(0, tries % NUM_LD_PORTS, make_addr(fresh_tag(), set, 0)));
      tick(20);
      tries++;
    end
    what = $sformatf("uninstalled fill round %0d in set %0d", round, target_set);
    if (!tb_ran(count_requests(0, REQ_WRITE_BACK, since) >= WB_ENTRIES, what)) begin
      home_hold_wback = 1'b0;
      continue;
    end
    line_addr = make_addr(fresh_tag(), target_set, 0);
    since = cycle;
    at = cycle + 4;
    for (int i = 0; i < 2 + 2 * round; i++)
      ids.push_back(ld(0, i % NUM_LD_PORTS, line_addr | paddr_t'(8 * (i % 8)), SIZE_D, 1'b0,
                       at + i / NUM_LD_PORTS));
    foreach (ids[i]) wait_load(ids[i]);
    tick(100);
    home_hold_wback = 1'b0;
    wait_quiet();
    ack = compack_of(line_key(line_addr), since, beat0);
    if (!tb_ran(ack >= 0, what)) continue;
    foreach (release_seen[r])
      if (release_seen[r].line == line_key(line_addr) && release_seen[r].at >= beat0 &&
          release_seen[r].at <= ack)
        uninstalled++;
    foreach (ids[i]) begin
      merged++;
      if (ld_log[ids[i]].resp >= ack) late++;
      tb_check(ld_log[ids[i]].status == STATUS_DONE && ld_log[ids[i]].resp < ack, $sformatf(
               "%s: load id %0d on port %0d accepted in %0d answered %s in %0d, CompAck in %0d (data in %0d)",
               what, ids[i], ld_log[ids[i]].port, ld_log[ids[i]].accept,
               ld_log[ids[i]].status.name(), ld_log[ids[i]].resp, ack, beat0));
    end
    stale += check_release_order(ids, what);
  end

  release_watch = 1'b0;
  figure("uninstalled_fills", real'(uninstalled), "fills");
  figure("thrash_loads", real'(thrashed), "loads");
  figure("thrash_lines_released_by_their_compack", real'(evicted_early), "lines");
  figure("merged_loads", real'(merged), "loads");
  figure("merged_loads_after_compack", real'(late), "loads");
  figure("loads_after_release_without_fill", real'(stale), "loads");
  figure("lines_released_after_their_compack", real'(evicted), "lines");
  tb_check(merged >= 100, $sformatf("only %0d loads were merged into fills", merged));
  tb_check(evicted >= 14, $sformatf("only %0d lines were released after their CompAck", evicted));
endtask

// ---------------------------------------------------------------------------
// Pending store miss behind a write-back, with younger stores resent
// ---------------------------------------------------------------------------

typedef struct {
  rsp_op_e op;
  id_t     id;
  longint  at;
} rsp_rec_t;

rsp_rec_t rsp_seen[$];
bit rsp_watch;

task automatic watch_responses();
  rsp_seen.delete();
  rsp_watch = 1'b1;
  fork
    while (rsp_watch) begin
      @(posedge clk);
      if (rsp_valid[0] === 1'b1 && rsp_ready[0] === 1'b1 && !rsp[0].beat)
        rsp_seen.push_back('{rsp[0].op, rsp[0].id, cycle});
    end
  join_none
endtask

function automatic longint wback_ack_at(id_t id, longint since);
  foreach (rsp_seen[i])
    if (rsp_seen[i].op == RSP_WB_ACK && rsp_seen[i].id == id && rsp_seen[i].at >= since)
      return rsp_seen[i].at;
  return -1;
endfunction

// Runs on until a cycle, then a moment past its rising edge, where the store
// buffer's knobs can change before it drives again
task automatic until_cycle(longint at);
  while (cycle < at) begin
    @(posedge clk);
    #1;
  end
endtask

// A set of twelve dirty lines and a STORE to a thirteenth, which evicts one of
// them. A STORE to the written-back line goes alone on store port 1 while the
// write-back waits for its WbAck, so it becomes the pending store miss and
// waits for the WbAck in the retry queue. Younger STOREs follow on both
// ports, and from then on the core resends them on port 0 only, each resend
// answered RETRY. The read of the line must go out after the WbAck and the
// pending store must be answered DONE within 400 cycles of it. The case is
// swept over the launch of the store, 4 to 14 cycles after the write-back
// header and so before the WbAck, and over the resend delay. A case that
// hangs is ended by a reset.
task automatic test_pending_store_behind_writeback();
  int cases;
  int hung;
  cases = 0;
  hung = 0;
  watch_responses();
  for (int delay = 0; delay < 3; delay++) begin
    for (int launch = 0; launch < 11; launch++) begin
      paddr_t evictor;
      paddr_t victim;
      paddr_t younger[3];
      longint since;
      longint header;
      longint start;
      longint ack;
      longint bound;
      longint read;
      id_t wb_id;
      int set;
      int id_evictor;
      int id_pending;
      int id_younger[3];
      string what;

      restart();
      prefetcher_off();
      rsp_seen.delete();
      home_lat_mode = 0;
      home_l2_lat = 25;
      home_wb_lat = 14;
      st_resend_delay_max = delay;
      st_port_mask = 2'b11;
      set = urand(NUM_SETS);
      for (int i = 0; i < NUM_WAYS; i++)
        wait_store(st(0, make_addr(fresh_tag(), set, urand(8)), rand64()));
      wait_quiet();

      // Eviction of a dirty line by the thirteenth
      since = cycle;
      evictor = make_addr(fresh_tag(), set, urand(8));
      id_evictor = st(0, evictor, rand64());
      header = -1;
      while (header < 0 && cycle < since + 400) begin
        tick();
        foreach (req_log[i]) begin
          if (req_log[i].cache == 0 && req_log[i].op == REQ_WRITE_BACK && req_log[i].at >= since &&
              int'(req_log[i].line[SET_W-1:0]) % NUM_SETS == set) begin
            header = req_log[i].at;
            wb_id = req_log[i].id;
            victim = paddr_t'(req_log[i].line) << LINE_OFF_W;
          end
        end
      end
      what = $sformatf("resend delay up to %0d, store sent %0d cycles after the write-back header",
                       delay, 4 + launch);
      if (!tb_ran(header >= 0, what)) break;
      wait_store(id_evictor);
      if (!tb_ran(wback_ack_at(wb_id, header) < 0 && st_log[id_evictor].status == STATUS_DONE,
                  {what, " (WbAck before the store)"}))
        continue;

      // The pending store alone on port 1, then the younger ones
      start = header + 4 + launch;
      if (start <= cycle + 1) start = cycle + 2;
      st_port_mask = 2'b10;
      id_pending = st(0, victim | paddr_t'(8 * urand(8)), rand64(), 8'hff, start);
      for (int i = 0; i < 3; i++) begin
        younger[i] = make_addr(fresh_tag(), (set + 1 + i) % NUM_SETS, urand(8));
        id_younger[i] = st(0, younger[i], rand64(), 8'hff, start + 1 + i / 2);
      end
      until_cycle(start + 1);
      st_port_mask = 2'b11;
      until_cycle(start + 3);
      st_port_mask = 2'b01;

      // Bounded wait for the WbAck and the pending store's answer
      ack = -1;
      bound = cycle + 400;
      while (!st_log.exists(id_pending) && cycle < bound) begin
        tick();
        if (ack < 0) begin
          ack = wback_ack_at(wb_id, header);
          if (ack >= 0) bound = ack + 400;
        end
      end
      read = first_of(0, line_key(victim), REQ_READ_UNIQUE, header);
      tb_check(ack >= 0 && read > ack, $sformatf(
               "%s: WRITE_BACK of line %h in %0d, WbAck in %0d, READ_UNIQUE in %0d",
               what, line_key(victim), header, ack, read));
      if (!st_log.exists(id_pending)) begin
        tb_error($sformatf(
                 "%s: the STORE to line %h sent in %0d was not answered by %0d, %0d cycles after the WbAck in %0d",
                 what, line_key(victim), start, cycle, cycle - ack, ack));
        // A reset ends the hang, so that the other cases still run
        hung++;
        st_port_mask = 2'b11;
        report_outstanding();
        restart();
        wait_quiet();
        continue;
      end
      tb_check(st_log[id_pending].status == STATUS_DONE && st_log[id_pending].port == 1 &&
               st_log[id_pending].attempts == 1 && st_log[id_pending].accept == start &&
               start < ack, $sformatf(
               "%s: the STORE accepted on port %0d in %0d after %0d attempts answered %s in %0d",
               what, st_log[id_pending].port, st_log[id_pending].accept,
               st_log[id_pending].attempts, st_log[id_pending].status.name(),
               st_log[id_pending].resp));
      foreach (id_younger[i]) begin
        bound = cycle + 400;
        while (!st_log.exists(id_younger[i]) && cycle < bound) tick();
        tb_check(st_log.exists(id_younger[i]) && st_log[id_younger[i]].status == STATUS_DONE,
                 $sformatf("%s: younger STORE %0d not answered DONE", what, i));
      end
      st_port_mask = 2'b11;
      wait_quiet();
      cases++;
    end
  end
  rsp_watch = 1'b0;
  st_resend_delay_max = 4;
  figure("pending_store_behind_writeback_cases", real'(cases), "cases");
  figure("pending_store_behind_writeback_hung", real'(hung), "cases");
  tb_check(cases + hung == 33, $sformatf("only %0d of 33 cases ran", cases + hung));
endtask

// ---------------------------------------------------------------------------
// Younger STOREs behind an ordered request that waits in the retry queue
// ---------------------------------------------------------------------------

// Load misses to new lines, so that every MSHR entry stays held by a load
task automatic miss_stream(int count, longint from, int spacing = 0);
  for (int i = 0; i < count; i++)
    void'(ld(0, i % NUM_LD_PORTS, make_addr(fresh_tag(), urand(NUM_SETS), urand(8)), SIZE_D, 1'b0,
             from + (spacing > 0 ? i * spacing : i / NUM_LD_PORTS)));
endtask

// DONE answers at the store ports, each with the request it answers, so that
// an attempt the store buffer already gave up on is seen too
typedef struct {
  st_req_t req;
  longint  accept;
  longint  at;
} st_done_t;

st_done_t st_done_seen[$];
bit st_watch;
st_req_t st_taken[NUM_ST_PORTS][longint];
longint st_taken_at[NUM_ST_PORTS][longint];

task automatic watch_store_answers();
  st_done_seen.delete();
  foreach (st_taken[p]) begin
    st_taken[p].delete();
    st_taken_at[p].delete();
  end
  st_watch = 1'b1;
  fork
    while (st_watch) begin
      @(posedge clk);
      for (int p = 0; p < NUM_ST_PORTS; p++) begin
        if (st_resp_valid[0][p] === 1'b1 && st_resp[0][p].status == STATUS_DONE &&
            st_taken[p].exists(longint'(st_resp[0][p].tag)))
          st_done_seen.push_back('{st_taken[p][longint'(st_resp[0][p].tag)],
                                   st_taken_at[p][longint'(st_resp[0][p].tag)], cycle});
      end
      for (int p = 0; p < NUM_ST_PORTS; p++) begin
        if (st_req_valid[0][p] === 1'b1 && st_req_ready[0][p] === 1'b1) begin
          st_taken[p][longint'(st_req[0][p].tag)] = st_req[0][p];
          st_taken_at[p][longint'(st_req[0][p].tag)] = cycle;
        end
      end
    end
  join_none
endtask

// First DONE of a request with this operation, address and data, or -1
function automatic longint first_done(st_op_e op, paddr_t addr, word_t data, longint since);
  foreach (st_done_seen[i]) begin
    if (st_done_seen[i].req.op == op && st_done_seen[i].req.paddr == addr &&
        st_done_seen[i].req.data == data && st_done_seen[i].accept >= since)
      return st_done_seen[i].at;
  end
  return -1;
endfunction

// In the standard mode with every MSHR entry held by load misses, a CBO.ZERO,
// AMO or LR of an absent line and three STOREs to words of that line right
// behind it, then more load misses at a rate that changes from round to
// round. The ordered request's line request waits in the retry queue, where
// the misses can take the entry it waits for, the STOREs are answered RETRY
// and resent after a delay that also changes, and the core raises valid
// without waiting for ready and holds it until the request is taken, as the
// handshake allows. No STORE may be performed before the older ordered
// request: each is answered DONE after it, and the line's final words,
// loaded at the end, must be the ordered request's result with the STOREs
// laid over it in program order.
task automatic test_stores_behind_ordered_retry();
  localparam int ROUNDS = 288;
  int late;
  int out_of_order;
  int rounds;
  amo_model_on();
  prefetcher_off();
  apb_write(0, REG_MODE, 32'(MODE_STANDARD));
  home_lat_mode = 3;
  home_l2_lat = 20;
  home_llc_lat = 120;
  st_hold_valid = 1'b1;
  watch_store_answers();
  late = 0;
  out_of_order = 0;
  rounds = 0;
  for (int round = 0; round < ROUNDS; round++) begin
    paddr_t line_addr;
    word_t prior[WORDS_PER_LINE];
    word_t expect_word[WORDS_PER_LINE];
    st_op_e op;
    amo_op_e amo_op;
    word_t operand;
    logic [7:0] mask;
    paddr_t store_addr[3];
    word_t store_data[3];
    int ordered_word;
    int id_ordered;
    int id_store[3];
    int id_load[WORDS_PER_LINE];
    longint at;
    longint since;
    longint ordered_done;
    bit in_order;
    string what;

    // The core resends at once in some rounds, so that the first resend is
    // more often waiting at the port when the ordered request is answered
    st_resend_delay_max = (round % 3 == 0) ? 0 : 2 * (round % 3);
    since = cycle;
    line_addr = make_addr(fresh_tag(), urand(NUM_SETS), 0);
    for (int w = 0; w < WORDS_PER_LINE; w++)
      prior[w] = refm.current(word_index(line_addr | paddr_t'(8 * w))).value;
    case (round % 3)
      0: op = ST_OP_CBO_ZERO;
      1: op = ST_OP_AMO;
      default: op = ST_OP_LR;
    endcase
    amo_op = amo_op_e'(urand(9));
    operand = rand64();
    ordered_word = urand(8);
    mask = 8'hff;
    what = $sformatf("round %0d, %s of line %h", round, op.name(), line_key(line_addr));

    // Every entry taken by load misses first
    at = cycle + 4;
    miss_stream(MSHR_ENTRIES + urand(RQ_ENTRIES / 2), at);
    at += MSHR_ENTRIES + 6 + urand(8);
    id_ordered = seq_op(0, op, line_addr | paddr_t'(8 * ordered_word), operand, mask, amo_op, at);
    for (int i = 0; i < 3; i++) begin
      store_addr[i] = line_addr | paddr_t'(8 * ((ordered_word + i) % 8));
      store_data[i] = rand64();
      id_store[i] = st(0, store_addr[i], store_data[i], 8'h0f << (4 * (i % 2)) | 8'h81, at);
    end
    miss_stream((4 + 2 * urand(3)) * MSHR_ENTRIES, at + 3, urand(4));
    wait_quiet();

    // Loads of the line's words, after everything was answered
    for (int w = 0; w < WORDS_PER_LINE; w++)
      id_load[w] = ld(0, w % NUM_LD_PORTS, line_addr | paddr_t'(8 * w));
    wait_quiet();

    if (!tb_ran(st_log.exists(id_ordered), what)) continue;
    foreach (id_store[i]) if (!tb_ran(st_log.exists(id_store[i]), what)) continue;
    if (store_late_retries.exists(id_ordered)) late++;
    rounds++;

    // Every DONE of a younger STORE's attempts after the ordered request's
    ordered_done = first_done(op, line_addr | paddr_t'(8 * ordered_word), operand, since);
    in_order = 1'b1;
    foreach (id_store[i]) begin
      longint done;
      done = first_done(ST_OP_STORE, store_addr[i], store_data[i], since);
      if (done <= ordered_done || ordered_done < 0) in_order = 1'b0;
      tb_check(done > ordered_done && ordered_done >= 0, $sformatf(
               "%s (answered DONE in %0d after %0d late RETRY): younger STORE %0d first answered DONE in %0d",
               what,
               ordered_done,
               store_late_retries.exists(id_ordered) ? store_late_retries[id_ordered] : 0,
               i,
               done
               ));
    end

    // TSO: the ordered request, then the STOREs in program order
    for (int w = 0; w < WORDS_PER_LINE; w++) expect_word[w] = prior[w];
    if (st_log[id_ordered].status == STATUS_DONE) begin
      if (op == ST_OP_CBO_ZERO) foreach (expect_word[w]) expect_word[w] = '0;
      else if (op == ST_OP_AMO)
        expect_word[ordered_word] = amo_new_word(amo_op, prior[ordered_word], operand, mask);
    end
    if (!in_order) out_of_order++;
    foreach (id_store[i]) begin
      int w;
      w = int'(store_addr[i][5:3]);
      tb_check(st_log[id_store[i]].status == STATUS_DONE &&
               st_log[id_store[i]].resp > st_log[id_ordered].resp, $sformatf(
               "%s (answered %s in %0d after %0d late RETRY): younger STORE %0d answered %s in %0d",
               what,
               st_log[id_ordered].status.name(),
               st_log[id_ordered].resp,
               store_late_retries.exists(id_ordered) ? store_late_retries[id_ordered] : 0,
               i,
               st_log[id_store[i]].status.name(),
               st_log[id_store[i]].resp
               ));
      if (st_log[id_store[i]].status == STATUS_DONE)
        expect_word[w] = merge_bytes(expect_word[w], store_data[i], 8'h0f << (4 * (i % 2)) | 8'h81);
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      if (!tb_ran(ld_log.exists(id_load[w]), what)) continue;
      tb_check(ld_log[id_load[w]].status == STATUS_DONE && ld_log[id_load[w]].data == expect_word[w],
               $sformatf("%s: word %0d reads %s %h, store order gives %h", what, w,
                         ld_log[id_load[w]].status.name(), ld_log[id_load[w]].data,
                         expect_word[w]));
    end
  end
  st_hold_valid = 1'b0;
  st_watch = 1'b0;
  st_resend_delay_max = 4;
  figure("ordered_requests_retried_late", real'(late), "rounds");
  figure("rounds_out_of_store_order", real'(out_of_order), "rounds");
  tb_check(rounds == ROUNDS, $sformatf("only %0d of %0d rounds ran", rounds, ROUNDS));
endtask

// ---------------------------------------------------------------------------
// Victim with merged loads still open
// ---------------------------------------------------------------------------

// One set holds eleven dirty lines and one clean line, and the home node holds
// every WbAck with the write-back buffer full, so that a fill can only take the
// clean way. A miss of line X with one to eight loads on all three ports lands
// in that way, and a miss of a second line of the set sent a few cycles behind
// it finds X as its only victim. The spacing is swept from the same cycle to
// past the end of X's returns. Every load of both lines must be answered before
// its line's release, or from a fill after it.
task automatic test_victim_under_merged_loads();
  int counts[5] = '{1, 2, 3, 5, 8};
  int dirty_sets;
  int target_set;
  int tries;
  int rounds;
  int evicted;
  int stale;
  int closest;
  longint since;
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 40;
  watch_releases();
  rounds = 0;
  evicted = 0;
  stale = 0;
  closest = -1;

  // Eleven dirty lines and one clean line in the target set, dirty lines in the others
  target_set = urand(NUM_SETS);
  dirty_sets = (NUM_SETS < WB_ENTRIES + 1) ? NUM_SETS : WB_ENTRIES + 1;
  for (int i = 0; i < NUM_WAYS - 1; i++)
    void'(st(0, make_addr(fresh_tag(), target_set, urand(8)), rand64()));
  warm(0, make_addr(fresh_tag(), target_set, 0));
  for (int k = 1; k < dirty_sets; k++)
    for (int i = 0; i < NUM_WAYS; i++)
      void'(st(0, make_addr(fresh_tag(), (target_set + k) % NUM_SETS, urand(8)), rand64()));
  wait_quiet();

  // Write-back buffer full
  home_hold_wback = 1'b1;
  since = cycle;
  tries = 0;
  while (count_requests(0, REQ_WRITE_BACK, since) < WB_ENTRIES && tries < 4 * WB_ENTRIES) begin
    int set;
    set = (target_set + 1 + tries % (dirty_sets - 1)) % NUM_SETS;
    wait_load(ld(0, tries % NUM_LD_PORTS, make_addr(fresh_tag(), set, 0)));
    tick(20);
    tries++;
  end
  if (!tb_ran(count_requests(0, REQ_WRITE_BACK, since) >= WB_ENTRIES, "write-back buffer full"))
  begin
    home_hold_wback = 1'b0;
    return;
  end

  // The second line takes the first one's way, which becomes the clean way of the next round
  foreach (counts[c]) begin
    for (int gap = 0; gap <= 16; gap++) begin
      paddr_t first;
      paddr_t second;
      longint at;
      longint released;
      longint last_answer;
      int ids[$];
      int follower;
      string what;
      first = make_addr(fresh_tag(), target_set, 0);
      second = make_addr(fresh_tag(), target_set, 0);
      what = $sformatf("%0d loads of line %h, line %h %0d cycles behind", counts[c],
                       line_key(first), line_key(second), gap);
      since = cycle;
      at = cycle + 4;
      for (int i = 0; i < counts[c]; i++)
        ids.push_back(ld(0, i % NUM_LD_PORTS, first | paddr_t'(8 * (i % 8)), SIZE_D, 1'b0,
                         at + i / NUM_LD_PORTS));
      follower = ld(0, (counts[c] + gap) % NUM_LD_PORTS, second, SIZE_D, 1'b0, at + gap);
      foreach (ids[i]) wait_load(ids[i]);
      wait_load(follower);
      tick(60);
      rounds++;

      foreach (ids[i])
        tb_check(ld_log[ids[i]].status == STATUS_DONE && ld_log[ids[i]].accept < ld_log[ids[0]].resp,
                 $sformatf("%s: load id %0d answered %s, accepted in %0d", what, ids[i],
                           ld_log[ids[i]].status.name(), ld_log[ids[i]].accept));
      released = -1;
      foreach (release_seen[r])
        if (release_seen[r].line == line_key(first) && release_seen[r].at >= since &&
            released < 0)
          released = release_seen[r].at;
      if (released >= 0) begin
        evicted++;
        last_answer = 0;
        foreach (ids[i]) if (ld_log[ids[i]].resp > last_answer) last_answer = ld_log[ids[i]].resp;
        if (closest < 0 || released - last_answer < closest) closest = int'(released - last_answer);
      end
      ids.push_back(follower);
      stale += check_release_order(ids, what);
    end
  end
  home_hold_wback = 1'b0;
  wait_quiet();

  release_watch = 1'b0;
  figure("victim_rounds", real'(rounds), "rounds");
  figure("victim_first_line_evicted", real'(evicted), "rounds");
  figure("victim_release_after_last_answer", real'(closest), "cycles");
  figure("victim_stale_answers", real'(stale), "loads");
  tb_check(evicted >= rounds / 2, $sformatf(
           "the first line was released in %0d of %0d rounds, so the case did not run", evicted,
           rounds));
endtask

// ---------------------------------------------------------------------------
// Fill of a second line inside the lock of an AMO, LR or CBO.ZERO
// ---------------------------------------------------------------------------

// Eleven dirty lines and one clean one in a set, dirty lines in the others, and
// every WbAck held until the write-back buffer is full. The stores of the set-up
// are performed one at a time in program order, so it runs at a short home
// latency and gives the test's own latency back when it is done.
function automatic int lock_dirty_sets();
  return (NUM_SETS < WB_ENTRIES + 1) ? NUM_SETS : WB_ENTRIES + 1;
endfunction

task automatic one_clean_way(int target_set, output bit ready);
  localparam int SETUP_LATENCY = 4;
  int dirty_sets;
  int tries;
  int latency;
  longint since;
  home_hold_wback = 1'b0;
  wait_quiet();
  latency = home_l2_lat;
  home_l2_lat = SETUP_LATENCY;
  dirty_sets = lock_dirty_sets();
  for (int i = 0; i < NUM_WAYS - 1; i++)
    void'(st(0, make_addr(fresh_tag(), target_set, urand(8)), rand64()));
  warm(0, make_addr(fresh_tag(), target_set, 0));
  for (int k = 1; k < dirty_sets; k++)
    for (int i = 0; i < NUM_WAYS; i++)
      void'(st(0, make_addr(fresh_tag(), (target_set + k) % NUM_SETS, urand(8)), rand64()));
  wait_quiet();

  home_hold_wback = 1'b1;
  since = cycle;
  tries = 0;
  while (count_requests(0, REQ_WRITE_BACK, since) < WB_ENTRIES && tries < 4 * WB_ENTRIES) begin
    int set;
    set = (target_set + 1 + tries % (dirty_sets - 1)) % NUM_SETS;
    wait_load(ld(0, tries % NUM_LD_PORTS, make_addr(fresh_tag(), set, 0)));
    tick(20);
    tries++;
  end
  ready = count_requests(0, REQ_WRITE_BACK, since) >= WB_ENTRIES;
  home_l2_lat = latency;
endtask

// Waits for a load or store answer for at most a number of cycles
task automatic bounded_wait(int id, bit is_load, int bound, output bit answered);
  longint limit;
  limit = cycle + bound;
  answered = 1'b0;
  while (cycle < limit && !answered) begin
    @(posedge clk);
    answered = is_load ? load_finished(id) : st_log.exists(id);
  end
endtask

// With the set above, an AMO, LR or CBO.ZERO of an absent line X fills the
// clean way and locks it. A load miss or an RFO of a line Y of the same set
// follows, and the home node holds both reads, then lets Y's Data go 0 to 14
// cycles behind X's, so that Y's fill pass meets X's lock. X's way is then the
// only clean one, and Y's fill must not take it. The operation must be
// answered DONE with the value of memory, X must not be released before that
// answer, a load of Y must return its value, and a later load of X must hit
// and return the operation's result. Then an LR's line is held off while
// sixteen load misses of its set fill with write-backs free, and must still hit,
// with the SC after them succeeding.
task automatic test_fill_spares_locked_line();
  localparam int ROUND_BOUND = 2000;
  localparam int HOLDOFF_LONG = 4000;
  st_op_e ops[3] = '{ST_OP_AMO, ST_OP_LR, ST_OP_CBO_ZERO};
  int target_set;
  int rounds;
  int spacing_seen[int];
  int closest;
  int farthest;
  bit holdoff_only;
  // The hold-off phase alone, as a short row
  holdoff_only = $test$plusargs("HOLDOFF_ONLY");
  amo_model_on();
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 40;
  watch_releases();
  rounds = 0;
  closest = -1;
  farthest = -1;
  target_set = urand(NUM_SETS);

  if (!holdoff_only) foreach (ops[o]) begin
    for (int follower = 0; follower < 2; follower++) begin
      for (int delay = 0; delay <= 14; delay++) begin
        paddr_t x_addr;
        paddr_t y_addr;
        longint x_line;
        longint y_line;
        longint since;
        longint limit;
        longint x_beat1;
        longint y_beat0;
        word_t x_value;
        word_t y_value;
        word_t operand;
        word_t expect_answer;
        word_t expect_word;
        logic [7:0] mask;
        amo_op_e code;
        int id_op;
        int id_follower;
        int id_y;
        int id_x;
        bit ready;
        bit answered;
        string what;

        one_clean_way(target_set, ready);
        if (!tb_ran(ready, "write-back buffer full")) begin
          home_hold_wback = 1'b0;
          release_watch = 1'b0;
          return;
        end

        x_addr = make_addr(fresh_tag(), target_set, urand(8));
        y_addr = make_addr(fresh_tag(), target_set, urand(8));
        x_line = line_key(x_addr);
        y_line = line_key(y_addr);
        x_value = edge_operand();
        y_value = rand64();
        set_home_word(x_addr, x_value);
        set_home_word(y_addr, y_value);

        // The operation's answer and the word it leaves, from the specification
        code = amo_op_e'(urand(int'(AMO_MAXU) + 1));
        mask = width_mask(x_addr, urand(2));
        operand = edge_operand();
        if (mask != 8'hff) operand = {operand[31:0], operand[31:0]};
        case (ops[o])
          ST_OP_AMO: begin
            expect_answer = amo_old_value(x_value, mask);
            expect_word = amo_new_word(code, x_value, operand, mask);
          end
          ST_OP_LR: begin
            expect_answer = amo_old_value(x_value, mask);
            expect_word = x_value;
          end
          default: begin
            expect_answer = '0;
            expect_word = '0;
          end
        endcase
        what = $sformatf("%s of line %h, %s of line %h released %0d cycles later",
                         ops[o].name(), x_line, follower ? "RFO" : "load", y_line, delay);

        // Both reads held at the home node, then let go in order
        since = cycle;
        home_hold_line[x_line] = 1'b1;
        home_hold_line[y_line] = 1'b1;
        if (ops[o] == ST_OP_CBO_ZERO) id_op = cbo(0, ops[o], x_addr);
        else id_op = seq_op(0, ops[o], x_addr, operand, mask, code);
        limit = cycle + ROUND_BOUND;
        while (!saw_request(0, x_line, REQ_READ_UNIQUE, since) && cycle < limit) tick();
        if (follower) id_follower = rfo(0, y_addr);
        else id_follower = ld(0, urand(NUM_LD_PORTS), y_addr);
        while (line_reads(0, y_line, since, cycle) == 0 && cycle < limit) tick();
        if (!tb_ran(cycle < limit, $sformatf("%s: both reads sent", what))) begin
          home_hold_line.delete();
          home_hold_wback = 1'b0;
          release_watch = 1'b0;
          return;
        end
        tick(home_l2_lat + 4);
        home_hold_line.delete(x_line);
        tick(delay);
        home_hold_line.delete(y_line);

        // A hang ends the test
        bounded_wait(id_op, 1'b0, ROUND_BOUND, answered);
        if (answered && !follower) bounded_wait(id_follower, 1'b1, ROUND_BOUND, answered);
        if (!tb_ran(answered, $sformatf("%s: answers within %0d cycles", what, ROUND_BOUND)))
        begin
          home_hold_wback = 1'b0;
          release_watch = 1'b0;
          return;
        end
        tick(40);
        rounds++;

        tb_check(store_status_is(id_op, STATUS_DONE), $sformatf(
                 "%s: answered %s", what, st_log[id_op].status.name()));
        if (ops[o] != ST_OP_CBO_ZERO)
          tb_check(st_log[id_op].data == expect_answer, $sformatf(
                   "%s: answered %h, memory held %h", what, st_log[id_op].data, expect_answer));
        foreach (release_seen[r])
          tb_check(!(release_seen[r].line == x_line && release_seen[r].at >= since &&
                     release_seen[r].at <= st_log[id_op].resp), $sformatf(
                   "%s: line %h released in %0d, the answer in %0d", what, x_line,
                   release_seen[r].at, st_log[id_op].resp));

        // Spacing of Y's first beat behind X's second
        x_beat1 = fill_done_at[0].exists(x_line) ? fill_done_at[0][x_line] : -1;
        y_beat0 = -1;
        foreach (ack_log[i])
          if (ack_log[i].cache == 0 && ack_log[i].line == y_line && ack_log[i].beat0 >= since &&
              y_beat0 < 0)
            y_beat0 = ack_log[i].beat0;
        if (x_beat1 >= since && y_beat0 > x_beat1) begin
          int spacing;
          spacing = int'(y_beat0 - x_beat1 - 1);
          spacing_seen[spacing] = 1;
          if (closest < 0 || spacing < closest) closest = spacing;
          if (spacing > farthest) farthest = spacing;
        end

        // Y's value, then a hit on X with the operation's result
        if (follower) begin
          id_y = ld(0, urand(NUM_LD_PORTS), y_addr);
          bounded_wait(id_y, 1'b1, ROUND_BOUND, answered);
        end else begin
          id_y = id_follower;
        end
        tb_check(ld_log.exists(id_y) && ld_log[id_y].status == STATUS_DONE &&
                 ld_log[id_y].data == y_value, $sformatf(
                 "%s: load of line %h answered %s %h, memory held %h", what, y_line,
                 ld_log.exists(id_y) ? ld_log[id_y].status.name() : "nothing",
                 ld_log.exists(id_y) ? ld_log[id_y].data : '0, y_value));
        since = cycle;
        id_x = ld(0, urand(NUM_LD_PORTS), x_addr);
        bounded_wait(id_x, 1'b1, ROUND_BOUND, answered);
        tb_check(ld_log.exists(id_x) && ld_log[id_x].status == STATUS_DONE &&
                 ld_log[id_x].data == expect_word &&
                 line_reads(0, x_line, since, cycle) == 0, $sformatf(
                 "%s: later load of line %h answered %s %h with %0d reads, expected %h from a hit",
                 what, x_line, ld_log.exists(id_x) ? ld_log[id_x].status.name() : "nothing",
                 ld_log.exists(id_x) ? ld_log[id_x].data : '0,
                 line_reads(0, x_line, since, cycle), expect_word));
      end
    end
  end
  home_hold_wback = 1'b0;
  wait_quiet();

  // Held-off line under a stream of fills of its set. Write-backs now go, so
  // every way is a victim but the held-off one, and the tree walks every way
  // within NUM_WAYS + 4 fills.
  apb_write(0, REG_LR_HOLDOFF, HOLDOFF_LONG);
  for (int round = 0; round < 6; round++) begin
    paddr_t x_addr;
    longint x_line;
    longint answer;
    longint since;
    word_t x_value;
    word_t sc_value;
    int id_lr;
    int id_sc;
    int id_x;
    int ids[$];
    bit answered;
    string what;
    x_addr = make_addr(fresh_tag(), target_set, urand(8));
    x_line = line_key(x_addr);
    x_value = rand64();
    set_home_word(x_addr, x_value);
    what = $sformatf("LR of line %h held off, round %0d", x_line, round);
    since = cycle;
    id_lr = lr(0, x_addr);
    bounded_wait(id_lr, 1'b0, ROUND_BOUND, answered);
    if (!tb_ran(answered, $sformatf("%s: LR answered within %0d cycles", what, ROUND_BOUND)))
      break;
    answer = st_log[id_lr].resp;
    tb_check(store_status_is(id_lr, STATUS_DONE) && st_log[id_lr].data == x_value, $sformatf(
             "%s: answered %s %h, memory held %h", what, st_log[id_lr].status.name(),
             st_log[id_lr].data, x_value));

    for (int i = 0; i < NUM_WAYS + 4; i++)
      ids.push_back(ld(0, i % NUM_LD_PORTS, make_addr(fresh_tag(), target_set, urand(8)), SIZE_D,
                       1'b0, cycle + 2 * i));
    foreach (ids[i]) begin
      bounded_wait(ids[i], 1'b1, ROUND_BOUND, answered);
      if (!answered) break;
    end
    if (!tb_ran(answered, $sformatf("%s: fills of the set within %0d cycles", what, ROUND_BOUND)))
      break;
    since = cycle;
    id_x = ld(0, urand(NUM_LD_PORTS), x_addr);
    bounded_wait(id_x, 1'b1, ROUND_BOUND, answered);
    if (!tb_ran(answered && cycle < answer + HOLDOFF_LONG - 2,
                $sformatf("%s: the stream within the hold-off", what)))
      break;
    tb_check(ld_log[id_x].status == STATUS_DONE && ld_log[id_x].data == x_value &&
             line_reads(0, x_line, since, cycle) == 0, $sformatf(
             "%s: load after %0d fills answered %s %h with %0d reads, expected %h from a hit",
             what, ids.size(), ld_log[id_x].status.name(), ld_log[id_x].data,
             line_reads(0, x_line, since, cycle), x_value));
    foreach (release_seen[r])
      tb_check(!(release_seen[r].line == x_line && release_seen[r].at >= answer &&
                 release_seen[r].at <= cycle), $sformatf(
               "%s: line %h released in %0d, in the hold-off from %0d", what, x_line,
               release_seen[r].at, answer));

    // The SC ends the hold-off and must find its reservation
    sc_value = rand64();
    id_sc = sc(0, x_addr, sc_value);
    bounded_wait(id_sc, 1'b0, ROUND_BOUND, answered);
    tb_check(answered && store_status_is(id_sc, STATUS_DONE) && st_log[id_sc].data == 0,
             $sformatf("%s: SC answered %s %0h", what,
                       answered ? st_log[id_sc].status.name() : "nothing",
                       answered ? st_log[id_sc].data : '0));
    wait_quiet();
    rounds++;
  end
  apb_write(0, REG_LR_HOLDOFF, 64);
  release_watch = 1'b0;

  figure("locked_fill_rounds", real'(rounds), "rounds");
  figure("locked_fill_closest_spacing", real'(closest), "cycles");
  figure("locked_fill_farthest_spacing", real'(farthest), "cycles");
  figure("locked_fill_spacings", real'(spacing_seen.num()), "values");
  tb_check(holdoff_only || (closest == 0 && farthest >= 12), $sformatf(
           "second fills came %0d to %0d cycles behind the first, not 0 to 12", closest, farthest));
endtask

`MDL_TEST("corrected_load_tlb", test_corrected_load_tlb())
`MDL_TEST("merged_loads_before_compack", test_merged_loads_before_compack())
`MDL_TEST("pending_store_behind_writeback", test_pending_store_behind_writeback())
`MDL_TEST("stores_behind_ordered_retry", test_stores_behind_ordered_retry())
`MDL_TEST("victim_under_merged_loads", test_victim_under_merged_loads())
`MDL_TEST("fill_spares_locked_line", test_fill_spares_locked_line())
