// Requests that meet on one line, swept across the ports

// A load miss on port p, then a store on port q, a load in the same cycle and a
// second load two cycles later, all to one word of the line, swept across the
// cycle in which the fill is installed. For q = 1 an older store is presented
// with it on port 0, to a line that hits or to another word of the same line,
// because port 1 only takes the younger of two stores in one cycle. With an E
// grant the line is read once. With an S grant the store's READ_UNIQUE follows
// the CompAck. Every value is checked by the reference model.
task automatic test_store_load_fill_ports();
  int arrival;
  int landed[NUM_LD_PORTS][NUM_ST_PORTS];
  paddr_t warm;
  home_lat_mode = 0;
  prefetcher_off();
  calibrate_fill(arrival);
  warm = make_addr(fresh_tag(), 5, 0);
  wait_store(st(0, warm, rand64()));
  wait_quiet();

  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    for (int q = 0; q < NUM_ST_PORTS; q++) begin
      for (int round = 0; round < 2; round++) begin
        landed[p][q] = 0;
        for (int d = arrival - 6; d <= arrival + 8; d++) begin
          paddr_t target;
          paddr_t word;
          longint line;
          longint since;
          longint at;
          int store_id;
          int leader_id;
          bit same_line;
          req_rec_t reads[$];
          string what;
          target = make_addr(fresh_tag(), urand(64), 0);
          word = target | paddr_t'(8 * urand(8));
          line = line_key(target);
          same_line = q == 1 && d % 2 == 0;
          what = $sformatf("load port %0d, store port %0d%s, store %0d cycles after the miss, %s grant",
                           p, q, same_line ? " behind a store to the line" : "", d,
                           round ? "S" : "E");
          since = cycle;
          at = cycle + 3;
          home_grant_shared = round;
          leader_id = 0;

          void'(ld(0, p, target, SIZE_D, 1'b0, at));
          if (q == 1) begin
            paddr_t leader;
            leader = same_line ? target | paddr_t'(8 * ((word[5:3] + 1) % 8)) : warm | paddr_t'(8 * urand(8));
            leader_id = st(0, leader, rand64(), 8'hff, at + d);
          end
          store_id = st(0, word, rand64(), random_mask(), at + d);
          void'(ld(0, (p + 1) % NUM_LD_PORTS, word, SIZE_D, 1'b0, at + d));
          void'(ld(0, (p + 2) % NUM_LD_PORTS, word, SIZE_D, 1'b0, at + d + 2));
          wait_quiet();
          home_grant_shared = 1'b0;

          tb_check(st_log[store_id].status == STATUS_DONE, $sformatf("%s: store answered %s", what,
                                                                     st_log[store_id].status.name()));
          if (st_log[store_id].port == q && st_log[store_id].attempts == 1) landed[p][q]++;
          if (q == 1)
            tb_check(st_log[leader_id].status == STATUS_DONE, $sformatf(
                     "%s: older store answered %s", what, st_log[leader_id].status.name()));
          reads_of(0, line, since, reads);
          if (round == 0)
            tb_check(reads.size() == 1, $sformatf("%s: %0d reads, expected one", what, reads.size()));
          else
            tb_check(reads.size() == 2 && reads[1].op == REQ_READ_UNIQUE &&
                     ack_after(0, line, since) <= reads[1].at, $sformatf(
                     "%s: %0d reads, expected READ_SHARED then READ_UNIQUE after the CompAck",
                     what, reads.size()));
          wait_load(ld(0, p, word));
        end
        // The sweep is void if the store never reached its port on its first try
        tb_check(landed[p][q] > 0, $sformatf(
                 "load port %0d, store port %0d, %s grant: the store never took port %0d first time",
                 p, q, round ? "S" : "E", q));
        $display("load port %0d, store port %0d, %s grant: %0d of 15 stores on port %0d first time",
                 p, q, round ? "S" : "E", landed[p][q], q);
      end
    end
  end
endtask

