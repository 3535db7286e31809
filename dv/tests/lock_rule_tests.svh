// Line lock and answer bounds of atomics that wait for their line's fill

localparam int LOCK_WATCH_LIMIT = 1500;

// Demand loads to new lines, one a set, whose Data the home node holds
task automatic busy_file(int count, output paddr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_addr(fresh_tag(), i % NUM_SETS, 0));
    home_hold_line[line_key(lines[i])] = 1'b1;
    void'(ld(0, i % NUM_LD_PORTS, lines[i] | paddr_t'(8 * urand(8))));
  end
endtask

function automatic int busy_reads(paddr_t lines[$], longint since);
  int n;
  n = 0;
  foreach (lines[i]) n += reads_since(0, line_key(lines[i]), since);
  return n;
endfunction

task automatic wait_file_busy(paddr_t lines[$], longint since, string what);
  for (int t = 0; t < 400 && busy_reads(lines, since) < lines.size(); t++) tick();
  tb_check(busy_reads(lines, since) == lines.size(), $sformatf(
           "%s: %0d of %0d loads sent their read, the MSHR file is not full", what,
           busy_reads(lines, since), lines.size()));
endtask

task automatic free_file(ref paddr_t lines[$]);
  foreach (lines[i]) home_hold_line.delete(line_key(lines[i]));
  lines.delete();
endtask

// First answer of a request from a cycle on, a late RETRY included, or -1
function automatic longint answer_from(int id, longint from);
  longint first;
  longint retries[$];
  first = -1;
  if (late_retry_at.exists(id)) retries = late_retry_at[id];
  foreach (retries[i]) if (retries[i] >= from && (first < 0 || retries[i] < first)) first = retries[i];
  if (st_log.exists(id) && st_log[id].resp >= from && (first < 0 || st_log[id].resp < first))
    first = st_log[id].resp;
  return first;
endfunction

// Until the request's answer, or now while it has none
function automatic longint answered_or_now(int id);
  return st_log.exists(id) ? st_log[id].resp : cycle;
endfunction

function automatic longint beat_after(longint line, longint since);
  if (fill_done_at[0].exists(line) && fill_done_at[0][line] >= since) return fill_done_at[0][line];
  return -1;
endfunction

// A snoop that finds the line locked waits at most for the lock, or after an LR
// for its hold-off, and then for its own latency
function automatic longint snoop_due(longint sent, int id, bit after_lr, int holdoff);
  longint due;
  due = sent + LOCK_BOUND;
  if (after_lr && st_log.exists(id) && st_log[id].resp + holdoff > due)
    due = st_log[id].resp + holdoff;
  return due + SNOOP_OWN_LATENCY;
endfunction

// The answer of the request from its fill, and the snoop of its line
task automatic check_answer_and_snoop(int id, longint beat1, int first_snoop, longint line,
                                      bit after_lr, int holdoff, string what);
  longint first;
  int rec;
  first = answer_from(id, beat1);
  tb_check(beat1 >= 0, $sformatf("%s: no fill of the line arrived", what));
  if (beat1 >= 0 && first < 0)
    tb_error($sformatf("%s: not answered within %0d cycles of the fill's second beat", what,
                       SEQ_ANSWER_BOUND));
  else if (beat1 >= 0)
    tb_check(first <= beat1 + SEQ_ANSWER_BOUND, $sformatf(
             "%s: first answered %0d cycles after the fill's second beat, bound %0d", what,
             first - beat1, SEQ_ANSWER_BOUND));
  rec = last_snoop(0, line, first_snoop);
  tb_check(rec >= 0, $sformatf("%s: the snoop of the line was never answered", what));
  if (rec >= 0)
    tb_check(snp_log[rec].done <= snoop_due(snp_log[rec].sent, id, after_lr, holdoff), $sformatf(
             "%s: snoop answered %0d cycles after it was taken, bound %0d", what,
             snp_log[rec].done - snp_log[rec].sent,
             snoop_due(snp_log[rec].sent, id, after_lr, holdoff) - snp_log[rec].sent));
endtask

// Every word of the line read back, so the golden memory checks each value
task automatic read_line_back(paddr_t addr);
  for (int w = 0; w < WORDS_PER_LINE; w++)
    void'(ld(0, w % NUM_LD_PORTS, (addr & ~paddr_t'(63)) | paddr_t'(8 * w)));
  wait_quiet();
endtask

// ---------------------------------------------------------------------------
// Request waiting in the retry queue while its fill is installed
// ---------------------------------------------------------------------------

