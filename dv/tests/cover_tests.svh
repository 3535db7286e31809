// Directed tests for cover points that the other tests leave unhit

// A load that found every entry held by a demand sends an untracked READ_SHARED
// and waits in the retry queue. The other entries are then freed while that
// read is held, so the retried load adopts it, and a store merges into the
// adopting entry. The read is granted S, so the store needs READ_UNIQUE.
task automatic test_adopt_store_shared();
  for (int n = 0; n < 4; n++) begin
    paddr_t fillers[$];
    paddr_t target;
    longint since;
    int store_id;
    int reads_unique;
    since  = cycle;
    target = make_addr(fresh_tag(), urand(64), 0);
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      fillers.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(fillers[i])] = 1'b1;
      void'(ld(0, i % 3, fillers[i]));
    end
    tick(30);

    home_grant_shared = 1'b1;
    home_hold_line[line_key(target)] = 1'b1;
    void'(ld(0, 0, target));
    tick(20);
    foreach (fillers[i]) home_hold_line.delete(line_key(fillers[i]));
    tick(60 + 4 * n);

    store_id = st(0, target | 8, rand64());
    tick(20);
    home_hold_line.delete(line_key(target));
    wait_quiet();
    home_grant_shared = 1'b0;

    tb_check(st_log[store_id].status == STATUS_DONE,
             $sformatf("store to %h answered %s", target | 8, st_log[store_id].status.name()));
    reads_unique = count_requests(0, REQ_READ_UNIQUE, since);
    tb_check(reads_unique == 1, $sformatf(
             "store to a line granted S sent %0d READ_UNIQUE, expected 1", reads_unique));
    wait_load(ld(0, 1, target | 8));
  end
endtask

// A corrected word holds S5 while the next load of its port is ready to answer.
// From the ninth round on, a SnpUnique to the corrected word's line is sent one
// cycle later each round, from ten cycles before the load, so that its tag write
// sweeps over the load's stages.
task automatic test_ce_held_load();
  paddr_t other;
  other = make_addr(fresh_tag(), 0, 0);
  warm(0, other);
  for (int round = 0; round < 24; round++) begin
    paddr_t line;
    paddr_t addr;
    longint start;
    int bank;
    int port;
    int first;
    int second;
    bank = round % NUM_BANKS;
    port = round % NUM_LD_PORTS;
    line = make_addr(fresh_tag(), 1 + round % 60, 0);
    addr = line | paddr_t'(8 * bank);
    warm(0, addr, 1'b1);
    wait_quiet();
    inject_data(0, bank, 1'b0);
    wait_store(st(0, addr, rand64()));
    wait_injected(0);

    start  = cycle;
    first  = ld(0, port, addr, SIZE_D, 1'b0, start + 12);
    second = ld(0, port, other | paddr_t'(8 * bank), SIZE_D, 1'b0, start + 13);
    if (round >= 8) snoop(0, line, SNP_UNIQUE, start + round - 8);
    wait_load(first);
    wait_load(second);
    wait_quiet();

    tb_check(ld_log[first].status == STATUS_DONE && ld_log[second].status == STATUS_DONE,
             $sformatf("round %0d: loads answered %s and %s", round,
                       ld_log[first].status.name(), ld_log[second].status.name()));
    if (round < 8) begin
      tb_check(ld_log[first].resp - ld_log[first].accept == 6, $sformatf(
               "round %0d: corrected load answered after %0d cycles, expected 6", round,
               ld_log[first].resp - ld_log[first].accept));
    end
  end
endtask

// Nine loads to one new line while its read waits for a header credit. The
// one credit goes to a read of another line and is not returned until the
// loads are in, so the first eight share the unsent entry and the ninth
// replays. Once the read is out, the ninth waits for the fill and hits.
task automatic test_merge_ninth_unsent();
  for (int round = 0; round < 4; round++) begin
    paddr_t decoy;
    paddr_t target;
    longint since;
    int ids[$];
    home_credits = 1;
    home_credit_hold = 1'b1;
    restart();
    since  = cycle;
    decoy  = make_addr(fresh_tag(), urand(64), 0);
    target = make_addr(fresh_tag(), urand(64), 0);
    ids.push_back(ld(0, 0, decoy));
    tick(20);
    for (int i = 0; i < 9; i++) begin
      ids.push_back(ld(0, i % 3, target | paddr_t'(8 * (i % 8)), SIZE_D, 1'b0, cycle + 1 + i / 3));
    end
    tick(30 + 4 * round);
    home_credit_hold = 1'b0;
    foreach (ids[i]) wait_load(ids[i]);
    wait_quiet();
    tb_check(requests_for(0, target, since) == 1,
             $sformatf("line %h: %0d reads for nine loads", line_of(target),
                       requests_for(0, target, since)));
  end
  home_credits = 16;
endtask

// Dispatch
`MDL_TEST("adopt_store_shared", test_adopt_store_shared())
`MDL_TEST("ce_held_load", test_ce_held_load())
`MDL_TEST("merge_ninth_unsent", test_merge_ninth_unsent())