// Every MSHR entry is held by a demand, then one more demand misses and waits
// in the retry queue. Four later demands, each with its own line, wake the
// queue again with their L2Acks or fills, so the first demand retries several
// times while the file stays full. In each mode the waiting demands send what
// the mode table gives (nothing, one READ_L2 or one untracked read each) and
// nothing more on their retries, and after the file drains each line has been
// read as the mode gives.
task automatic test_full_file_retries();
  localparam int Waiting = 5;
  home_lat_mode = 0;
  prefetcher_off();
  for (int mode = 0; mode < 4; mode++) begin
    paddr_t fillers[$];
    paddr_t waiting[$];
    int ids[$];
    int shared_reads;
    int l2_reads;
    int count_before[NUM_COUNTERS];
    int count_after[NUM_COUNTERS];
    longint since;
    apb_write(0, REG_MODE, mode);
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(0, counter_e'(i), count_before[i]);
    since = cycle;

    // Every entry held by a demand
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      fillers.push_back(make_addr(fresh_tag(), i % 32, 0));
      home_hold_line[line_key(fillers[i])] = 1'b1;
      void'(ld(0, i % NUM_LD_PORTS, fillers[i] | paddr_t'(8 * (i % 8))));
    end
    tick(40);

    // Demands that find the file full, the first one well ahead of the rest
    for (int i = 0; i < Waiting; i++) begin
      waiting.push_back(make_addr(fresh_tag(), 40 + i, 0));
      ids.push_back(ld(0, i % NUM_LD_PORTS, waiting[i] | paddr_t'(8 * urand(8))));
      tick(i == 0 ? 80 : 30);
    end
    tick(100);
    shared_reads = count_for(waiting, REQ_READ_SHARED, since);
    l2_reads = count_for(waiting, REQ_READ_L2, since);
    tb_check(shared_reads == (mode == 3 ? Waiting : 0) && l2_reads == (mode == 2 ? Waiting : 0),
             $sformatf("mode %0d, file full: %0d READ_SHARED and %0d READ_L2 for %0d waiting demands",
                       mode, shared_reads, l2_reads, Waiting));

    // Drain the file
    home_hold_line.delete();
    wait_quiet();
    foreach (ids[i])
      tb_check(ld_log[ids[i]].status == STATUS_DONE, $sformatf(
               "mode %0d: waiting demand %0d answered %s", mode, i, ld_log[ids[i]].status.name()));
    shared_reads = count_for(waiting, REQ_READ_SHARED, since);
    l2_reads = count_for(waiting, REQ_READ_L2, since);
    tb_check(shared_reads == Waiting && l2_reads == (mode == 2 ? Waiting : 0), $sformatf(
             "mode %0d, drained: %0d READ_SHARED and %0d READ_L2 for %0d waiting demands",
             mode, shared_reads, l2_reads, Waiting));
    for (int i = 0; i < NUM_COUNTERS; i++) read_counter(0, counter_e'(i), count_after[i]);
    tb_check(count_after[CNT_D2P] - count_before[CNT_D2P] == (mode >= 2 ? Waiting : 0), $sformatf(
             "mode %0d: CNT_D2P counted %0d", mode, count_after[CNT_D2P] - count_before[CNT_D2P]));
    tb_check(count_after[CNT_L2_ONLY] - count_before[CNT_L2_ONLY] == (mode == 2 ? Waiting : 0), $sformatf(
             "mode %0d: CNT_L2_ONLY counted %0d", mode, count_after[CNT_L2_ONLY] - count_before[CNT_L2_ONLY]));
    tb_check(count_after[CNT_UNTRACKED] - count_before[CNT_UNTRACKED] == (mode == 3 ? Waiting : 0), $sformatf(
             "mode %0d: CNT_UNTRACKED counted %0d", mode, count_after[CNT_UNTRACKED] - count_before[CNT_UNTRACKED]));
  end
endtask

// Dispatch
`MDL_TEST("store_load_fill_ports", test_store_load_fill_ports())
`MDL_TEST("full_file_retries", test_full_file_retries())
