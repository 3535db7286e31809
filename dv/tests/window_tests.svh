// Correction windows of the miss path: misses that meet each other, reclaims,
// retirements, write-back releases and adoptions between the MSHR search and the
// decision. The reference model checks every load, and the home node checks that
// no line and no ID has two requests outstanding.

// Demand loads to new lines whose Data the home node holds, one entry each
task automatic hold_demands(int count, output paddr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_addr(fresh_tag(), urand(64), 0));
    home_hold_line[line_key(lines[i])] = 1'b1;
    void'(ld(0, i % 3, lines[i] | paddr_t'(8 * urand(8))));
  end
endtask

// RFOs to new lines whose Data the home node holds
task automatic hold_rfos(int count, output paddr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_addr(fresh_tag(), urand(64), 0));
    home_hold_line[line_key(lines[i])] = 1'b1;
    void'(rfo(0, lines[i]));
  end
endtask

function automatic void check_one_read(paddr_t addr, longint since, string what);
  tb_check(reads_since(0, line_key(addr), since) == 1, $sformatf(
           "%s: line %h has %0d reads", what, line_key(addr), reads_since(0, line_key(addr), since)));
endfunction

function automatic void check_done(int id, string what);
  tb_check(ld_log.exists(id) && ld_log[id].status == STATUS_DONE, $sformatf(
           "%s: load id %0d answered %s", what, id, ld_log.exists(id) ? ld_log[id].status.name() :
           "nothing"));
endfunction

// ---------------------------------------------------------------------------
// Two misses to one new line
// ---------------------------------------------------------------------------

// Two lanes miss on one new line in the same cycle or one to three cycles apart:
// pairs of load ports, all three load ports, and a load with a store. One read.
task automatic test_window_same_line_misses();
  home_lat_mode = 0;
  prefetcher_off();
  for (int round = 0; round < 48; round++) begin
    paddr_t target;
    longint since;
    longint at;
    int gap;
    int pair;
    int ids[$];
    int store_id;
    string what;
    gap = round % 4;
    pair = (round / 4) % 4;
    what = $sformatf("round %0d, %0d cycles apart", round, gap);
    target = make_addr(fresh_tag(), urand(64), 0);
    since = cycle;
    at = cycle + 3;
    store_id = -1;
    case (pair)
      0, 1, 2: begin
        ids.push_back(ld(0, pair, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at));
        ids.push_back(ld(0, (pair + 1) % 3, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + gap));
        if (round >= 24)
          ids.push_back(ld(0, (pair + 2) % 3, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + gap));
      end
      default: begin
        ids.push_back(ld(0, round % 3, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + gap));
        store_id = st(0, target | paddr_t'(8 * urand(8)), rand64(), 8'hff, at);
      end
    endcase
    wait_quiet();
    check_one_read(target, since, what);
    foreach (ids[i]) check_done(ids[i], what);
    if (store_id >= 0)
      tb_check(st_log[store_id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                                 st_log[store_id].status.name()));
  end
endtask

// ---------------------------------------------------------------------------
// Two new lines and one entry left
// ---------------------------------------------------------------------------