// The MSHR file is full of demand loads whose Data come 300 cycles later, and
// an LR, AMO XOR or CBO.ZERO goes to an absent line. In the reclaim mode its
// READ_UNIQUE goes out untracked and it waits in the retry queue. In the
// standard mode a load of the line holds the last entry and its E fill serves
// the request. The fill's install locks the line, so the request must be
// answered within 160 cycles of the second beat, and a snoop sent after the
// CompAck within the lock bound.
task automatic lock_install_round(st_op_e op, int mode, snp_op_e snoop_op);
  paddr_t fillers[$];
  paddr_t target;
  longint line;
  longint since;
  longint issued;
  longint release_at;
  longint beat1;
  longint acked;
  longint wall;
  int id;
  int load_id;
  int first_snoop;
  int holdoff;
  int untracked_before;
  int untracked_after;
  bit line_held;
  bit snooped;
  string what;
  what = $sformatf("%s in mode %0d, %s after the CompAck", op.name(), mode, snoop_op.name());
  home_hold_line.delete();
  home_credits = 16;
  home_credit_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 20;
  holdoff = 64;
  amo_ref.untracked_demands = 1'b1;
  apb_write(0, REG_MODE, 32'(mode));
  apb_write(0, REG_LR_HOLDOFF, 32'(holdoff));
  target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
  line = line_key(target);
  since = cycle;

  busy_file(mode == 0 ? MSHR_ENTRIES - 1 : MSHR_ENTRIES, fillers);
  wait_file_busy(fillers, since, what);
  line_held = mode == 0;
  if (line_held) begin
    home_hold_line[line] = 1'b1;
    load_id = ld(0, 0, target ^ paddr_t'(8));
    for (int t = 0; t < 100 && reads_since(0, line, since) == 0; t++) tick();
    tb_check(reads_since(0, line, since) == 1, $sformatf("%s: the load of the line sent no read",
                                                          what));
  end
  read_counter(0, CNT_UNTRACKED, untracked_before);

  issued = cycle;
  id = seq_op(0, op, target, rand64(), 8'hff, AMO_XOR);
  release_at = issued + 300;
  first_snoop = snp_log.size();
  snooped = 1'b0;
  beat1 = -1;
  acked = -1;
  wall = issued + LOCK_WATCH_LIMIT;
  while (cycle < wall && !(st_log.exists(id) && last_snoop(0, line, first_snoop) >= 0)) begin
    tick();
    if (line_held && cycle >= issued + 10) begin
      home_hold_line.delete(line);
      line_held = 1'b0;
    end
    if (beat1 < 0) beat1 = beat_after(line, issued);
    if (beat1 >= 0 && acked < 0) acked = ack_after(0, line, beat1);
    if (acked >= 0 && !snooped) begin
      snoop(0, target, snoop_op);
      snooped = 1'b1;
      wall = cycle + 2 * (LOCK_BOUND + holdoff + SNOOP_OWN_LATENCY);
    end
  end
  check_answer_and_snoop(id, beat1, first_snoop, line, op == ST_OP_LR, holdoff, what);
  tb_check(st_log.exists(id) && st_log[id].status == STATUS_DONE, $sformatf(
           "%s: answered %s", what, st_log.exists(id) ? st_log[id].status.name() : "nothing"));

  // Up to its answer the line was read once, untracked in the reclaim mode
  read_counter(0, CNT_UNTRACKED, untracked_after);
  if (mode == 3)
    tb_check(link_count(0, line, REQ_READ_UNIQUE, issued, answered_or_now(id)) == 1 &&
             line_reads(0, line, issued, answered_or_now(id)) == 1 &&
             untracked_after - untracked_before == 1, $sformatf(
             "%s: %0d reads of the line, %0d untracked reads", what,
             line_reads(0, line, issued, answered_or_now(id)), untracked_after - untracked_before));
  else
    tb_check(line_reads(0, line, since, answered_or_now(id)) == 1 &&
             link_count(0, line, REQ_READ_SHARED, since, answered_or_now(id)) == 1, $sformatf(
             "%s: %0d reads of the line, expected the load's READ_SHARED alone", what,
             line_reads(0, line, since, answered_or_now(id))));

  while (cycle < release_at) tick();
  free_file(fillers);
  wait_quiet();
  read_line_back(target);
endtask

// The same in the standard and Homeless-D2P modes with the load of the line
// first: the file is full, so the load waits in the retry queue (after its
// READ_L2 in Homeless-D2P) and the request waits behind it. Forty cycles later
// one entry frees, the line's read goes out and its E fill serves the request.
// The rest of the file stays full until 300 cycles after the request.
task automatic lock_late_entry_round(st_op_e op, int mode, snp_op_e snoop_op);
  paddr_t fillers[$];
  paddr_t target;
  longint line;
  longint since;
  longint issued;
  longint read_at;
  longint beat1;
  longint acked;
  longint wall;
  int id;
  int load_id;
  int first_snoop;
  int holdoff;
  bit snooped;
  string what;
  what = $sformatf("%s in mode %0d behind a load in the retry queue, %s after the CompAck",
                   op.name(), mode, snoop_op.name());
  home_hold_line.delete();
  home_credits = 16;
  home_credit_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 20;
  holdoff = 64;
  amo_ref.untracked_demands = 1'b1;
  apb_write(0, REG_MODE, 32'(mode));
  apb_write(0, REG_LR_HOLDOFF, 32'(holdoff));
  target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
  line = line_key(target);
  since = cycle;
  busy_file(MSHR_ENTRIES, fillers);
  wait_file_busy(fillers, since, what);

  load_id = ld(0, 0, target ^ paddr_t'(8));
  tick(2);
  issued = cycle;
  id = seq_op(0, op, target, rand64(), 8'hff, AMO_XOR);
  first_snoop = snp_log.size();
  snooped = 1'b0;
  read_at = -1;
  beat1 = -1;
  acked = -1;
  wall = issued + LOCK_WATCH_LIMIT;
  while (cycle < wall && !(st_log.exists(id) && last_snoop(0, line, first_snoop) >= 0)) begin
    tick();
    if (cycle == issued + 40) home_hold_line.delete(line_key(fillers[0]));
    if (cycle == issued + 300) free_file(fillers);
    if (read_at < 0) begin
      read_at = first_of(0, line, REQ_READ_SHARED, issued);
      if (first_of(0, line, REQ_READ_UNIQUE, issued) >= 0) read_at = first_of(0, line, REQ_READ_UNIQUE, issued);
    end
    if (read_at >= 0 && beat1 < 0) beat1 = beat_after(line, read_at);
    if (beat1 >= 0 && acked < 0) acked = ack_after(0, line, beat1);
    if (acked >= 0 && !snooped) begin
      snoop(0, target, snoop_op);
      snooped = 1'b1;
      wall = cycle + 2 * (LOCK_BOUND + holdoff + SNOOP_OWN_LATENCY);
    end
  end
  check_answer_and_snoop(id, beat1, first_snoop, line, op == ST_OP_LR, holdoff, what);
  tb_check(st_log.exists(id) && st_log[id].status == STATUS_DONE && load_finished(load_id),
           $sformatf("%s: answered %s, the load %s", what,
                     st_log.exists(id) ? st_log[id].status.name() : "nothing",
                     load_finished(load_id) ? "answered" : "not answered"));
  tb_check(link_count(0, line, REQ_READ_SHARED, since, answered_or_now(id)) +
           link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id)) == 1, $sformatf(
           "%s: %0d reads of the line with data up to the answer", what,
           link_count(0, line, REQ_READ_SHARED, since, answered_or_now(id)) +
           link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id))));
  while (cycle < issued + 300) tick();
  free_file(fillers);
  wait_quiet();
  read_line_back(target);
endtask

task automatic test_lock_rq_install();
  st_op_e ops[3] = '{ST_OP_LR, ST_OP_AMO, ST_OP_CBO_ZERO};
  amo_model_on();
  foreach (ops[i]) begin
    lock_install_round(ops[i], 3, SNP_SHARED);
    lock_install_round(ops[i], 3, SNP_UNIQUE);
    lock_install_round(ops[i], 0, snp_op_e'(i % 2));
    lock_late_entry_round(ops[i], 0, snp_op_e'((i + 1) % 2));
    lock_late_entry_round(ops[i], 2, snp_op_e'(i % 2));
  end
endtask

// ---------------------------------------------------------------------------
// Request waiting for its fill's CompAck while the request channel is held
// ---------------------------------------------------------------------------

// An AMO OR to a line held in S, in the reclaim mode with the MSHR file full of
// load misses, waits for a fill of its line while the home node holds req_ready
// low for 250 cycles from just after the line's READ_UNIQUE, so the fill's
// CompAck cannot leave. In even rounds a pending store miss comes first: the
// AMO is answered RETRY until the store is done, is then taken on a resend with
// restart, and sends its own untracked read. In odd rounds an RFO's untracked
// read of the line is outstanding (watermark 0) and the AMO comes 15 cycles
// after it. Either way the install locks the line, and the AMO must be answered
// within 160 cycles of the second beat.
task automatic test_lock_rq_held_ack();
  amo_model_on();
  for (int round = 0; round < 8; round++) begin
    paddr_t fillers[$];
    paddr_t target;
    paddr_t store_addr;
    longint line;
    longint since;
    longint read_at;
    longint beat1;
    longint acked;
    longint wall;
    longint hold_end;
    longint release_at;
    int id;
    int store_id;
    int first_snoop;
    bit behind_store;
    bit snooped;
    string what;
    behind_store = round % 2 == 0;
    what = $sformatf("round %0d, AMO OR %s, request channel held", round,
                     behind_store ? "resent behind a store miss" : "on an RFO's untracked read");
    home_hold_line.delete();
    home_credits = 16;
    home_credit_hold = 1'b0;
    home_req_hold = 1'b0;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    home_l2_lat = 60;
    amo_ref.untracked_demands = 1'b1;
    apb_write(0, REG_MODE, 32'h3);
    target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
    store_addr = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
    line = line_key(target);

    // The AMO's line in S
    home_grant_shared = 1'b1;
    wait_load(ld(0, 0, target ^ paddr_t'(8)));
    home_grant_shared = 1'b0;
    wait_quiet();

    since = cycle;
    store_id = 0;
    if (behind_store) begin
      // The store miss takes an entry, and loads fill the others and wait in
      // the retry queue for the store's, so the file stays full when it frees
      store_id = st(0, store_addr, rand64());
      for (int t = 0; t < 100 && first_of(0, line_key(store_addr), REQ_READ_UNIQUE, since) < 0; t++)
        tick();
      busy_file(MSHR_ENTRIES + 2, fillers);
      wait_file_busy(fillers, since, what);
      id = seq_op(0, ST_OP_AMO, target, rand64(), 8'hff, AMO_OR, cycle + 1 + round);
    end else begin
      apb_write(0, REG_WATERMARK, 32'h0);
      busy_file(MSHR_ENTRIES, fillers);
      wait_file_busy(fillers, since, what);
      void'(rfo(0, target));
    end

    // Hold the request channel from the cycle after the line's read
    read_at = -1;
    for (int t = 0; t < LOCK_WATCH_LIMIT && read_at < 0; t++) begin
      tick();
      read_at = first_of(0, line, REQ_READ_UNIQUE, since);
    end
    tb_check(read_at >= 0, $sformatf("%s: no READ_UNIQUE of the line", what));
    home_req_hold = 1'b1;
    hold_end = cycle + 250;
    release_at = cycle + 400;
    if (!behind_store) id = seq_op(0, ST_OP_AMO, target, rand64(), 8'hff, AMO_OR, read_at + 15);

    first_snoop = snp_log.size();
    snooped = 1'b0;
    beat1 = -1;
    acked = -1;
    wall = cycle + LOCK_WATCH_LIMIT;
    while (cycle < wall && !(st_log.exists(id) && last_snoop(0, line, first_snoop) >= 0)) begin
      tick();
      if (home_req_hold && cycle >= hold_end) home_req_hold = 1'b0;
      if (cycle >= release_at && fillers.size() > 0) free_file(fillers);
      if (beat1 < 0) beat1 = beat_after(line, read_at);
      if (beat1 >= 0 && acked < 0) acked = ack_after(0, line, beat1);
      if (acked >= 0 && !snooped) begin
        snoop(0, target, snp_op_e'(round / 2 % 2));
        snooped = 1'b1;
        wall = cycle + 2 * (LOCK_BOUND + SNOOP_OWN_LATENCY);
      end
    end
    home_req_hold = 1'b0;
    check_answer_and_snoop(id, beat1, first_snoop, line, 1'b0, 0, what);
    tb_check(store_status_is(id, STATUS_DONE), $sformatf(
             "%s: answered %s", what, st_log.exists(id) ? st_log[id].status.name() : "nothing"));
    if (behind_store)
      tb_check(store_status_is(store_id, STATUS_DONE) && st_log.exists(id) &&
               st_log[id].attempts > 1, $sformatf(
               "%s: the store miss answered %s, the AMO taken on attempt %0d", what,
               st_log.exists(store_id) ? st_log[store_id].status.name() : "nothing",
               st_log.exists(id) ? st_log[id].attempts : 0));
    tb_check(link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id)) == 1,
             $sformatf("%s: %0d READ_UNIQUE of the line up to the answer", what,
                       link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id))));
    free_file(fillers);
    wait_quiet();
    read_line_back(target);
  end
endtask

// ---------------------------------------------------------------------------
// Illegal AMO that waited for its line's fill
// ---------------------------------------------------------------------------

// An illegal AMO (code 15, or mask 8'hE6) fetches its line first and is then
// answered ERROR. Its lock must end with that answer at the latest, so a
// SNP_SHARED sent 20 cycles after the answer is answered within its bound, and
// no word of the line changes. In the first form an RFO's untracked
// READ_UNIQUE is outstanding when the AMO comes (watermark 0) and the MSHR file
// is full, so the AMO waits for that fill. In the second the line is held in S
// and the AMO is resent with restart behind a pending store miss, which holds
// an entry while load misses fill the others and wait in the retry queue. The
// loads are let go 10 cycles after the fill.
task automatic lock_illegal_round(int form, bit bad_code, int round);
  paddr_t fillers[$];
  paddr_t target;
  longint line;
  longint since;
  longint read_at;
  longint beat1;
  longint answer;
  longint wall;
  int id;
  int store_id;
  int first_snoop;
  word_t old_words[WORDS_PER_LINE];
  bit snooped;
  string what;
  what = $sformatf("round %0d, illegal AMO (%s) %s", round, bad_code ? "code 15" : "mask e6",
                   form == 0 ? "on an RFO's untracked read" : "resent behind a store miss");
  home_hold_line.delete();
  home_credits = 16;
  home_credit_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 60;
  amo_ref.untracked_demands = 1'b1;
  apb_write(0, REG_MODE, 32'h3);
  target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
  line = line_key(target);
  if (form == 1) begin
    home_grant_shared = 1'b1;
    wait_load(ld(0, 0, target ^ paddr_t'(8)));
    home_grant_shared = 1'b0;
    wait_quiet();
  end
  for (int w = 0; w < WORDS_PER_LINE; w++) old_words[w] = refm.current(line * WORDS_PER_LINE + w).value;

  since = cycle;
  store_id = 0;
  if (form == 0) begin
    apb_write(0, REG_WATERMARK, 32'h0);
    void'(rfo(0, target));
    for (int t = 0; t < 100 && first_of(0, line, REQ_READ_UNIQUE, since) < 0; t++) tick();
    read_at = first_of(0, line, REQ_READ_UNIQUE, since);
    tb_check(read_at >= 0, $sformatf("%s: the RFO sent no READ_UNIQUE", what));
    busy_file(MSHR_ENTRIES, fillers);
    id = seq_op(0, ST_OP_AMO, target, rand64(), bad_code ? 8'hff : 8'he6,
                bad_code ? amo_op_e'(15) : AMO_ADD, read_at + 15);
    wait_file_busy(fillers, since, what);
  end else begin
    paddr_t store_addr;
    store_addr = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
    store_id = st(0, store_addr, rand64());
    for (int t = 0; t < 100 && first_of(0, line_key(store_addr), REQ_READ_UNIQUE, since) < 0; t++)
      tick();
    busy_file(MSHR_ENTRIES + 2, fillers);
    wait_file_busy(fillers, since, what);
    id = seq_op(0, ST_OP_AMO, target, rand64(), bad_code ? 8'hff : 8'he6,
                bad_code ? amo_op_e'(15) : AMO_ADD, cycle + 1 + round);
    read_at = since;
  end

  first_snoop = snp_log.size();
  snooped = 1'b0;
  beat1 = -1;
  answer = -1;
  wall = cycle + LOCK_WATCH_LIMIT;
  while (cycle < wall && !(st_log.exists(id) && last_snoop(0, line, first_snoop) >= 0)) begin
    tick();
    if (beat1 < 0) beat1 = beat_after(line, read_at);
    if (beat1 >= 0 && cycle >= beat1 + 10 && fillers.size() > 0) free_file(fillers);
    if (answer < 0 && st_log.exists(id)) answer = st_log[id].resp;
    if (answer >= 0 && !snooped && cycle >= answer + 20) begin
      snoop(0, target, SNP_SHARED);
      snooped = 1'b1;
      wall = cycle + 2 * (LOCK_BOUND + SNOOP_OWN_LATENCY);
    end
  end
  free_file(fillers);
  check_answer_and_snoop(id, beat1, first_snoop, line, 1'b0, 0, what);
  tb_check(store_status_is(id, STATUS_ERROR), $sformatf(
           "%s: answered %s, expected ERROR", what,
           st_log.exists(id) ? st_log[id].status.name() : "nothing"));
  if (form == 1)
    tb_check(store_status_is(store_id, STATUS_DONE) && st_log.exists(id) &&
             st_log[id].attempts > 1, $sformatf(
             "%s: the store miss answered %s, the AMO taken on attempt %0d", what,
             st_log.exists(store_id) ? st_log[store_id].status.name() : "nothing",
             st_log.exists(id) ? st_log[id].attempts : 0));
  tb_check(link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id)) == 1,
           $sformatf("%s: %0d READ_UNIQUE of the line up to the answer", what,
                     link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id))));
  wait_quiet();

  // Nothing written
  for (int w = 0; w < WORDS_PER_LINE; w++) begin
    int load_id;
    load_id = ld(0, w % NUM_LD_PORTS, (target & ~paddr_t'(63)) | paddr_t'(8 * w));
    wait_load(load_id);
    tb_check(ld_log[load_id].status == STATUS_DONE && ld_log[load_id].data == old_words[w], $sformatf(
             "%s: word %0d reads %s %h after the ERROR, it held %h", what, w,
             ld_log[load_id].status.name(), ld_log[load_id].data, old_words[w]));
  end
  wait_quiet();
endtask

task automatic test_lock_illegal_rfo_read();
  amo_model_on();
  for (int round = 0; round < 4; round++) lock_illegal_round(0, round % 2 == 0, round);
endtask

task automatic test_lock_illegal_restart();
  amo_model_on();
  for (int round = 0; round < 4; round++) lock_illegal_round(1, round % 2 == 1, round);
endtask

// ---------------------------------------------------------------------------
// State flip on the install that an LR or AMO waits for
// ---------------------------------------------------------------------------

// An LR, or in a third of the rounds an AMO ADD, waits for a load's fill of its
// line, and a state flip lands on that fill's install. The repair writes the way
// back, invalidates and releases it, and an operation whose pass finds the line
// gone or bad is answered RETRY with nothing written. Its resend fetches the
// line again and is answered DONE with the model's value. Each round draws the
// operation's distance from the load's read, an S or E grant, the gap between
// the beats, loads of the line around the install, fills of other lines and
// RFOs on the store ports. At least one operation must be answered RETRY after
// its line's release.
task automatic test_lock_lr_repair();
  int met;
  amo_model_on();
  met = 0;
  for (int round = 0; round < 60; round++) begin
    paddr_t others[$];
    paddr_t fillers[$];
    paddr_t target;
    longint line;
    longint since;
    longint read_at;
    longint beat1;
    longint released;
    int set;
    int id;
    int load_id;
    int op_at;
    int loads_at;
    int rfos;
    bit shared;
    bit gap;
    st_op_e op;
    err_record_t got[$];
    string what;
    op = (round % 3 == 2) ? ST_OP_AMO : ST_OP_LR;
    op_at = urand(30);
    shared = urand(4) == 0;
    gap = urand(3) == 0;
    loads_at = urand(20) - 4;
    rfos = urand(3);
    what = $sformatf("round %0d, %s %0d cycles after the load's read, %s grant%s, %0d RFOs a cycle",
                     round, op.name(), op_at + 6, shared ? "S" : "E", gap ? " with a beat gap" : "",
                     rfos);
    fresh_error_case();
    home_hold_line.delete();
    home_lat_mode = 0;
    set = urand(NUM_SETS);
    target = make_addr(fresh_tag(), set, urand(8));
    line = line_key(target);
    others.delete();
    for (int i = 0; i < 4; i++) begin
      others.push_back(make_addr(fresh_tag(), (set + 1 + i) % NUM_SETS, i));
      warm(0, others[i], 1'b1);
    end
    wait_quiet();
    since = cycle;

    // The load's read waits at the home node while the operation is sent
    home_grant_shared = shared;
    home_hold_line[line] = 1'b1;
    load_id = ld(0, urand(NUM_LD_PORTS), target ^ paddr_t'(8));
    for (int t = 0; t < 100 && first_of(0, line, REQ_READ_SHARED, since) < 0; t++) tick();
    read_at = first_of(0, line, REQ_READ_SHARED, since);
    tb_check(read_at >= 0, $sformatf("%s: the load sent no read", what));
    busy_file(3 * urand(4), fillers);
    arm_injection(INJ_STATE, 0, 1'b0);
    id = seq_op(0, op, target, rand64(), 8'hff, AMO_ADD, read_at + 6 + op_at);
    while (cycle < read_at + 30) tick();

    // The fill, then traffic around its install
    if (gap) home_beat_gap_pct = 100;
    home_hold_line.delete(line);
    if (gap) begin
      tick(3 + urand(8));
      home_beat_gap_pct = 0;
    end
    tick(urand(10));
    free_file(fillers);
    beat1 = -1;
    for (int t = 0; t < 200 && beat1 < 0; t++) begin
      tick();
      beat1 = beat_after(line, read_at);
    end
    home_grant_shared = 1'b0;
    tb_check(beat1 >= 0, $sformatf("%s: no fill of the line", what));
    if (urand(2))
      for (int p = 0; p < NUM_LD_PORTS; p++)
        void'(ld(0, p, target ^ paddr_t'(8 * (p + 2)), SIZE_D, 1'b0, beat1 + loads_at + p));
    for (int k = 0; k < 30; k++)
      for (int r = 0; r < rfos; r++) void'(rfo(0, others[(k + r) % 4], beat1 + loads_at + k));

    wait_load(load_id);
    wait_store(id);
    wait_quiet();
    wait_injected(0);
    tb_check(store_status_is(id, STATUS_DONE), $sformatf(
             "%s: answered %s at last", what, st_log[id].status.name()));
    released = last_release(0, line, beat1);
    if (released >= 0 && answer_from(id, released + 1) >= 0 &&
        answer_from(id, released + 1) < st_log[id].resp)
      met++;

    // The flip shows as one state parity record of the set
    expect_record(1 << CLASS_STATE_PARITY, 0, -1, set, -1, 1'b0, -1, 1'b0, "the flipped install");
    check_error_records(0, what, got);
    read_line_back(target);
  end
  figure("lock_lr_repair_rounds_retried_after_release", real'(met), "rounds");
  tb_check(met > 0, "no operation was answered RETRY after its line's release");
endtask

// ---------------------------------------------------------------------------
// Request on its own entry's fill while the request channel is held
// ---------------------------------------------------------------------------

// Holds req_ready low for 250 cycles from a delay after the line's READ_UNIQUE,
// and watches the request's answer, the line's CompAck and a snoop of the line
// sent once that CompAck has left. The first filler's fill is let go at
// free_at, if that is not negative, and the fills of the lines in during five
// cycles into the hold.
task automatic own_entry_watch(int id, paddr_t target, longint since, int hold_delay,
                               longint free_at, paddr_t during[$], snp_op_e snoop_op,
                               int holdoff, ref paddr_t fillers[$],
                               output longint read_at, output longint hold_start,
                               output longint beat1, input string what);
  longint line;
  longint acked;
  longint wall;
  int first_snoop;
  bit snooped;
  line = line_key(target);
  read_at = -1;
  for (int t = 0; t < LOCK_WATCH_LIMIT && read_at < 0; t++) begin
    tick();
    if (free_at >= 0 && cycle >= free_at && fillers.size() > 0)
      home_hold_line.delete(line_key(fillers[0]));
    read_at = first_of(0, line, REQ_READ_UNIQUE, since);
  end
  tb_check(read_at >= 0, $sformatf("%s: no READ_UNIQUE of the line", what));
  tb_check(free_at < 0 || cycle >= free_at, $sformatf(
           "%s: the line's READ_UNIQUE went out before a filler was let go", what));
  tick(hold_delay);
  home_req_hold = 1'b1;
  hold_start = cycle;

  first_snoop = snp_log.size();
  snooped = 1'b0;
  beat1 = -1;
  acked = -1;
  wall = cycle + LOCK_WATCH_LIMIT;
  while (cycle < wall && !(st_log.exists(id) && last_snoop(0, line, first_snoop) >= 0)) begin
    tick();
    if (home_req_hold && cycle >= hold_start + 250) home_req_hold = 1'b0;
    if (cycle == hold_start + 5) foreach (during[i]) home_hold_line.delete(line_key(during[i]));
    if (fillers.size() > 0 && cycle >= hold_start + 400) free_file(fillers);
    if (beat1 < 0 && read_at >= 0) beat1 = beat_after(line, read_at);
    if (beat1 >= 0 && acked < 0) acked = ack_after(0, line, beat1);
    if (acked >= 0 && !snooped) begin
      snoop(0, target, snoop_op);
      snooped = 1'b1;
      wall = cycle + 2 * (LOCK_BOUND + holdoff + SNOOP_OWN_LATENCY);
    end
  end
  home_req_hold = 1'b0;
  check_answer_and_snoop(id, beat1, first_snoop, line, st_log.exists(id) &&
                         st_log[id].op == ST_OP_LR, holdoff, what);
  tb_check(store_status_is(id, STATUS_DONE), $sformatf(
           "%s: answered %s", what, st_log.exists(id) ? st_log[id].status.name() : "nothing"));
  tb_check(acked >= 0 && acked >= hold_start + 250, $sformatf(
           "%s: the line's CompAck left at %0d, the request channel was held from %0d to %0d",
           what, acked, hold_start, hold_start + 250));
endtask

// In the standard mode six loads to absent lines come on the three load ports
// eight and seven cycles ahead of an AMO ADD, LR or CBO.ZERO to an absent line,
// which takes a free MSHR entry of its own. The home node answers the loads
// 30 cycles after their reads and the operation's READ_UNIQUE after 60, and
// holds req_ready low from the cycle after that read. The loads' CompAcks then
// fill the link's queue before the operation's fill arrives, so its CompAck
// cannot leave either. The install locks the line, and the operation must be
// answered within 160 cycles of the second beat whatever the request channel
// does.
task automatic lock_own_entry_round(st_op_e op, snp_op_e snoop_op, int round);
  paddr_t fillers[$];
  paddr_t during[$];
  paddr_t loads[$];
  int load_ids[$];
  paddr_t target;
  longint line;
  longint since;
  longint issued;
  longint read_at;
  longint hold_start;
  longint beat1;
  int id;
  int set;
  int holdoff;
  string what;
  what = $sformatf("round %0d, %s on its own entry's fill behind six loads, %s after the CompAck",
                   round, op.name(), snoop_op.name());
  home_hold_line.delete();
  home_line_lat.delete();
  home_credits = 16;
  home_credit_hold = 1'b0;
  home_req_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 30;
  holdoff = 64;
  amo_ref.untracked_demands = 1'b0;
  apb_write(0, REG_MODE, 32'h0);
  apb_write(0, REG_LR_HOLDOFF, 32'(holdoff));
  set = urand(NUM_SETS);
  target = make_addr(fresh_tag(), set, urand(8));
  line = line_key(target);
  home_line_lat[line] = 60;

  since = cycle;
  issued = cycle + 10;
  for (int i = 0; i < 6; i++) begin
    loads.push_back(make_addr(fresh_tag(), (set + 1 + i) % NUM_SETS, urand(8)));
    load_ids.push_back(ld(0, i % NUM_LD_PORTS, loads[i], SIZE_D, 1'b0,
                          issued - 8 + i / NUM_LD_PORTS));
  end
  id = seq_op(0, op, target, rand64(), 8'hff, AMO_ADD, issued);
  own_entry_watch(id, target, since, 0, -1, during, snoop_op, holdoff, fillers, read_at,
                  hold_start, beat1, what);

  // The loads were answered and their CompAcks held before the line came
  foreach (loads[i]) begin
    longint done_at;
    done_at = beat_after(line_key(loads[i]), since);
    tb_check(load_finished(load_ids[i]) && ld_log[load_ids[i]].status == STATUS_DONE &&
             done_at > hold_start && beat1 >= 0 && done_at < beat1, $sformatf(
             "%s: load %0d answered %s, its fill ended at %0d, the hold from %0d, the line's at %0d",
             what, i, load_finished(load_ids[i]) ? ld_log[load_ids[i]].status.name() : "nothing",
             done_at, hold_start, beat1));
  end
  tb_check(link_count(0, line, REQ_READ_UNIQUE, since, answered_or_now(id)) == 1 &&
           line_reads(0, line, since, answered_or_now(id)) == 1, $sformatf(
           "%s: %0d reads of the line up to the answer, expected its READ_UNIQUE alone", what,
           line_reads(0, line, since, answered_or_now(id))));
  wait_quiet();
  read_line_back(target);
endtask

task automatic test_lock_own_entry_ack_held();
  st_op_e ops[3] = '{ST_OP_AMO, ST_OP_LR, ST_OP_CBO_ZERO};
  amo_model_on();
  for (int round = 0; round < 6; round++)
    lock_own_entry_round(ops[round % 3], snp_op_e'(round / 3), round);
  home_line_lat.delete();
endtask

// In the reclaim mode the line of an AMO OR, LR or CBO.ZERO is held in S, a
// store miss holds an MSHR entry and load misses hold all the others. The
// operation is answered RETRY while the store is pending, and 20 cycles after it
// is sent one load's fill is let go, so an entry is free when the resend with
// restart is taken. Its READ_UNIQUE then goes out from an entry of its own, not
// untracked, and the home node answers it 60 cycles after the header and holds
// req_ready low for 250 cycles from two cycles after it. Five cycles into the
// hold the fills of none, five or six other loads are let go, whose CompAcks
// then wait ahead of the operation's own.
task automatic lock_own_entry_resent_round(st_op_e op, snp_op_e snoop_op, int acks_ahead,
                                          int round);
  paddr_t fillers[$];
  paddr_t during[$];
  paddr_t target;
  paddr_t store_addr;
  longint line;
  longint since;
  longint issued;
  longint read_at;
  longint hold_start;
  longint beat1;
  int id;
  int store_id;
  int holdoff;
  int untracked_before;
  int untracked_after;
  string what;
  what = $sformatf("round %0d, %s resent on its own entry's fill, %0d CompAcks ahead, %s after it",
                   round, op.name(), acks_ahead, snoop_op.name());
  home_hold_line.delete();
  home_line_lat.delete();
  home_credits = 16;
  home_credit_hold = 1'b0;
  home_req_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  home_l2_lat = 60;
  holdoff = 64;
  amo_ref.untracked_demands = 1'b0;
  apb_write(0, REG_MODE, 32'h3);
  apb_write(0, REG_LR_HOLDOFF, 32'(holdoff));
  target = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
  store_addr = make_addr(fresh_tag(), urand(NUM_SETS), urand(8));
  line = line_key(target);

  // The line in S
  home_grant_shared = 1'b1;
  wait_load(ld(0, 0, target ^ paddr_t'(8)));
  home_grant_shared = 1'b0;
  wait_quiet();

  // The store miss and the loads fill the MSHR file
  since = cycle;
  store_id = st(0, store_addr, rand64());
  for (int t = 0; t < 100 && first_of(0, line_key(store_addr), REQ_READ_UNIQUE, since) < 0; t++)
    tick();
  tb_check(first_of(0, line_key(store_addr), REQ_READ_UNIQUE, since) >= 0, $sformatf(
           "%s: the store miss sent no READ_UNIQUE", what));
  busy_file(MSHR_ENTRIES - 1, fillers);
  wait_file_busy(fillers, since, what);
  read_counter(0, CNT_UNTRACKED, untracked_before);
  for (int i = 1; i <= acks_ahead; i++) during.push_back(fillers[i]);

  issued = cycle;
  id = seq_op(0, op, target, rand64(), 8'hff, AMO_OR);
  own_entry_watch(id, target, issued, 1, issued + 20, during, snoop_op, holdoff, fillers, read_at,
                  hold_start, beat1, what);

  tb_check(store_status_is(store_id, STATUS_DONE) && st_log.exists(id) && st_log[id].attempts > 1,
           $sformatf("%s: the store miss answered %s, the request taken on attempt %0d", what,
                     st_log.exists(store_id) ? st_log[store_id].status.name() : "nothing",
                     st_log.exists(id) ? st_log[id].attempts : 0));
  tb_check(link_count(0, line, REQ_READ_UNIQUE, issued, answered_or_now(id)) == 1 &&
           line_reads(0, line, issued, answered_or_now(id)) == 1, $sformatf(
           "%s: %0d reads of the line up to the answer, expected one READ_UNIQUE", what,
           line_reads(0, line, issued, answered_or_now(id))));

  // The other loads' fills came in the hold, ahead of the line's
  foreach (during[i]) begin
    longint done_at;
    done_at = beat_after(line_key(during[i]), hold_start);
    tb_check(done_at > hold_start && beat1 >= 0 && done_at < beat1, $sformatf(
             "%s: load fill %0d ended at %0d, the hold from %0d, the line's fill at %0d", what, i,
             done_at, hold_start, beat1));
  end
  free_file(fillers);
  wait_quiet();
  read_counter(0, CNT_UNTRACKED, untracked_after);
  tb_check(untracked_after == untracked_before, $sformatf(
           "%s: %0d untracked reads, the request's read must come from an MSHR entry", what,
           untracked_after - untracked_before));
  read_line_back(target);
endtask

task automatic test_lock_own_entry_resent();
  st_op_e ops[3] = '{ST_OP_AMO, ST_OP_LR, ST_OP_CBO_ZERO};
  int acks_ahead[3] = '{0, 5, 6};
  amo_model_on();
  for (int round = 0; round < 9; round++)
    lock_own_entry_resent_round(ops[round % 3], snp_op_e'(round % 2), acks_ahead[round / 3],
                                round);
endtask

// ---------------------------------------------------------------------------
// Request whose fill meets younger fills of its set
// ---------------------------------------------------------------------------

// Second beats of every fill of a line, in order
longint line_beats[longint][$];

function automatic void note_beats(paddr_t lines[$]);
  foreach (lines[i]) begin
    longint key;
    key = line_key(lines[i]);
    if (!fill_done_at[0].exists(key)) continue;
    if (line_beats.exists(key) && line_beats[key].size() > 0 &&
        line_beats[key][$] == fill_done_at[0][key])
      continue;
    line_beats[key].push_back(fill_done_at[0][key]);
  end
endfunction

// The latest second beat of the line's fills from one cycle to another, or -1
function automatic longint latest_beat(longint line, longint since, longint last);
  longint found;
  found = -1;
  if (!line_beats.exists(line)) return -1;
  foreach (line_beats[line][i])
    if (line_beats[line][i] >= since && line_beats[line][i] <= last) found = line_beats[line][i];
  return found;
endfunction

// The first second beat of the line's fills at or after a cycle, or -1
function automatic longint beat_from(longint line, longint since);
  longint beats[$];
  if (!line_beats.exists(line)) return -1;
  beats = line_beats[line];
  foreach (beats[i]) if (beats[i] >= since) return beats[i];
  return -1;
endfunction

// Write-back IDs that WRITE_BACK headers used in a window. A write-back buffer
// that filled up would have used every one of its IDs.
function automatic int writeback_ids(longint since, longint last);
  bit used[int];
  foreach (req_log[i])
    if (req_log[i].cache == 0 && req_log[i].op == REQ_WRITE_BACK && req_log[i].at >= since &&
        req_log[i].at <= last)
      used[int'(req_log[i].id)] = 1'b1;
  return used.size();
endfunction

// Acceptance of a request's first attempt while the sequencer's model holds it, or -1
function automatic longint first_accept(int id);
  longint first;
  first = -1;
  foreach (amo_ref.ops[h])
    if (amo_ref.ops[h].item.id == id && (first < 0 || amo_ref.ops[h].accept < first))
      first = amo_ref.ops[h].accept;
  return first;
endfunction

// In the reset configuration, two loads of a new line of one set come every
// third cycle on load ports 0 and 1, words 0 and 1, each line in its own page,
// so the second merges into the first's entry. Fifty cycles into them an LR,
// AMO ADD or CBO.ZERO of another new line of the set comes on store port 0,
// with nothing dirty in the cache. The loads go on for 300 cycles past it. The
// operation must be answered within 160 cycles of its fill's second beat with
// the model's value, and every load DONE with the model's data. The loads ask
// for a new line of the set every third cycle, faster than one set takes fills
// (a pass and its line move), so their waits grow with the queue. The
// specification bounds no load miss, so the worst wait is only printed.
task automatic open_set_round(st_op_e op, int latency, int round);
  paddr_t lines[$];
  int first_ids[$];
  int second_ids[$];
  paddr_t target;
  longint line;
  longint start;
  longint issued;
  longint taken;
  longint beat1;
  longint answers[$];
  longint worst;
  longint since;
  longint wall;
  longint worst_load;
  int id;
  int set;
  string what;
  set = 21 % NUM_SETS;
  what = $sformatf("round %0d, %s of a new line of set %0d at home latency %0d, %s", round,
                   op.name(), set, latency,
                   "two loads of a new line of the set every 3 cycles from 50 cycles before it");
  home_hold_line.delete();
  home_line_lat.delete();
  home_credits = 16;
  home_credit_hold = 1'b0;
  home_req_hold = 1'b0;
  restart();
  // The home model gives a response in the cycle after it is due, so the first
  // beat comes latency cycles after the header
  home_lat_mode = 0;
  home_l2_lat = latency - 1;
  // A full MSHR file sends the operation's read untracked
  amo_ref.untracked_demands = 1'b1;
  st_port_mask = 2'b01;
  line_beats.delete();
  target = make_addr(fresh_tag(), set, urand(WORDS_PER_LINE));
  line = line_key(target);

  // The load stream, then the operation 50 cycles into it
  start = cycle + 4;
  for (int k = 0; k < 117; k++) begin
    lines.push_back(make_addr(fresh_tag(), set, 0));
    first_ids.push_back(ld(0, 0, lines[k], SIZE_D, 1'b0, start + 3 * k));
    second_ids.push_back(ld(0, 1, lines[k] | paddr_t'(8), SIZE_D, 1'b0, start + 3 * k));
  end
  lines.push_back(target);
  case (op)
    ST_OP_AMO: id = amo(0, AMO_ADD, target, edge_operand(), 1'b0, start + 50);
    ST_OP_LR:  id = lr(0, target, 1'b0, start + 50);
    default:   id = cbo(0, op, target, start + 50);
  endcase

  taken = -1;
  wall = start + LOCK_WATCH_LIMIT;
  while (cycle < wall && !(st_log.exists(id) && load_finished(first_ids[$]) &&
                           load_finished(second_ids[$]))) begin
    tick();
    note_beats(lines);
    if (taken < 0) taken = first_accept(id);
  end
  wait_quiet();
  note_beats(lines);
  st_port_mask = 2'b11;

  // The operation, from its own fill. Each attempt ends with an answer RETRY
  // or the final answer, and one whose line came before that answer is held to
  // the bound from the latest such fill. A fill that lands after an answer
  // RETRY belongs to the attempt that was answered, not to the resend.
  issued = start + 50;
  if (late_retry_at.exists(id)) answers = late_retry_at[id];
  answers.sort();
  if (st_log.exists(id)) answers.push_back(st_log[id].resp);
  tb_check(answers.size() > 0, $sformatf("%s: never answered", what));
  worst = -1;
  since = issued;
  foreach (answers[a]) begin
    beat1 = latest_beat(line, since, answers[a]);
    if (beat1 >= 0) begin
      if (answers[a] - beat1 > worst) worst = answers[a] - beat1;
      tb_check(answers[a] <= beat1 + SEQ_ANSWER_BOUND, $sformatf(
               "%s: accepted at %0d, fill's second beat at %0d, answered at %0d, %0d cycles after it, bound %0d",
               what, taken, beat1, answers[a], answers[a] - beat1, SEQ_ANSWER_BOUND));
    end
    since = answers[a] + 1;
  end
  figure($sformatf("open_set_fill_bound_answer_%0d", round), real'(worst), "cycles");
  tb_check(worst >= 0, $sformatf("%s: no fill of the line came before an answer", what));
  tb_check(store_status_is(id, STATUS_DONE), $sformatf("%s: answered %s, expected DONE", what,
           st_log.exists(id) ? st_log[id].status.name() : "nothing"));
  tb_check(writeback_ids(start, answered_or_now(id)) == 0, $sformatf(
           "%s: a WRITE_BACK went out before the answer, with no line dirty", what));
  tb_check(link_count(0, line, REQ_READ_UNIQUE, issued, answered_or_now(id)) > 0 &&
           line_reads(0, line, issued, answered_or_now(id)) ==
           link_count(0, line, REQ_READ_UNIQUE, issued, answered_or_now(id)), $sformatf(
           "%s: %0d reads of the line up to the answer, %0d of them READ_UNIQUE", what,
           line_reads(0, line, issued, answered_or_now(id)),
           link_count(0, line, REQ_READ_UNIQUE, issued, answered_or_now(id))));

  // Every load, from its line's fill or its own acceptance. The bench checks
  // each value against the golden memory as it is answered.
  worst_load = 0;
  for (int k = 0; k < lines.size() - 1; k++) begin
    int ids[2];
    ids = '{first_ids[k], second_ids[k]};
    foreach (ids[j]) begin
      longint from;
      longint beat;
      if (!load_finished(ids[j])) begin
        tb_error($sformatf("%s: load of word %0d of line %h never answered", what, j,
                           line_key(lines[k])));
        continue;
      end
      checks++;
      if (ld_log[ids[j]].status != STATUS_DONE)
        tb_error($sformatf("%s: load of word %0d of line %h answered %s", what, j,
                           line_key(lines[k]), ld_log[ids[j]].status.name()));
      from = ld_log[ids[j]].accept;
      beat = beat_from(line_key(lines[k]), from);
      if (beat >= 0 && beat <= ld_log[ids[j]].resp) from = beat;
      if (ld_log[ids[j]].resp - from > worst_load) worst_load = ld_log[ids[j]].resp - from;
    end
  end
  figure($sformatf("open_set_fill_bound_worst_load_%0d", round), real'(worst_load), "cycles");
  read_line_back(target);
endtask

task automatic test_open_set_fill_bound();
  st_op_e ops[3] = '{ST_OP_LR, ST_OP_AMO, ST_OP_CBO_ZERO};
  int latencies[2] = '{20, 30};
  amo_model_on();
  foreach (latencies[l])
    foreach (ops[i]) open_set_round(ops[i], latencies[l], 3 * l + i);
endtask

// ---------------------------------------------------------------------------
// Random traffic of one set
// ---------------------------------------------------------------------------

// In the reset configuration, loads of new lines of one set, one or two of each
// line on random load ports up to two cycles apart, now and then loads of a
// recent line, and in about one pick in twelve an LR, AMO or CBO.ZERO of a new
// or recent line of the set. Reads take 20 to 60 cycles. Only the operations
// make lines dirty, one at a time, and every WbAck comes a few cycles after its
// header, so the write-back buffer never fills. The sequencer's model then
// holds every answer to its bound with no exception, and the lines of the
// operations are read back at the end.
task automatic test_random_open_set(int picks);
  paddr_t recent[$];
  paddr_t written[$];
  int set;
  int depth;
  amo_model_on();
  amo_ref.untracked_demands = 1'b1;
  amo_ref.slots_never_full = 1'b1;
  home_lat_mode = 3;
  home_l2_lat = 19;
  home_llc_lat = 59;
  if (!$value$plusargs("DEPTH=%d", depth)) depth = 24;
  set = urand(NUM_SETS);

  for (int i = 0; i < picks; i++) begin
    paddr_t line_addr;
    line_addr = (recent.size() > 0 && chance(15)) ? recent[urand(recent.size())] :
        make_addr(fresh_tag(), set, 0);
    if (chance(8)) begin
      paddr_t addr;
      addr = line_addr | paddr_t'(8 * urand(WORDS_PER_LINE));
      case (urand(3))
        0: void'(lr(0, addr, urand(2)));
        1: void'(amo(0, amo_op_e'(urand(9)), addr, edge_operand(), urand(2)));
        default: void'(cbo(0, ST_OP_CBO_ZERO, addr));
      endcase
      written.push_back(line_addr);
    end else begin
      int loads;
      loads = 1 + urand(2);
      for (int j = 0; j < loads; j++) begin
        int size;
        size = urand(4);
        void'(ld(0, urand(NUM_LD_PORTS), line_addr | paddr_t'(urand(64) & ~((1 << size) - 1)),
                 size_e'(size), urand(2), cycle + urand(3)));
      end
    end
    recent.push_back(line_addr);
    if (recent.size() > 16) void'(recent.pop_front());
    tick(1 + urand(4));
    while (queued(0) > depth && !test_over) tick();
  end
  wait_quiet();
  figure("random_open_set_operations", real'(written.size()), "requests");
  figure("random_open_set_writeback_ids", real'(writeback_ids(0, cycle)), "IDs");
  tb_check(writeback_ids(0, cycle) < WB_ENTRIES, $sformatf(
           "WRITE_BACKs used all %0d IDs, so the buffer may have filled and the bound checks are void",
           WB_ENTRIES));
  foreach (written[i]) read_line_back(written[i]);
endtask

`MDL_TEST("lock_rq_install", test_lock_rq_install())
`MDL_TEST("lock_rq_held_ack", test_lock_rq_held_ack())
`MDL_TEST("lock_illegal_rfo_read", test_lock_illegal_rfo_read())
`MDL_TEST("lock_illegal_restart", test_lock_illegal_restart())
`MDL_TEST("lock_lr_repair", test_lock_lr_repair())
`MDL_TEST("lock_own_entry_ack_held", test_lock_own_entry_ack_held())
`MDL_TEST("lock_own_entry_resent", test_lock_own_entry_resent())
`MDL_TEST("open_set_fill_bound", test_open_set_fill_bound())
`MDL_TEST("random_open_set", test_random_open_set(op_count(3000)))
