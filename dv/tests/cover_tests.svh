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

task automatic run_cover_test(string name);
  case (name)
    "adopt_store_shared": test_adopt_store_shared();
    default: tb_error($sformatf("no test named %s", name));
  endcase
endtask
