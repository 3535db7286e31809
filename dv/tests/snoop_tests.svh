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

// Every snoop on every state, with the table's outcome, then the line used again
task automatic test_snoop_states();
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

task automatic run_snoop_test(string name);
  case (name)
    "snoop_states": test_snoop_states();
    "snoop_wb_buffer": test_snoop_wb_buffer();
    default: run_review_test(name);
  endcase
endtask
