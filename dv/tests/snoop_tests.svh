// Snoops on every state and their races

typedef enum int {
  HOLD_I,
  HOLD_S,
  HOLD_E,
  HOLD_M
} hold_e;

// Leaves a line in the asked state in cache 0
task automatic prepare_line(paddr_t addr, hold_e state);
  case (state)
    HOLD_S: begin
      home_grant_shared = 1'b1;
      warm(0, addr);
      home_grant_shared = 1'b0;
    end
    HOLD_E: warm(0, addr);
    HOLD_M: warm(0, addr, 1'b1);
    default: ;
  endcase
  wait_quiet();
endtask

// Snoop credits of cache 0, by cycle
bit snoop_credit_watch;
longint snoop_credit_at[$];

task automatic watch_snoop_credits();
  while (snoop_credit_watch) begin
    @(posedge clk);
    if (snp_credit[0] === 1'b1) snoop_credit_at.push_back(cycle);
  end
endtask

function automatic bit snoop_credit_in(longint at);
  foreach (snoop_credit_at[i]) if (snoop_credit_at[i] == at) return 1'b1;
  return 1'b0;
endfunction

// Every snoop on every state, with the table's outcome and its credit back two
// cycles after the last response flit, then the line used again
task automatic test_snoop_states();
  snoop_credit_watch = 1'b1;
  fork
    watch_snoop_credits();
  join_none
  for (int round = 0; round < 4; round++) begin
    for (int state = 0; state < 4; state++) begin
      for (int op = 0; op < 2; op++) begin
        paddr_t addr;
        snp_rec_t rec;
        int releases;
        bit want_shared;
        bit want_data;
        addr = make_addr(fresh_tag(), urand(64), 0);
        prepare_line(addr, hold_e'(state));
        releases = rel_count[0].exists(line_key(addr)) ? rel_count[0][line_key(addr)] : 0;
        snoop(0, addr, snp_op_e'(op));
        wait_quiet();
        rec = snp_log[snp_log.size()-1];
        want_shared = (op == SNP_SHARED) && state != HOLD_I;
        want_data = (state == HOLD_M);
        tb_check(rec.line == line_key(addr) && rec.shared == want_shared &&
                 rec.has_data == want_data,
                 $sformatf("%s on a line in %s: shared %0d data %0d, expected %0d %0d",
                           snp_op_e'(op) == SNP_SHARED ? "SNP_SHARED" : "SNP_UNIQUE",
                           hold_e'(state) == HOLD_I ? "I" : hold_e'(state) == HOLD_S ? "S" :
                           hold_e'(state) == HOLD_E ? "E" : "M",
                           rec.shared, rec.has_data, want_shared, want_data));
        tb_check(snoop_credit_in(rec.done + 2), $sformatf(
                 "no snoop credit in cycle %0d, two after the last response flit", rec.done + 2));
        if (state == HOLD_I || (state == HOLD_S && op == SNP_SHARED))
          tb_check((rel_count[0].exists(line_key(addr)) ? rel_count[0][line_key(addr)] : 0) ==
                   releases, "a snoop that changed nothing gave a line release");

        // Load and store again; the home model checks that the store had ownership
        wait_load(ld(0, urand(3), addr | paddr_t'(8 * urand(8))));
        wait_store(st(0, addr | paddr_t'(8 * urand(8)), rand64(), 8'h0f));
        wait_load(ld(0, urand(3), addr | paddr_t'(8 * urand(8))));
      end
    end
  end
  snoop_credit_watch = 1'b0;
endtask

// Review finding 5: a snoop takes a line from the write-back buffer while a miss
// to the line waits. The header credits run out so the WriteBack is stuck, and
// the credits come back at a swept offset from the snoop.
task automatic test_snoop_wb_buffer();
  for (int d = -2; d <= 14; d++) begin
    paddr_t lines[$];
    paddr_t newer;
    longint since;
    longint victim;
    int set;
    int load_id;
    set = urand(64);
    home_credits = NUM_WAYS + 1;
    home_credit_hold = 1'b1;
    home_lat_mode = 0;
    restart();
    for (int i = 0; i < NUM_WAYS; i++) begin
      lines.push_back(make_addr(fresh_tag(), set, 0));
      void'(st(0, lines[i] | paddr_t'(8 * urand(8)), rand64()));
    end
    wait_quiet();

    // The last credit fetches a thirteenth line, whose fill evicts a dirty way
    since = cycle;
    newer = make_addr(fresh_tag(), set, 0);
    wait_load(ld(0, 0, newer));
    victim = -1;
    for (int wait_cycles = 0; wait_cycles < 200 && victim < 0; wait_cycles++) begin
      foreach (lines[i]) begin
        if (rel_log[0].exists(line_key(lines[i])) && rel_log[0][line_key(lines[i])] >= since)
          victim = line_key(lines[i]);
      end
      tick();
    end
    if (victim < 0) begin
      tb_error("no dirty way was released by the fill");
      return;
    end
    tb_check(count_requests(0, REQ_WRITE_BACK, since) == 0, "write-back sent without a credit");

    // A load of the evicted line waits on the buffer, the snoop takes the data
    load_id = ld(0, 1, {victim[LINE_W-1:0], 6'(8 * urand(8))});
    tick(4);
    snoop(0, {victim[LINE_W-1:0], 6'b0}, (d % 2 == 0) ? SNP_UNIQUE : SNP_SHARED, cycle + 2);
    tick(2 + d);
    home_credit_hold = 1'b0;
    wait_load(load_id);
    wait_quiet();
    // Unless the WriteBack reached the home node first, the snoop found the buffered data
    begin
      longint wb_at;
      snp_rec_t rec;
      wb_at = -1;
      foreach (req_log[i]) begin
        if (req_log[i].at >= since && req_log[i].line == victim[LINE_W-1:0] &&
            req_log[i].op == REQ_WRITE_BACK && wb_at < 0)
          wb_at = req_log[i].at;
      end
      rec = snp_log[snp_log.size()-1];
      if (wb_at < 0 || rec.sent < wb_at)
        tb_check(rec.has_data, $sformatf(
                 "snoop of line %h in the write-back buffer returned no data (offset %0d)", victim, d));
    end
  end
  home_credits = 16;
endtask

// The one snoop of a cache for a line since a cycle, or 0 when there is not
// exactly one
function automatic bit only_snoop(int c, longint line, longint since, output snp_rec_t rec);
  int found;
  found = 0;
  foreach (snp_log[i]) begin
    if (snp_log[i].cache == c && snp_log[i].line == line && snp_log[i].sent >= since) begin
      rec = snp_log[i];
      found++;
    end
  end
  return found == 1;
endfunction

// Home value of a word as soon as the cache's snoop of its line is answered
task automatic home_after_snoop(int c, paddr_t addr, longint since, output longint unsigned value,
                                output bit answered);
  snp_rec_t rec;
  answered = 1'b0;
  for (int t = 0; t < 400 && !answered; t++) begin
    tick();
    answered = only_snoop(c, line_key(addr), since, rec);
  end
  value = refm.home_value(word_index(addr));
endtask

// Cache 0 holds a line in E and stores to it while cache 1 loads the line
// (SNP_SHARED) or stores to the same word (SNP_UNIQUE), sent one cycle later in
// each round. The store went first exactly when cache 0 sends no read for the
// line. Then the snoop finds M and its data carry the store, and otherwise it
// finds E, returns no data and the store misses and reads the line again.
task automatic test_store_meets_snoop();
  int store_first[2];
  int snoop_first[2];
  int earliest[2];
  int latest[2];
  string orders[2];
  bit met[2][int];
  if (NUM_CACHES < 2) begin
    tb_error("store_meets_snoop needs two caches");
    return;
  end
  prefetcher_off();
  home_lat_mode = 0;
  for (int k = 0; k < 2; k++) begin
    store_first[k] = 0;
    snoop_first[k] = 0;
    earliest[k] = 1000;
    latest[k] = -1000;
  end

  for (int kind = 0; kind < 2; kind++) begin
    for (int delay = -16; delay <= 8; delay++) begin
      paddr_t addr;
      longint line;
      longint since;
      longint start;
      longint unsigned old_value;
      longint unsigned mine;
      longint unsigned theirs;
      longint unsigned at_home;
      longint unique_at[$];
      bit answered;
      bit first;
      int store_id;
      int other_id;
      int offset;
      snp_rec_t rec;
      string what;
      what = $sformatf("%s from cache 1 at store %s%0d", kind ? "store" : "load",
                       delay < 0 ? "" : "+", delay);
      addr = make_addr(fresh_tag(), urand(64), urand(WORDS_PER_LINE));
      line = line_key(addr);
      warm(0, addr ^ 8);
      wait_quiet();
      old_value = refm.current(word_index(addr)).value;
      mine = rand64();
      theirs = rand64();

      since = cycle;
      start = cycle + 24;
      store_id = st(0, addr, mine, 8'hff, start);
      if (kind == 0) other_id = ld(1, urand(NUM_LD_PORTS), addr, SIZE_D, 1'b0, start + delay);
      else other_id = st(1, addr, theirs, 8'hff, start + delay);
      home_after_snoop(0, addr, since, at_home, answered);
      wait_quiet();

      tb_check(answered && only_snoop(0, line, since, rec), $sformatf(
               "%s: cache 0 was not snooped exactly once", what));
      if (!answered) continue;
      void'(only_snoop(0, line, since, rec));
      tb_check(rec.op == (kind ? SNP_UNIQUE : SNP_SHARED), $sformatf("%s: home sent %s", what,
                                                                     rec.op.name()));
      line_requests(addr, REQ_READ_UNIQUE, since, unique_at);
      first = unique_at.size() == 0;
      offset = int'(rec.sent - start);
      if (offset < earliest[kind]) earliest[kind] = offset;
      if (offset > latest[kind]) latest[kind] = offset;
      if (first) store_first[kind]++;
      else snoop_first[kind]++;
      orders[kind] = {orders[kind], $sformatf(" %0d:%s", offset, first ? "store" : "snoop")};
      met[kind][offset] = 1'b1;

      // The store's answer
      tb_check(st_log[store_id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                                 st_log[store_id].status.name()));
      if (first)
        tb_check(st_log[store_id].resp - st_log[store_id].accept == 5, $sformatf(
                 "%s: store performed on its E line answered after %0d cycles", what,
                 st_log[store_id].resp - st_log[store_id].accept));
      else
        tb_check(unique_at.size() == 1 && unique_at[0] > rec.sent, $sformatf(
                 "%s: %0d READ_UNIQUE from cache 0, expected one after the snoop", what,
                 unique_at.size()));

      // The snoop's answer and data
      tb_check(rec.shared == (kind == 0) && rec.has_data == first, $sformatf(
               "%s: snoop answered shared %0d data %0d, expected %0d %0d (store %s)", what,
               rec.shared, rec.has_data, kind == 0, first, first ? "first" : "second"));
      tb_check(at_home == (first ? mine : old_value), $sformatf(
               "%s: home holds %h after the snoop, expected %h", what, at_home,
               first ? mine : old_value));

      // The other cache's view, then the final value from both caches
      if (kind == 0)
        tb_check(ld_log[other_id].status == STATUS_DONE &&
                 ld_log[other_id].data == (first ? mine : old_value), $sformatf(
                 "%s: cache 1 loaded %h, expected %h", what, ld_log[other_id].data,
                 first ? mine : old_value));
      else
        tb_check(st_log[other_id].status == STATUS_DONE, $sformatf(
                 "%s: cache 1 store answered %s", what, st_log[other_id].status.name()));
      for (int c = 0; c < 2; c++) begin
        int id;
        longint unsigned expected;
        expected = (kind == 1 && first) ? theirs : mine;
        id = ld(c, urand(NUM_LD_PORTS), addr);
        wait_load(id);
        tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].data == expected, $sformatf(
                 "%s: cache %0d reads %h at the end, expected %h", what, c, ld_log[id].data,
                 expected));
      end
      wait_quiet();
    end
  end

  for (int kind = 0; kind < 2; kind++) begin
    $display("store_meets_snoop %s: store first %0d, snoop first %0d, snoop sent %0d to %0d cycles after the store was offered",
             kind ? "SNP_UNIQUE" : "SNP_SHARED", store_first[kind], snoop_first[kind],
             earliest[kind], latest[kind]);
    $display("store_meets_snoop %s order by snoop offset:%s", kind ? "SNP_UNIQUE" : "SNP_SHARED",
             orders[kind]);
    tb_check(store_first[kind] > 0 && snoop_first[kind] > 0, $sformatf(
             "%s sweep met only one order", kind ? "SNP_UNIQUE" : "SNP_SHARED"));
    tb_check(met[kind].num() == latest[kind] - earliest[kind] + 1, $sformatf(
             "%s sweep skipped a cycle between %0d and %0d", kind ? "SNP_UNIQUE" : "SNP_SHARED",
             earliest[kind], latest[kind]));
  end
endtask

// Cache 0 holds a line in S, with cache 1 sharing it, and stores to it, which
// upgrades with READ_UNIQUE. A snoop of another agent is asked for one cycle
// later in each round, from before the store to after the CompAck, and the home
// node orders it where it stands on the line. Before the Data the snoop finds
// the S copy and the fill installs the line afresh. After the CompAck it finds M
// and returns the stored value.
task automatic test_snoop_meets_upgrade();
  int before_request[2];
  int during_request[2];
  int after_ack[2];
  int asked_in_fill[2];
  if (NUM_CACHES < 2) begin
    tb_error("snoop_meets_upgrade needs two caches");
    return;
  end
  prefetcher_off();
  home_lat_mode = 0;
  for (int k = 0; k < 2; k++) begin
    before_request[k] = 0;
    during_request[k] = 0;
    after_ack[k] = 0;
    asked_in_fill[k] = 0;
  end

  for (int op = 0; op < 2; op++) begin
    for (int delay = -4; delay <= 34; delay++) begin
      paddr_t addr;
      longint line;
      longint since;
      longint start;
      longint unsigned mine;
      longint unsigned at_home;
      longint unique_at[$];
      longint data_at;
      longint ack_at;
      longint asked;
      bit answered;
      int store_id;
      snp_rec_t rec;
      string what;
      what = $sformatf("%s asked at store %s%0d", snp_op_e'(op) == SNP_SHARED ? "SNP_SHARED" :
                       "SNP_UNIQUE", delay < 0 ? "" : "+", delay);
      addr = make_addr(fresh_tag(), urand(64), urand(WORDS_PER_LINE));
      line = line_key(addr);
      warm(0, addr ^ 16);
      warm(1, addr ^ 24);
      wait_quiet();
      tb_check(refm.dir_get(line, 0) == DIR_S && refm.dir_get(line, 1) == DIR_S, $sformatf(
               "%s: the line is not shared before the store", what));
      mine  = rand64();

      since = cycle;
      start = cycle + 8;
      store_id = st(0, addr, mine, 8'hff, start);
      while (cycle < start + delay) tick();
      asked = cycle;
      u_home.snoop_in_order(0, line, snp_op_e'(op));
      home_after_snoop(0, addr, since, at_home, answered);
      wait_quiet();

      tb_check(answered, $sformatf("%s: cache 0 was not snooped exactly once", what));
      if (!answered) continue;
      void'(only_snoop(0, line, since, rec));
      line_requests(addr, REQ_READ_UNIQUE, since, unique_at);
      data_at = -1;
      ack_at = -1;
      foreach (ack_log[i]) begin
        if (ack_log[i].cache == 0 && ack_log[i].line == line && ack_log[i].at >= since) begin
          data_at = ack_log[i].beat0;
          ack_at  = ack_log[i].at;
        end
      end
      tb_check(unique_at.size() == 1 && ack_at > 0, $sformatf(
               "%s: %0d READ_UNIQUE from cache 0, expected one upgrade", what, unique_at.size()));
      tb_check(st_log[store_id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                                 st_log[store_id].status.name()));
      if (unique_at.size() != 1 || ack_at < 0) continue;
      if (asked >= data_at && asked <= ack_at) asked_in_fill[op]++;

      if (rec.sent < data_at) begin
        if (rec.sent < unique_at[0]) before_request[op]++;
        else during_request[op]++;
        tb_check(rec.shared == (op == SNP_SHARED) && !rec.has_data, $sformatf(
                 "%s: snoop before the Data answered shared %0d data %0d", what, rec.shared,
                 rec.has_data));
        if (op == SNP_UNIQUE)
          tb_check(last_release(0, line, since) >= 0 && last_release(0, line, since) <= rec.done,
                   $sformatf("%s: the S copy was not released by the snoop", what));
      end else if (rec.sent > ack_at) begin
        after_ack[op]++;
        tb_check(rec.shared == (op == SNP_SHARED) && rec.has_data, $sformatf(
                 "%s: snoop after the CompAck answered shared %0d data %0d", what, rec.shared,
                 rec.has_data));
        tb_check(at_home == mine, $sformatf("%s: snoop data hold %h, the store wrote %h", what,
                                            at_home, mine));
      end else begin
        tb_error($sformatf("%s: snoop sent in cycle %0d between the Data in %0d and its CompAck in %0d",
                           what, rec.sent, data_at, ack_at));
      end

      for (int c = 0; c < 2; c++) begin
        int id;
        id = ld(c, urand(NUM_LD_PORTS), addr);
        wait_load(id);
        tb_check(ld_log[id].status == STATUS_DONE && ld_log[id].data == mine, $sformatf(
                 "%s: cache %0d reads %h at the end, expected %h", what, c, ld_log[id].data, mine));
      end
      wait_quiet();
    end
  end

  for (int op = 0; op < 2; op++) begin
    $display("snoop_meets_upgrade %s: %0d before the request, %0d while it was outstanding, %0d after the CompAck (%0d of them asked for between the Data and the CompAck)",
             op == SNP_SHARED ? "SNP_SHARED" : "SNP_UNIQUE", before_request[op],
             during_request[op], after_ack[op], asked_in_fill[op]);
    tb_check(before_request[op] > 0 && during_request[op] > 0 && after_ack[op] > 0 &&
             asked_in_fill[op] > 0, $sformatf(
             "%s sweep missed a phase of the upgrade", op == SNP_SHARED ? "SNP_SHARED" :
             "SNP_UNIQUE"));
  end
endtask

// Dispatch
`MDL_TEST("snoop_states", test_snoop_states())
`MDL_TEST("snoop_wb_buffer", test_snoop_wb_buffer())
`MDL_TEST("store_meets_snoop", test_store_meets_snoop())
`MDL_TEST("snoop_meets_upgrade", test_snoop_meets_upgrade())