// All entries but one hold demands, or all but one hold demands and the last a
// prefetch. Two demands to different new lines come in the same or consecutive
// cycles, so that both would pick the same index. One takes the entry and the
// other goes to the retry queue with one untracked read (reclaim mode) or none
// (standard mode). Each line is read once and no ID is used twice.
task automatic window_last_entry(bit reclaimable);
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  for (int round = 0; round < 24; round++) begin
    paddr_t fillers[$];
    paddr_t prefetch[$];
    paddr_t first;
    paddr_t second;
    longint since;
    longint at;
    int gap;
    int mode;
    int ids[2];
    int reclaims_before;
    int reclaims_after;
    int sent;
    string what;
    gap = round % 3;
    mode = (round % 6 < 3) ? 3 : 0;
    what = $sformatf("%s entry left, mode %0d, %0d cycles apart", reclaimable ? "prefetch" : "free",
                     mode, gap);
    apb_write(0, REG_MODE, 32'(mode));
    read_counter(0, CNT_RECLAIM, reclaims_before);
    since = cycle;
    if (reclaimable) begin
      hold_rfos(1, prefetch);
      wait_reads(0, line_key(prefetch[0]), since, 1);
    end
    hold_demands(MSHR_ENTRIES - 1, fillers);
    tick(40);
    first = make_addr(fresh_tag(), urand(64), 0);
    second = make_addr(fresh_tag(), urand(64), 0);
    home_hold_line[line_key(first)] = 1'b1;
    home_hold_line[line_key(second)] = 1'b1;
    at = cycle + 3;
    ids[0] = ld(0, round % 3, first, SIZE_D, 1'b0, at);
    ids[1] = ld(0, (round + 1) % 3, second, SIZE_D, 1'b0, at + gap);
    tick(40);
    sent = reads_since(0, line_key(first), since) + reads_since(0, line_key(second), since);
    if (mode == 3)
      tb_check(sent == 2, $sformatf("%s: %0d reads for the two demands", what, sent));
    else
      tb_check(sent == (reclaimable ? 0 : 1), $sformatf("%s: %0d reads for the two demands", what,
                                                        sent));
    home_hold_line.delete();
    wait_quiet();
    check_one_read(first, since, what);
    check_one_read(second, since, what);
    foreach (ids[i]) check_done(ids[i], what);
    foreach (prefetch[i]) check_one_read(prefetch[i], since, what);
    read_counter(0, CNT_RECLAIM, reclaims_after);
    tb_check(reclaims_after - reclaims_before == ((reclaimable && mode == 3) ? 1 : 0), $sformatf(
             "%s: %0d reclaims", what, reclaims_after - reclaims_before));
  end
  apb_write(0, REG_MODE, 32'(3));
endtask

// ---------------------------------------------------------------------------
// A miss to the line of a prefetch that was just reclaimed
// ---------------------------------------------------------------------------

// Every entry holds a sent RFO. A demand to a new line reclaims the lowest entry,
// which after reset holds the first RFO, and loads of the first RFO lines come
// one cycle before to three after it. They merge into the entry or adopt its
// untracked read, and nothing is read twice.
task automatic test_window_miss_after_reclaim();
  for (int round = 0; round < 15; round++) begin
    paddr_t rfo_lines[$];
    paddr_t demand;
    longint since;
    longint at;
    int gap;
    int ids[$];
    int reclaims;
    string what;
    gap = round % 5 - 1;
    what = $sformatf("round %0d, loads %0d cycles after the reclaiming demand", round, gap);
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
    since = cycle;
    hold_rfos(MSHR_ENTRIES, rfo_lines);
    tick(2 * MSHR_ENTRIES + 20);
    demand = make_addr(fresh_tag(), urand(64), 0);
    at = cycle + 3;
    ids.push_back(ld(0, 0, demand, SIZE_D, 1'b0, at));
    for (int k = 0; k < 3; k++) begin
      ids.push_back(ld(0, 1 + k % 2, rfo_lines[k] | paddr_t'(8 * urand(8)), SIZE_D, 1'b0,
                       at + gap + k / 2));
      ids.push_back(ld(0, 0, rfo_lines[k] | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + gap + 2 + k));
    end
    tick(40);
    home_hold_line.delete();
    wait_quiet();
    foreach (ids[i]) check_done(ids[i], what);
    check_one_read(demand, since, what);
    foreach (rfo_lines[i]) check_one_read(rfo_lines[i], since, what);
    read_counter(0, CNT_RECLAIM, reclaims);
    tb_check(reclaims == 1, $sformatf("%s: %0d reclaims for one demand", what, reclaims));
  end
endtask

// ---------------------------------------------------------------------------
// A miss meeting the retirement of its line's entry and ID
// ---------------------------------------------------------------------------

// Loads of a line come at swept offsets across the arrival of its fill, the
// retirement of its entry and the CompAck that frees its ID. The read is a load
// miss's or, in the last two rounds, an untracked RFO's. In every other round
// the request channel is held for a while after the fill, so the ID stays in
// use after the entry has retired. The line is installed, so it is read once.
task automatic test_window_miss_meets_retire();
  int arrival;
  home_lat_mode = 0;
  prefetcher_off();
  calibrate_fill(arrival);
  for (int round = 0; round < 4; round++) begin
    apb_write(0, REG_WATERMARK, round < 2 ? 32'((MSHR_ENTRIES * 7) / 10) : 32'h0);
    for (int d = arrival - 4; d <= arrival + 20; d++) begin
      paddr_t target;
      longint since;
      longint at;
      int ids[$];
      string what;
      what = $sformatf("loads %0d cycles after the %s%s", d, round < 2 ? "miss" : "untracked RFO",
                       round % 2 ? ", CompAck held" : "");
      target = make_addr(fresh_tag(), urand(64), 0);
      since = cycle;
      at = cycle + 3;
      if (round < 2) ids.push_back(ld(0, 0, target, SIZE_D, 1'b0, at));
      else void'(rfo(0, target, at));
      ids.push_back(ld(0, 1, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + d));
      ids.push_back(ld(0, 2, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + d + 1));
      ids.push_back(ld(0, 0, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + d + 3));
      if (round % 2) begin
        while (cycle < at + arrival) tick();
        home_req_bp_pct = 100;
        tick(12);
        home_req_bp_pct = 0;
      end
      wait_quiet();
      foreach (ids[i]) check_done(ids[i], what);
      check_one_read(target, since, what);
    end
  end
endtask

// ---------------------------------------------------------------------------
// Reclaims around a prefetch's header and first beat
// ---------------------------------------------------------------------------

// Header sweep: credits are withheld, so every entry holds an unsent RFO. One
// credit lets the first RFO's header leave, and a demand to a new line comes at
// a swept offset from it. The demand reclaims an unsent prefetch, which never
// sends, or the sent one, which goes on untracked, or the entry whose header is
// leaving is passed over. Beat sweep: every RFO is sent and held, the first
// one's Data is let go and the demand comes at a swept offset from its first
// beat. A beat in the cycle of the decision keeps the entry.
task automatic test_window_reclaim_sweep();
  for (int phase = 0; phase < 2; phase++) begin
    int nearest;
    int farthest;
    nearest  = 1 << 20;
    farthest = -(1 << 20);
    for (int d = -6; d <= 6; d++) begin
      paddr_t rfo_lines[$];
      paddr_t demand;
      longint since;
      longint mark;
      int id;
      int reclaims;
      int rfo_reads;
      string what;
      what = $sformatf("%s sweep, demand %0d cycles after the %s", phase ? "beat" : "header", d,
                       phase ? "release of the Data" : "credit");
      home_credits = phase ? 16 : 0;
      home_credit_hold = !phase;
      restart();
      prefetcher_off();
      home_lat_mode = 0;
      apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
      since = cycle;
      hold_rfos(MSHR_ENTRIES, rfo_lines);
      tick(2 * MSHR_ENTRIES + 20);
      demand = make_addr(fresh_tag(), urand(64), 0);
      if (phase == 0) begin
        tb_check(count_requests(0, REQ_READ_UNIQUE, since) == 0, $sformatf(
                 "%s: a header left without a credit", what));
        mark = cycle + 8;
        id = ld(0, 0, demand, SIZE_D, 1'b0, mark + d);
        while (cycle < mark) tick();
        u_home.credits_init[0] = 1;
        tick(30);
        u_home.credits_init[0] = 20;
        home_credit_hold = 1'b0;
      end else begin
        mark = cycle + 8;
        id = ld(0, 0, demand, SIZE_D, 1'b0, mark + d);
        void'(ld(0, 1, rfo_lines[0] | 8, SIZE_D, 1'b0, mark + d + 1));
        while (cycle < mark) tick();
        home_hold_line.delete(line_key(rfo_lines[0]));
        tick(30);
      end
      home_hold_line.delete();
      wait_quiet();
      check_done(id, what);
      check_one_read(demand, since, what);
      rfo_reads = 0;
      foreach (rfo_lines[i]) begin
        int reads;
        reads = reads_since(0, line_key(rfo_lines[i]), since);
        rfo_reads += reads;
        tb_check(reads <= 1, $sformatf("%s: RFO line %0d read %0d times", what, i, reads));
      end
      read_counter(0, CNT_RECLAIM, reclaims);
      tb_check(reclaims == 1, $sformatf("%s: %0d reclaims for one demand", what, reclaims));
      // An unsent prefetch that was reclaimed is never sent
      if (phase == 0)
        tb_check(rfo_reads == MSHR_ENTRIES || rfo_reads == MSHR_ENTRIES - 1, $sformatf(
                 "%s: %0d RFO reads", what, rfo_reads));
      else
        tb_check(rfo_reads == MSHR_ENTRIES, $sformatf("%s: %0d RFO reads", what, rfo_reads));
      // Where the demand's S3 fell against the header or the first beat
      begin
        longint event_at;
        int offset;
        event_at = -1;
        if (phase == 0) event_at = read_after(0, line_key(rfo_lines[0]), mark);
        else
          foreach (ack_log[i])
            if (ack_log[i].line == line_key(rfo_lines[0]) && ack_log[i].beat0 >= mark) event_at = ack_log[i].beat0;
        tb_check(event_at >= 0, $sformatf("%s: no %s for the first RFO", what, phase ? "beat" : "header"));
        offset = int'(ld_log[id].accept + 3 - event_at);
        if (event_at >= 0 && offset < nearest) nearest = offset;
        if (event_at >= 0 && offset > farthest) farthest = offset;
      end
      for (int i = 0; i < 3; i++) void'(ld(0, i, rfo_lines[i] | paddr_t'(8 * i)));
      wait_quiet();
    end
    figure(phase ? "reclaim_sweep_beat_first" : "reclaim_sweep_header_first", real'(nearest),
           "cycles from the event to the demand's S3");
    figure(phase ? "reclaim_sweep_beat_last" : "reclaim_sweep_header_last", real'(farthest),
           "cycles from the event to the demand's S3");
    tb_check(nearest < 0 && farthest > 0, $sformatf(
             "the %s sweep ran from %0d to %0d cycles, not across the event", phase ? "beat" : "header",
             nearest, farthest));
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
endtask

// ---------------------------------------------------------------------------
// A load that finds its line in the write-back buffer as the slot is released
// ---------------------------------------------------------------------------

// A dirty line is evicted and its WbAck held. A load of the line then waits on
// the write-back buffer, and the WbAck is let go at a swept offset from the
// load's acceptance, so that the slot is released around the load's search and
// decision. The load is answered with the written-back data from a read that
// leaves after the WbAck.
task automatic test_window_wb_ack_release();
  int nearest;
  int farthest;
  home_lat_mode = 0;
  prefetcher_off();
  nearest  = 1 << 20;
  farthest = -(1 << 20);
  for (int d = -4; d <= 12; d++) begin
    paddr_t target;
    longint line;
    longint since;
    longint at;
    longint acked_at;
    bit written_back;
    int id;
    int word;
    req_rec_t reads[$];
    string what;
    what = $sformatf("WbAck released %0d cycles after the load", d);
    target = make_addr(fresh_tag(), urand(64), 0);
    line = line_key(target);
    word = urand(8);
    warm(0, target | paddr_t'(8 * word), 1'b1);
    wait_quiet();
    since = cycle;
    home_hold_wback = 1'b1;
    evict_by_loads(0, target, since, written_back);
    tb_check(written_back, $sformatf("%s: the dirty line was never written back", what));
    if (!written_back) begin
      home_hold_wback = 1'b0;
      continue;
    end
    tick(10);
    since = cycle;
    at = cycle + 3;
    id = ld(0, d % 3 < 0 ? 0 : d % 3, target | paddr_t'(8 * word), SIZE_D, 1'b0, at);
    acked_at = -1;
    while (cycle < at + d) tick();
    home_hold_wback = 1'b0;
    for (int t = 0; t < 400 && acked_at < 0; t++) begin
      @(posedge clk);
      if (rsp_valid[0] && rsp_ready[0] && rsp[0].op == RSP_WB_ACK && longint'(rsp[0].line) == line)
        acked_at = cycle;
    end
    wait_load(id);
    wait_quiet();
    check_done(id, what);
    tb_check(acked_at >= 0, $sformatf("%s: no WbAck seen", what));
    reads_of(0, line, since, reads);
    tb_check(reads.size() == 1, $sformatf("%s: %0d reads", what, reads.size()));
    if (reads.size() > 0 && acked_at >= 0)
      tb_check(reads[0].at > acked_at, $sformatf("%s: read in %0d, WbAck in %0d", what, reads[0].at,
                                                 acked_at));
    if (acked_at >= 0) begin
      int offset;
      offset = int'(ld_log[id].accept + 3 - acked_at);
      if (offset < nearest) nearest = offset;
      if (offset > farthest) farthest = offset;
    end
  end
  figure("wb_ack_sweep_first", real'(nearest), "cycles from the WbAck to the load's S3");
  figure("wb_ack_sweep_last", real'(farthest), "cycles from the WbAck to the load's S3");
  tb_check(nearest < 0 && farthest > 0, $sformatf(
           "the WbAck sweep ran from %0d to %0d cycles, not across the load's S3", nearest, farthest));
endtask

// ---------------------------------------------------------------------------
// Adoption of an untracked read in the window
// ---------------------------------------------------------------------------

// An RFO above the watermark sends an untracked read, and loads of its line come
// at offsets from one cycle before the RFO to well after its header, so that
// some search before the ID is taken and some decide as it is. In every other
// round the header waits for a credit. One read per line.
task automatic test_window_adopt_untracked();
  for (int round = 0; round < 2; round++) begin
    int nearest;
    int farthest;
    nearest  = 1 << 20;
    farthest = -(1 << 20);
    for (int d = -2; d <= 12; d++) begin
      paddr_t target;
      longint since;
      longint at;
      int ids[$];
      string what;
      what = $sformatf("loads %0d cycles after the RFO%s", d, round ? ", credits held" : "");
      if (round && d == -2) begin
        home_credits = 0;
        home_credit_hold = 1'b1;
        restart();
      end
      prefetcher_off();
      home_lat_mode = 0;
      apb_write(0, REG_WATERMARK, 32'h0);
      target = make_addr(fresh_tag(), urand(64), 0);
      since = cycle;
      at = cycle + 4;
      void'(rfo(0, target, at));
      ids.push_back(ld(0, 0, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + d));
      ids.push_back(ld(0, 1, target | paddr_t'(8 * urand(8)), SIZE_D, 1'b0, at + d + 1));
      if (round) begin
        while (cycle < at + d + 6) tick();
        u_home.credits_init[0] += 2;
      end
      wait_quiet();
      foreach (ids[i]) check_done(ids[i], what);
      check_one_read(target, since, what);
      // A load that decides first sends READ_SHARED, and the RFO then sends nothing
      if (d > 0)
        tb_check(saw_request(0, line_key(target), REQ_READ_UNIQUE, since), $sformatf(
                 "%s: the RFO sent no READ_UNIQUE", what));
      if (read_after(0, line_key(target), since) >= 0) begin
        int offset;
        offset = int'(ld_log[ids[0]].accept + 3 - read_after(0, line_key(target), since));
        if (offset < nearest) nearest = offset;
        if (offset > farthest) farthest = offset;
      end
    end
    figure(round ? "adopt_sweep_credits_held_first" : "adopt_sweep_first", real'(nearest),
           "cycles from the read header to the load's S3");
    figure(round ? "adopt_sweep_credits_held_last" : "adopt_sweep_last", real'(farthest),
           "cycles from the read header to the load's S3");
    tb_check(nearest < 0 && farthest > 0, $sformatf(
             "the adoption sweep ran from %0d to %0d cycles, not across the read header", nearest,
             farthest));
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
endtask

// ---------------------------------------------------------------------------
// Allocation latency with every entry held by a prefetch
// ---------------------------------------------------------------------------

// The allocation itself is not seen at the ports, so it is measured through the
// read it sends. A demand to a new line with a free entry is written into its
// entry at the S3/S4 edge, one cycle after its S2 tag result. A demand that
// reclaims is allocated that one cycle plus the delay of its read over the
// free-entry read, measured from acceptance. Rounds have one, two and three
// reclaiming demands in one cycle.
localparam int FREE_ENTRY_ALLOC = 1;
localparam int ALLOC_LIMIT = 2;

task automatic test_reclaim_alloc_latency();
  int free_latency[3];
  int worst;
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));

  // Free-entry read latencies, for one to three misses in a cycle
  for (int n = 1; n <= 3; n++) begin
    paddr_t lines[3];
    int ids[3];
    int order[$];
    longint at;
    at = cycle + 3;
    for (int p = 0; p < n; p++) begin
      lines[p] = make_addr(fresh_tag(), 16 + p, 0);
      ids[p] = ld(0, p, lines[p], SIZE_D, 1'b0, at);
    end
    wait_quiet();
    for (int p = 0; p < n; p++) order.push_back(int'(first_request(0, lines[p], 0) - ld_log[ids[p]].accept));
    order.sort();
    free_latency[n-1] = order[n-1];
  end
  figure("free_entry_read_latency", real'(free_latency[0]), "cycles from acceptance");

  worst = 0;
  for (int round = 0; round < 12; round++) begin
    paddr_t rfo_lines[$];
    paddr_t lines[3];
    int ids[3];
    int order[$];
    int n;
    int reclaims_before;
    int reclaims_after;
    longint at;
    n = 1 + round % 3;
    read_counter(0, CNT_RECLAIM, reclaims_before);
    hold_rfos(MSHR_ENTRIES, rfo_lines);
    tick(2 * MSHR_ENTRIES + 20);
    at = cycle + 3;
    for (int p = 0; p < n; p++) begin
      lines[p] = make_addr(fresh_tag(), 20 + p, 0);
      ids[p] = ld(0, p, lines[p], SIZE_D, 1'b0, at);
    end
    tick(40);
    home_hold_line.delete();
    wait_quiet();
    read_counter(0, CNT_RECLAIM, reclaims_after);
    tb_check(reclaims_after - reclaims_before == n, $sformatf(
             "%0d reclaims for %0d demands with every entry a prefetch", reclaims_after - reclaims_before, n));
    for (int p = 0; p < n; p++) begin
      tb_check(first_request(0, lines[p], 0) >= 0, $sformatf("reclaiming demand %0d sent no read", p));
      order.push_back(int'(first_request(0, lines[p], 0) - ld_log[ids[p]].accept));
    end
    order.sort();
    if (FREE_ENTRY_ALLOC + order[n-1] - free_latency[n-1] > worst)
      worst = FREE_ENTRY_ALLOC + order[n-1] - free_latency[n-1];
  end
  figure("demand_alloc_latency_all_prefetch", real'(worst), "cycles from the tag result");
  tb_check(worst <= ALLOC_LIMIT, $sformatf(
           "a demand with every entry a prefetch allocated %0d cycles after its tag result", worst));
endtask

// ---------------------------------------------------------------------------
// A reclaim while another lane hits on the reclaimable entry's line
// ---------------------------------------------------------------------------

// A line is held in S and an RFO to it holds the only prefetch entry, with its
// READ_UNIQUE sent and its Data held. Demands hold the other entries. A demand to
// a new line then reclaims the RFO's entry while loads on the other two ports hit
// the S copy, with their S3 from two cycles before to two after the demand's.
// The hits must not keep the entry from the reclaim, so the demand is allocated
// within the 2 cycles of the requirement, and the RFO's read goes on untracked.
// The hits read other banks than the demand (word 0). A hit in the same bank
// and cycle can win the bank slot and make the demand replay, which puts its
// tag result two cycles later than the latency count assumes.
task automatic test_window_reclaim_lane_hit();
  int free_latency;
  int worst;
  worst = 0;
  for (int round = 0; round < 10; round++) begin
    paddr_t shared_line;
    paddr_t demand;
    paddr_t fillers[$];
    longint since;
    longint at;
    int gap;
    int port;
    int id;
    int hit_ids[$];
    int reclaims;
    int latency;
    string what;
    gap = round % 5 - 2;
    port = round % NUM_LD_PORTS;
    what = $sformatf("hits %0d cycles after the reclaiming demand on port %0d", gap, port);
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));

    // Read latency of a demand with a free entry
    if (round == 0) begin
      demand = make_addr(fresh_tag(), 20, 0);
      id = ld(0, port, demand);
      wait_quiet();
      free_latency = int'(first_request(0, demand, 0) - ld_log[id].accept);
      figure("free_entry_read_latency", real'(free_latency), "cycles from acceptance");
    end

    // The S copy and its RFO, then the demands
    shared_line = make_addr(fresh_tag(), 30, 0);
    home_grant_shared = 1'b1;
    warm(0, shared_line);
    wait_quiet();
    home_grant_shared = 1'b0;
    since = cycle;
    home_hold_line[line_key(shared_line)] = 1'b1;
    void'(rfo(0, shared_line));
    wait_reads(0, line_key(shared_line), since, 1);
    tb_check(saw_request(0, line_key(shared_line), REQ_READ_UNIQUE, since), $sformatf(
             "%s: the RFO to the S line sent no READ_UNIQUE", what));
    hold_demands(MSHR_ENTRIES - 1, fillers);
    tick(40);

    // The reclaiming demand and the hits
    demand = make_addr(fresh_tag(), 21, 0);
    home_hold_line[line_key(demand)] = 1'b1;
    at = cycle + 4;
    id = ld(0, port, demand, SIZE_D, 1'b0, at);
    for (int p = 0; p < NUM_LD_PORTS; p++)
      if (p != port)
        hit_ids.push_back(ld(0, p, shared_line | paddr_t'(8 * (p + 1)), SIZE_D, 1'b0, at + gap));
    tick(40);
    home_hold_line.delete();
    wait_quiet();
    check_done(id, what);
    foreach (hit_ids[i]) begin
      check_done(hit_ids[i], what);
      tb_check(ld_log[hit_ids[i]].accept - ld_log[id].accept == gap, $sformatf(
               "%s: a hit was accepted %0d cycles after the demand", what,
               ld_log[hit_ids[i]].accept - ld_log[id].accept));
    end
    check_one_read(demand, since, what);
    check_one_read(shared_line, since, what);
    read_counter(0, CNT_RECLAIM, reclaims);
    tb_check(reclaims == 1, $sformatf("%s: %0d reclaims for one demand", what, reclaims));
    latency = FREE_ENTRY_ALLOC + int'(first_request(0, demand, since) - ld_log[id].accept) -
        free_latency;
    if (latency > worst) worst = latency;
    tb_check(latency <= ALLOC_LIMIT, $sformatf(
             "%s: the demand allocated %0d cycles after its tag result", what, latency));
  end
  figure("demand_alloc_latency_lane_hit", real'(worst), "cycles from the tag result");
endtask

// ---------------------------------------------------------------------------
// RFOs deciding with other misses
// ---------------------------------------------------------------------------

// An RFO accepted in cycle t is decided in t+3. It finds no miss port when the
// demands decided in that cycle, and for store port 1 the RFO of port 0, take
// all three.
function automatic bit rfo_port_drop_allowed(int id);
  longint accept;
  int taken;
  accept = st_log[id].accept;
  taken = 0;
  foreach (ld_log[i]) if (ld_log[i].cache == 0 && ld_log[i].accept == accept) taken++;
  if (st_log[id].port == 1)
    foreach (st_log[i])
      if (st_log[i].op == ST_OP_RFO && st_log[i].port == 0 && st_log[i].accept == accept) taken++;
  return taken >= NUM_LD_PORTS;
endfunction

localparam int ONESHOT_PLACES = 4;

// The one-shot queue holds an untracked read from its decision until its header
// is valid, and a place freed in a cycle can be used in that cycle. We take the
// header's transfer as its first valid cycle, since the home node does not hold
// the request channel here, and count a header of the decision cycle as still
// held, which allows a drop one cycle early rather than fail a right one.
function automatic bit rfo_queue_drop_allowed(int id, int rfo_ids[$], paddr_t rfo_lines[$],
                                              longint since);
  longint decided;
  int held;
  decided = st_log[id].accept + 3;
  held = 0;
  foreach (rfo_ids[i]) begin
    longint other;
    longint header;
    if (rfo_ids[i] == id) continue;
    other = st_log[rfo_ids[i]].accept + 3;
    header = read_after(0, line_key(rfo_lines[i]), since);
    if (header < 0 || header < decided) continue;
    if (other < decided || (other == decided && st_log[rfo_ids[i]].port < st_log[id].port)) held++;
  end
  return held >= ONESHOT_PLACES;
endfunction

// Every RFO sends one read or is counted once in CNT_PF_DROP, and it is dropped
// only for a missing miss port or, where its read is untracked, a full one-shot
// queue
task automatic check_rfo_round(int rfo_ids[$], paddr_t rfo_lines[$], longint since,
                               int drops_before, bit untracked, string what);
  int drops_after;
  int missing;
  missing = 0;
  foreach (rfo_lines[i]) begin
    int reads;
    reads = reads_since(0, line_key(rfo_lines[i]), since);
    tb_check(reads <= 1, $sformatf("%s: RFO %0d read %0d times", what, i, reads));
    tb_check(st_log.exists(rfo_ids[i]) && st_log[rfo_ids[i]].status == STATUS_DONE, $sformatf(
             "%s: RFO %0d not answered DONE", what, i));
    if (reads == 0 && st_log.exists(rfo_ids[i])) begin
      missing++;
      tb_check(rfo_port_drop_allowed(rfo_ids[i]) ||
               (untracked && rfo_queue_drop_allowed(rfo_ids[i], rfo_ids, rfo_lines, since)),
               $sformatf("%s: RFO %0d on store port %0d accepted in %0d dropped with a miss port and %s",
                         what, i, st_log[rfo_ids[i]].port, st_log[rfo_ids[i]].accept,
                         untracked ? "a place in the one-shot queue" : "an entry"));
    end
  end
  read_counter(0, CNT_PF_DROP, drops_after);
  tb_check(drops_after - drops_before == missing, $sformatf(
           "%s: CNT_PF_DROP rose by %0d for %0d RFOs that sent nothing", what,
           drops_after - drops_before, missing));
endtask

// An RFO to a new line comes in the cycle of three load misses or near it, with
// an entry to take (below the watermark, or with fifteen load misses and the
// watermark at the entry count), or RFOs come two a cycle above the watermark,
// so that their untracked reads queue for the request channel. The last rounds
// present an RFO with the first of fifteen held load misses right after reset.
task automatic test_window_rfo_misses();
  int dropped;
  home_lat_mode = 0;
  prefetcher_off();
  dropped = 0;
  for (int round = 0; round < 39; round++) begin
    paddr_t rfo_lines[$];
    paddr_t fillers[$];
    int rfo_ids[$];
    int drops_before;
    longint since;
    longint at;
    int gap;
    bit untracked;
    string what;
    gap = round % 3 - 1;
    untracked = 1'b0;
    if (round >= 36) begin
      what = $sformatf("RFO with fifteen held load misses after reset, round %0d", round - 36);
      restart();
      prefetcher_off();
      apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
    end
    read_counter(0, CNT_PF_DROP, drops_before);
    since = cycle;
    at = cycle + 3;
    if (round >= 36) begin
      hold_rfos(1, rfo_lines);
      rfo_ids.push_back(next_id - 1);
      hold_demands(MSHR_ENTRIES - 1, fillers);
      tick(60);
      home_hold_line.delete();
    end else if (round >= 24) begin
      what = $sformatf("RFO %0d cycles after the first of five cycles of three load misses%s", gap,
                       round >= 30 ? ", their Data held" : "");
      apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
      rfo_lines.push_back(make_addr(fresh_tag(), urand(64), 0));
      rfo_ids.push_back(rfo(0, rfo_lines[0], at + gap));
      for (int i = 0; i < 15; i++) begin
        paddr_t addr;
        addr = make_addr(fresh_tag(), urand(64), 0);
        if (round >= 30) home_hold_line[line_key(addr)] = 1'b1;
        void'(ld(0, i % 3, addr, SIZE_D, 1'b0, at + i / 3));
      end
      if (round >= 30) begin
        tick(60);
        home_hold_line.delete();
      end
    end else if (round < 12) begin
      what = $sformatf("RFO %0d cycles after three load misses", gap);
      apb_write(0, REG_WATERMARK, 32'((MSHR_ENTRIES * 7) / 10));
      rfo_lines.push_back(make_addr(fresh_tag(), urand(64), 0));
      rfo_ids.push_back(rfo(0, rfo_lines[0], at + gap));
      for (int p = 0; p < NUM_LD_PORTS; p++) void'(ld(0, p, make_addr(fresh_tag(), urand(64), 0),
                                                      SIZE_D, 1'b0, at));
    end else begin
      what = $sformatf("two RFOs a cycle above the watermark, %0d pairs", 2 + gap);
      untracked = 1'b1;
      apb_write(0, REG_WATERMARK, 32'h0);
      for (int i = 0; i < 2 * (2 + gap); i++) begin
        rfo_lines.push_back(make_addr(fresh_tag(), urand(64), 0));
        rfo_ids.push_back(rfo(0, rfo_lines[i], at + i / 2));
      end
    end
    wait_quiet();
    check_rfo_round(rfo_ids, rfo_lines, since, drops_before, untracked, what);
    foreach (rfo_lines[i]) if (reads_since(0, line_key(rfo_lines[i]), since) == 0) dropped++;
  end
  figure("window_rfo_misses_dropped", real'(dropped), "RFOs");
endtask

// ---------------------------------------------------------------------------
// A prefetch-class miss at the untracked limit, just after an adoption
// ---------------------------------------------------------------------------

// Thirty-two RFOs above the watermark hold every untracked ID the specification
// allows, and a thirty-third is dropped. A load then adopts one of the untracked
// reads, and an RFO to a new line is decided one, two or four cycles after that
// adoption. With 31 untracked IDs left it must go out untracked in the reclaim
// mode and as READ_L2 in the Homeless mode.
localparam int UNTRACKED_LIMIT = 32;

task automatic test_window_adopt_at_limit();
  int modes[2] = '{3, 1};
  int offsets[3] = '{1, 2, 4};
  for (int round = 0; round < 6; round++) begin
    paddr_t rfo_lines[$];
    paddr_t extra;
    paddr_t probe;
    longint since;
    longint at;
    int mode;
    int offset;
    int load_id;
    int probe_id;
    int drops_before;
    int drops_after;
    int sent;
    req_rec_t reads[$];
    string what;
    mode = modes[round % 2];
    offset = offsets[round / 2];
    what = $sformatf("mode %0d, RFO decided %0d cycles after the adoption", mode, offset);
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_WATERMARK, 32'h0);
    apb_write(0, REG_MODE, 32'h3);

    // Every untracked ID in use, one RFO every other cycle so that none waits long
    since = cycle;
    at = cycle + 3;
    for (int i = 0; i < UNTRACKED_LIMIT; i++) begin
      rfo_lines.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(rfo_lines[i])] = 1'b1;
      void'(rfo(0, rfo_lines[i], at + 2 * i));
    end
    tick(2 * UNTRACKED_LIMIT + 30);
    sent = 0;
    foreach (rfo_lines[i]) sent += reads_since(0, line_key(rfo_lines[i]), since);
    tb_check(sent == UNTRACKED_LIMIT, $sformatf("%s: %0d of %0d RFOs sent their read", what, sent,
                                                UNTRACKED_LIMIT));
    read_counter(0, CNT_PF_DROP, drops_before);
    extra = make_addr(fresh_tag(), 40, 0);
    wait_store(rfo(0, extra));
    tick(10);
    read_counter(0, CNT_PF_DROP, drops_after);
    tb_check(reads_since(0, line_key(extra), since) == 0 && drops_after == drops_before + 1,
             $sformatf("%s: an RFO past the limit sent %0d reads and counted %0d drops", what,
                       reads_since(0, line_key(extra), since), drops_after - drops_before));
    apb_write(0, REG_MODE, 32'(mode));

    // The adoption, then the RFO
    probe = make_addr(fresh_tag(), 41, 0);
    home_hold_line[line_key(probe)] = 1'b1;
    at = cycle + 4;
    load_id = ld(0, 0, rfo_lines[5] | 8, SIZE_D, 1'b0, at);
    probe_id = rfo(0, probe, at + offset);
    wait_store(probe_id);
    tick(20);
    tb_check(reads_since(0, line_key(rfo_lines[5]), since) == 1, $sformatf(
             "%s: the adopting load sent a read", what));
    reads_of(0, line_key(probe), since, reads);
    tb_check(reads.size() == 1 && reads[0].op == ((mode == 3) ? REQ_READ_UNIQUE : REQ_READ_L2),
             $sformatf("%s: the RFO sent %0d reads%s, expected one %s", what, reads.size(),
                       reads.size() > 0 ? $sformatf(", the first %s", reads[0].op.name()) : "",
                       (mode == 3) ? "READ_UNIQUE" : "READ_L2"));
    home_hold_line.delete();
    wait_quiet();
    check_done(load_id, what);
    tb_check(st_log[probe_id].accept - ld_log[load_id].accept == offset, $sformatf(
             "%s: the RFO was accepted %0d cycles after the load", what,
             st_log[probe_id].accept - ld_log[load_id].accept));
  end
  apb_write(0, REG_MODE, 32'h3);
endtask

// ---------------------------------------------------------------------------
// A miss to a dirty line as it moves to the write-back buffer
// ---------------------------------------------------------------------------

// A dirty line is the least recently used way of a full set, and a load of a
// new line in the set evicts it. Loads and a store of the dirty line are swept
// across the eviction, from a little before the fill's arrival (an earlier
// hit would make another way the victim), so that some search after its tag is gone and before its
// write-back slot is seen. In every other round the WbAck is held for a while.
// No read of the line may leave before the WbAck (the home model checks it and
// the data of the write-back), and every load returns the model's value.
task automatic test_window_miss_meets_eviction();
  int evicted;
  int arrival;
  home_lat_mode = 0;
  prefetcher_off();
  calibrate_fill(arrival);
  evicted = 0;
  for (int round = 0; round < 2; round++) begin
    for (int d = arrival - 6; d < arrival + 22; d++) begin
      paddr_t target;
      int set;
      int ids[$];
      int store_id;
      longint since;
      longint start;
      string what;
      what = $sformatf("loads of the victim %0d cycles after the fill's load%s", d,
                       round ? ", WbAck held" : "");
      set = (d + 32 * round + 64) % 64;
      target = make_addr(fresh_tag(), set, 0);
      wait_store(st(0, target | paddr_t'(8 * urand(8)), rand64()));
      for (int i = 0; i < NUM_WAYS - 1; i++) wait_load(ld(0, i % 3, make_addr(fresh_tag(), set, 0)));
      wait_quiet();
      since = cycle;
      start = cycle + 4;
      home_hold_wback = round;
      void'(ld(0, 0, make_addr(fresh_tag(), set, 0), SIZE_D, 1'b0, start));
      for (int p = 0; p < NUM_LD_PORTS; p++)
        ids.push_back(ld(0, p, target | paddr_t'(8 * spread_word(p)), SIZE_D, 1'b0, start + d + p));
      store_id = st(0, target | 56, rand64(), 8'h3c, start + d + 1);
      if (round) begin
        tick(d + 60);
        home_hold_wback = 1'b0;
      end
      wait_quiet();
      foreach (ids[i]) check_done(ids[i], what);
      tb_check(st_log[store_id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                                 st_log[store_id].status.name()));
      tb_check(reads_since(0, line_key(target), since) <= 1, $sformatf(
               "%s: %0d reads of the victim", what, reads_since(0, line_key(target), since)));
      if (saw_request(0, line_key(target), REQ_WRITE_BACK, since)) evicted++;
      for (int w = 0; w < WORDS_PER_LINE; w++) void'(ld(0, w % 3, target | paddr_t'(8 * w)));
      wait_quiet();
    end
  end
  figure("window_eviction_rounds_written_back", real'(evicted), "rounds of 56");
  tb_check(evicted >= 28, $sformatf("the dirty line was written back in %0d rounds of 56", evicted));
endtask

// Dispatch
`MDL_TEST("window_same_line_misses", test_window_same_line_misses())
`MDL_TEST("window_last_free_entry", window_last_entry(1'b0))
`MDL_TEST("window_last_reclaimable_entry", window_last_entry(1'b1))
`MDL_TEST("window_miss_after_reclaim", test_window_miss_after_reclaim())
`MDL_TEST("window_miss_meets_retire", test_window_miss_meets_retire())
`MDL_TEST("window_reclaim_sweep", test_window_reclaim_sweep())
`MDL_TEST("window_wb_ack_release", test_window_wb_ack_release())
`MDL_TEST("window_adopt_untracked", test_window_adopt_untracked())
`MDL_TEST("reclaim_alloc_latency", test_reclaim_alloc_latency())
`MDL_TEST("window_rfo_misses", test_window_rfo_misses())
`MDL_TEST("window_reclaim_lane_hit", test_window_reclaim_lane_hit())
`MDL_TEST("window_adopt_at_limit", test_window_adopt_at_limit())
`MDL_TEST("window_miss_meets_eviction", test_window_miss_meets_eviction())
