// Miss decisions of several ports in one cycle and in consecutive cycles

typedef enum int {
  LANE_NONE,
  LANE_LOAD,
  LANE_STORE,
  LANE_RFO
} lane_kind_e;

// Counters that a round compares before and after
typedef struct {
  int reclaim;
  int d2p;
  int untracked;
  int l2_only;
  int pf_drop;
  int rq_retry;
} decide_counts_t;

task automatic read_decide_counts(output decide_counts_t counts);
  read_counter(0, CNT_RECLAIM, counts.reclaim);
  read_counter(0, CNT_D2P, counts.d2p);
  read_counter(0, CNT_UNTRACKED, counts.untracked);
  read_counter(0, CNT_L2_ONLY, counts.l2_only);
  read_counter(0, CNT_PF_DROP, counts.pf_drop);
  read_counter(0, CNT_RQ_RETRY, counts.rq_retry);
endtask

function automatic decide_counts_t counts_since(decide_counts_t first, decide_counts_t last);
  decide_counts_t delta;
  delta.reclaim = last.reclaim - first.reclaim;
  delta.d2p = last.d2p - first.d2p;
  delta.untracked = last.untracked - first.untracked;
  delta.l2_only = last.l2_only - first.l2_only;
  delta.pf_drop = last.pf_drop - first.pf_drop;
  delta.rq_retry = last.rq_retry - first.rq_retry;
  return delta;
endfunction

function automatic string show_counts(decide_counts_t delta);
  return $sformatf("reclaims %0d, D2P %0d, untracked %0d, L2-only %0d, prefetch drops %0d, RQ retries %0d",
                   delta.reclaim, delta.d2p, delta.untracked, delta.l2_only, delta.pf_drop,
                   delta.rq_retry);
endfunction

// Restarts the cache and gives every MSHR entry a sent RFO whose Data the home
// node holds, one RFO a cycle. Entries fill in order after reset, as the other
// reclaim tests take it, so RFO k holds entry k. The lines of the entries set in
// shared_mask are first brought in S, so that their RFO is an upgrade and loads
// hit them.
task automatic prefetch_file(int shared_mask, output paddr_t rfo_lines[$], output longint since);
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  rfo_lines.delete();
  for (int k = 0; k < MSHR_ENTRIES; k++) rfo_lines.push_back(make_addr(fresh_tag(), 8 + k, 0));
  home_grant_shared = 1'b1;
  for (int k = 0; k < MSHR_ENTRIES; k++) if (shared_mask[k]) warm(0, rfo_lines[k]);
  wait_quiet();
  home_grant_shared = 1'b0;

  since = cycle;
  for (int k = 0; k < MSHR_ENTRIES; k++) begin
    home_hold_line[line_key(rfo_lines[k])] = 1'b1;
    void'(rfo(0, rfo_lines[k], since + 2 + k));
  end
  for (int k = 0; k < MSHR_ENTRIES; k++) wait_reads(0, line_key(rfo_lines[k]), since, 1);
  tick(10);
  for (int k = 0; k < MSHR_ENTRIES; k++)
    tb_check(saw_request(0, line_key(rfo_lines[k]), REQ_READ_UNIQUE, since), $sformatf(
             "RFO %0d of the prefetch file sent no READ_UNIQUE", k));
endtask

// Cycles from acceptance to the read header of a lone demand with free entries,
// on each load port
task automatic lone_read_latency(output int latency[NUM_LD_PORTS]);
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    paddr_t line;
    int id;
    line = make_addr(fresh_tag(), 50 + p, 0);
    id = ld(0, p, line);
    wait_quiet();
    latency[p] = int'(first_request(0, line, ld_log[id].accept) - ld_log[id].accept);
  end
  figure("free_entry_read_latency", real'(latency[0]), "cycles from acceptance");
endtask

// Allocation of a demand after its tag result, from its read header, as in
// reclaim_alloc_latency
function automatic int alloc_latency(int id, paddr_t line, int free_latency[NUM_LD_PORTS]);
  longint header;
  header = first_request(0, line, ld_log[id].accept);
  if (header < 0) return 1 << 20;
  return FREE_ENTRY_ALLOC + int'(header - ld_log[id].accept) - free_latency[ld_log[id].port];
endfunction

function automatic void check_store_done(int id, string what);
  tb_check(st_log.exists(id) && st_log[id].status == STATUS_DONE, $sformatf(
           "%s: %s id %0d answered %s", what, st_log.exists(id) ? st_log[id].op.name() : "store", id,
           st_log.exists(id) ? st_log[id].status.name() : "nothing"));
endfunction

// Acceptance cycle of a lane's load or store request
function automatic longint lane_accept(lane_kind_e kind, int id);
  if (kind == LANE_LOAD) return ld_log.exists(id) ? ld_log[id].accept : -1;
  return st_log.exists(id) ? st_log[id].accept : -1;
endfunction

// ---------------------------------------------------------------------------
// A reclaim with the other lanes on the prefetch entries' lines
// ---------------------------------------------------------------------------

// Every entry holds a sent RFO. A demand to a new line misses on one load port,
// while the other two load lanes and the two store lanes carry lines of chosen
// entries, each in S3 from two cycles before the demand's S3 to two last. A
// load of an upgraded S line hits, a load of an absent line merges into its
// entry, a STORE misses and becomes the entry's pending store, and an RFO finds
// the entry and sends nothing. Only a load or store miss that reaches an entry
// by the demand's cycle keeps that entry from the reclaim, so the demand must
// reclaim and allocate within 2 cycles of its tag result in every round. At
// most two other lanes miss in the demand's cycle, so that it keeps a miss port.
// The last six rounds have one load or STORE miss on the first entry in the
// demand's cycle and nothing else.
localparam int OTHER_LANES = 4;

task automatic test_reclaim_lanes_on_prefetches();
  int named[7][OTHER_LANES] = '{
      '{0, 1, 2, 3},
      '{1, 0, 3, 2},
      '{0, 2, 4, 6},
      '{3, 2, 1, 0},
      '{4, 5, 6, 7},
      '{0, 0, 1, 1},
      '{0, 0, 0, 0}
  };
  int shifts[6][OTHER_LANES] = '{
      '{0, 0, 0, 0},
      '{-1, -1, -1, -1},
      '{1, 1, 1, 1},
      '{-2, -1, 0, 1},
      '{0, -1, 1, 0},
      '{2, 0, -2, 0}
  };
  lane_kind_e store_side[4][2] = '{
      '{LANE_STORE, LANE_RFO},
      '{LANE_RFO, LANE_RFO},
      '{LANE_RFO, LANE_STORE},
      '{LANE_NONE, LANE_NONE}
  };
  int masks[4];
  int free_latency[NUM_LD_PORTS];
  int worst;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  lone_read_latency(free_latency);
  masks = '{0, 32'h5555_5555, 32'haaaa_aaaa, 32'hffff_ffff};
  worst = 0;

  for (int round = 0; round < 48; round++) begin
    paddr_t rfo_lines[$];
    paddr_t demand;
    paddr_t lane_addr[OTHER_LANES];
    lane_kind_e kind[OTHER_LANES];
    int entry[OTHER_LANES];
    int offset[OTHER_LANES];
    int lane_id[OTHER_LANES];
    bit lane_hits[OTHER_LANES];
    int port;
    int load_ports[2];
    int shared_mask;
    int misses;
    int victim;
    int id;
    int latency;
    longint since;
    longint at;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;

    port = (round + round / 6) % NUM_LD_PORTS;
    load_ports[0] = (port + 1) % NUM_LD_PORTS;
    load_ports[1] = (port + 2) % NUM_LD_PORTS;
    if (round < 42) begin
      shared_mask = masks[round % 4];
      for (int i = 0; i < OTHER_LANES; i++) begin
        entry[i] = named[round / 6][i] % MSHR_ENTRIES;
        offset[i] = shifts[round % 6][i];
      end
      kind[0] = LANE_LOAD;
      kind[1] = LANE_LOAD;
      kind[2] = store_side[(round / 3) % 4][0];
      kind[3] = store_side[(round / 3) % 4][1];
    end else begin
      // One miss on the first entry in the demand's cycle
      shared_mask = 0;
      for (int i = 0; i < OTHER_LANES; i++) begin
        kind[i] = LANE_NONE;
        entry[i] = 0;
        offset[i] = 0;
      end
      if (round < 45) kind[0] = LANE_LOAD;
      else kind[2] = LANE_STORE;
    end
    for (int i = 0; i < OTHER_LANES; i++) lane_hits[i] = kind[i] == LANE_LOAD && shared_mask[entry[i]];

    // The demand keeps a miss port: at most two other misses in its cycle
    misses = 0;
    for (int i = 0; i < OTHER_LANES; i++)
      if (offset[i] == 0 && (kind[i] == LANE_STORE || (kind[i] == LANE_LOAD && !lane_hits[i])))
        misses++;
    for (int i = 2; i < OTHER_LANES; i++)
      if (misses > 2 && kind[i] == LANE_STORE && offset[i] == 0) begin
        kind[i] = LANE_RFO;
        misses--;
      end

    // The lowest entry that no load or store miss reaches by the demand's cycle.
    // A later miss of the lines of that entry would adopt the reclaimed read,
    // so it names another entry of the same kind.
    victim = 0;
    for (int e = 0; e < MSHR_ENTRIES; e++) begin
      bit kept;
      kept = 1'b0;
      for (int i = 0; i < OTHER_LANES; i++)
        if (entry[i] == e && offset[i] <= 0 &&
            (kind[i] == LANE_STORE || (kind[i] == LANE_LOAD && !lane_hits[i])))
          kept = 1'b1;
      if (!kept) begin
        victim = e;
        break;
      end
    end
    for (int i = 0; i < OTHER_LANES; i++) begin
      if (offset[i] > 0 && entry[i] == victim && !lane_hits[i]) begin
        if (kind[i] == LANE_STORE) kind[i] = LANE_RFO;
        else if (kind[i] == LANE_LOAD) entry[i] = (victim + 2) % MSHR_ENTRIES;
      end
    end

    what = $sformatf("round %0d, demand on port %0d, lanes %s %0d at %0d, %s %0d at %0d, %s %0d at %0d, %s %0d at %0d",
                     round, port, lane_hits[0] ? "hit" : kind[0].name(), entry[0], offset[0],
                     lane_hits[1] ? "hit" : kind[1].name(), entry[1], offset[1], kind[2].name(),
                     entry[2], offset[2], kind[3].name(), entry[3], offset[3]);

    prefetch_file(shared_mask, rfo_lines, since);
    read_decide_counts(start);
    demand = make_addr(fresh_tag(), 44, 0);
    home_hold_line[line_key(demand)] = 1'b1;
    at = cycle + 6;
    id = ld(0, port, demand | paddr_t'(8 * port), SIZE_D, 1'b0, at);
    for (int i = 0; i < 2; i++) begin
      lane_addr[i] = rfo_lines[entry[i]] | paddr_t'(8 * load_ports[i]);
      if (kind[i] == LANE_LOAD)
        lane_id[i] = ld(0, load_ports[i], lane_addr[i], SIZE_D, 1'b0, at + offset[i]);
    end
    // RFOs leave their queue in order, so the earlier one goes first
    for (int i = 2; i < OTHER_LANES; i++) begin
      lane_addr[i] = rfo_lines[entry[i]] | paddr_t'(8 * (4 + i));
      if (kind[i] == LANE_STORE) lane_id[i] = st(0, lane_addr[i], rand64(), 8'hff, at + offset[i]);
    end
    if (kind[2] == LANE_RFO && kind[3] == LANE_RFO && offset[3] < offset[2]) begin
      lane_id[3] = rfo(0, lane_addr[3], at + offset[3]);
      lane_id[2] = rfo(0, lane_addr[2], at + offset[2]);
    end else begin
      for (int i = 2; i < OTHER_LANES; i++)
        if (kind[i] == LANE_RFO) lane_id[i] = rfo(0, lane_addr[i], at + offset[i]);
    end
    tick(40);
    home_hold_line.delete();
    wait_quiet();
    read_decide_counts(finish);
    delta = counts_since(start, finish);

    check_done(id, what);
    tb_check(ld_log[id].accept == at, $sformatf("%s: the demand was accepted %0d cycles late", what,
                                                ld_log[id].accept - at));
    for (int i = 0; i < OTHER_LANES; i++) begin
      if (kind[i] == LANE_NONE) continue;
      if (kind[i] == LANE_LOAD) check_done(lane_id[i], what);
      else check_store_done(lane_id[i], what);
      tb_check(lane_accept(kind[i], lane_id[i]) == at + offset[i], $sformatf(
               "%s: lane %0d was accepted in %0d, planned for %0d", what, i,
               lane_accept(kind[i], lane_id[i]), at + offset[i]));
      if (kind[i] == LANE_STORE)
        tb_check(st_log[lane_id[i]].attempts == 1, $sformatf(
                 "%s: the STORE took %0d attempts", what, st_log[lane_id[i]].attempts));
      if (lane_hits[i])
        tb_check(ld_log[lane_id[i]].resp - ld_log[lane_id[i]].accept == 5, $sformatf(
                 "%s: the load of an S line was answered after %0d cycles, not as a hit", what,
                 ld_log[lane_id[i]].resp - ld_log[lane_id[i]].accept));
    end
    check_one_read(demand, since, what);
    foreach (rfo_lines[k]) check_one_read(rfo_lines[k], since, what);
    tb_check(delta.reclaim == 1 && delta.d2p == 0, $sformatf("%s: %s", what, show_counts(delta)));
    latency = alloc_latency(id, demand, free_latency);
    if (latency > worst) worst = latency;
    tb_check(latency <= ALLOC_LIMIT, $sformatf(
             "%s: the demand allocated %0d cycles after its tag result", what, latency));
  end
  figure("demand_alloc_latency_lanes_on_prefetches", real'(worst), "cycles from the tag result");
endtask

// ---------------------------------------------------------------------------
// A reclaim whose first victim takes its first Data beat in the decision cycle
// ---------------------------------------------------------------------------

// Every entry holds a sent RFO. The Data of the first RFO are let go, and a
// demand to a new line comes at a swept offset from that response's first beat.
// A beat in the decision cycle keeps the entry, so the demand takes the next
// one. In every other round two loads of the demand's cycle also merge into the
// second and third entries, so that the first three victims all drop out in that
// cycle and the demand needs the fourth. The demand must allocate within 2 cycles
// of its tag result in every round, and reclaim whenever its S3 is not after the
// beat. The sweep must put the demand's S3 on the beat with and without the
// merges.
task automatic test_window_reclaim_victim_beat();
  int free_latency[NUM_LD_PORTS];
  int worst;
  int on_beat[2];
  int nearest;
  int farthest;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  lone_read_latency(free_latency);
  worst = 0;
  on_beat = '{0, 0};
  nearest = 1 << 20;
  farthest = -(1 << 20);

  for (int round = 0; round < 30; round++) begin
    paddr_t rfo_lines[$];
    paddr_t demand;
    int merge_ids[$];
    int with_merges;
    int gap;
    int port;
    int id;
    int latency;
    int offset;
    longint since;
    longint mark;
    longint beat;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    with_merges = round % 2;
    gap = round / 2 - 9;
    port = (round / 2) % NUM_LD_PORTS;
    what = $sformatf("demand on port %0d %0d cycles after the release of the first Data%s", port, gap,
                     with_merges ? ", merges into the second and third entries" : "");

    prefetch_file(0, rfo_lines, since);
    read_decide_counts(start);
    demand = make_addr(fresh_tag(), 44, 0);
    home_hold_line[line_key(demand)] = 1'b1;
    mark = cycle + 12;
    id = ld(0, port, demand | paddr_t'(8 * port), SIZE_D, 1'b0, mark + gap);
    if (with_merges)
      for (int k = 1; k <= 2; k++)
        merge_ids.push_back(ld(0, (port + k) % NUM_LD_PORTS, rfo_lines[k] | paddr_t'(8 * ((port + k) % NUM_LD_PORTS)),
                               SIZE_D, 1'b0, mark + gap));
    while (cycle < mark) tick();
    home_hold_line.delete(line_key(rfo_lines[0]));
    tick(40);
    home_hold_line.delete();
    wait_quiet();
    read_decide_counts(finish);
    delta = counts_since(start, finish);

    beat = -1;
    foreach (ack_log[i]) if (ack_log[i].line == line_key(rfo_lines[0]) && ack_log[i].beat0 >= since) beat = ack_log[i].beat0;
    tb_check(beat >= 0, $sformatf("%s: no Data beat for the first RFO", what));
    offset = int'(ld_log[id].accept + 3 - beat);
    what = $sformatf("%s (S3 %0d cycles after the beat)", what, offset);
    if (beat >= 0) begin
      if (offset == 0) on_beat[with_merges]++;
      if (offset < nearest) nearest = offset;
      if (offset > farthest) farthest = offset;
    end

    check_done(id, what);
    foreach (merge_ids[i]) check_done(merge_ids[i], what);
    foreach (merge_ids[i])
      tb_check(ld_log[merge_ids[i]].accept == ld_log[id].accept, $sformatf(
               "%s: a merging load was accepted %0d cycles after the demand", what,
               ld_log[merge_ids[i]].accept - ld_log[id].accept));
    check_one_read(demand, since, what);
    foreach (rfo_lines[k]) check_one_read(rfo_lines[k], since, what);
    // Once the beat is taken, the fill may retire the entry before the demand decides
    if (offset <= 0)
      tb_check(delta.reclaim == 1 && delta.d2p == 0, $sformatf("%s: %s", what, show_counts(delta)));
    else
      tb_check(delta.reclaim <= 1 && delta.d2p == 0, $sformatf("%s: %s", what, show_counts(delta)));
    latency = alloc_latency(id, demand, free_latency);
    if (latency > worst) worst = latency;
    tb_check(latency <= ALLOC_LIMIT, $sformatf(
             "%s: the demand allocated %0d cycles after its tag result", what, latency));
  end
  figure("demand_alloc_latency_victim_beat", real'(worst), "cycles from the tag result");
  figure("victim_beat_sweep_first", real'(nearest), "cycles from the beat to the demand's S3");
  figure("victim_beat_sweep_last", real'(farthest), "cycles from the beat to the demand's S3");
  tb_check(on_beat[0] > 0 && on_beat[1] > 0, $sformatf(
           "the sweep put the demand's S3 on the beat in %0d rounds without merges and %0d with",
           on_beat[0], on_beat[1]));
endtask

// ---------------------------------------------------------------------------
// A merge and a reclaim of one entry in consecutive cycles
// ---------------------------------------------------------------------------

// The first entry holds a sent RFO, and a load or a STORE of its line merges
// into it at a swept offset from a demand to a new line, from two cycles before
// the demand's S3 to two last. Every other entry holds an RFO as well, or every
// other entry holds a demand. A merge by the demand's cycle makes the entry a
// demand entry, so the demand reclaims the second entry or, with no other
// prefetch entry, waits in the retry queue behind one untracked read. A merge
// after it finds the entry reclaimed and the RFO's read untracked, and is served
// by that read. Each line is read once.
task automatic test_window_merge_then_reclaim();
  for (int round = 0; round < 40; round++) begin
    paddr_t rfo_lines[$];
    paddr_t fillers[$];
    paddr_t demand;
    longint since;
    longint at;
    bit all_prefetch;
    bit store_merge;
    int gap;
    int port;
    int id;
    int merge_id;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    gap = round % 5 - 2;
    all_prefetch = (round / 5) % 2 == 0;
    store_merge = (round / 10) % 2 == 1;
    port = (round / 20 + round) % NUM_LD_PORTS;
    what = $sformatf("%s merges %0d cycles after the demand on port %0d, %s", store_merge ? "STORE" :
                     "load", gap, port, all_prefetch ? "every entry a prefetch" :
                     "one prefetch entry");

    if (all_prefetch) prefetch_file(0, rfo_lines, since);
    else begin
      restart();
      prefetcher_off();
      home_lat_mode = 0;
      apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
      since = cycle;
      hold_rfos(1, rfo_lines);
      wait_reads(0, line_key(rfo_lines[0]), since, 1);
      hold_demands(MSHR_ENTRIES - 1, fillers);
      tick(40);
    end
    read_decide_counts(start);
    demand = make_addr(fresh_tag(), 44, 0);
    home_hold_line[line_key(demand)] = 1'b1;
    at = cycle + 6;
    id = ld(0, port, demand | paddr_t'(8 * port), SIZE_D, 1'b0, at);
    if (store_merge) merge_id = st(0, rfo_lines[0] | 56, rand64(), 8'hff, at + gap);
    else
      merge_id = ld(0, (port + 1) % NUM_LD_PORTS, rfo_lines[0] | paddr_t'(8 * ((port + 1) % NUM_LD_PORTS)),
                    SIZE_D, 1'b0, at + gap);
    tick(40);
    home_hold_line.delete();
    wait_quiet();
    read_decide_counts(finish);
    delta = counts_since(start, finish);

    check_done(id, what);
    if (store_merge) begin
      check_store_done(merge_id, what);
      tb_check(st_log[merge_id].attempts == 1 && st_log[merge_id].accept == at + gap, $sformatf(
               "%s: the STORE was accepted in %0d after %0d attempts, planned for %0d", what,
               st_log[merge_id].accept, st_log[merge_id].attempts, at + gap));
    end else begin
      check_done(merge_id, what);
      tb_check(ld_log[merge_id].accept == at + gap, $sformatf(
               "%s: the merging load was accepted in %0d, planned for %0d", what,
               ld_log[merge_id].accept, at + gap));
    end
    tb_check(ld_log[id].accept == at, $sformatf("%s: the demand was accepted %0d cycles late", what,
                                                ld_log[id].accept - at));
    check_one_read(demand, since, what);
    foreach (rfo_lines[k]) check_one_read(rfo_lines[k], since, what);
    foreach (fillers[k]) check_one_read(fillers[k], since, what);
    if (all_prefetch && gap <= 0)
      tb_check(delta.reclaim == 1 && delta.d2p == 0, $sformatf("%s: %s", what, show_counts(delta)));
    else if (all_prefetch)
      // The late merge may take an entry of its own by a reclaim, or wait
      tb_check(delta.reclaim >= 1 && delta.reclaim <= 2 && delta.d2p == 0, $sformatf(
               "%s: %s", what, show_counts(delta)));
    else if (gap <= 0)
      tb_check(delta.reclaim == 0 && delta.d2p == 1 && delta.untracked == 1, $sformatf(
               "%s: %s", what, show_counts(delta)));
    else
      tb_check(delta.reclaim == 1 && delta.d2p == 0 && delta.untracked == 0, $sformatf(
               "%s: %s", what, show_counts(delta)));
  end
endtask

// ---------------------------------------------------------------------------
// Three ports on one new line in one cycle
// ---------------------------------------------------------------------------

// Three loads, a STORE and two loads, a STORE, an RFO and a load, or an RFO and
// two loads miss on one new line in one cycle, and a STORE with three loads
// makes four misses, of which one replays. The file has free entries, one free
// entry, no free entry but one prefetch entry, or only demand entries, in the
// reclaim mode (where the group sends one untracked read) and in the standard
// mode (where it waits). The group sends one read of the line, no load is
// answered RETRY, an RFO among them ends as a counted drop, and the reclaim and
// D2P counters rise as the mode table gives for one demand.
typedef enum int {
  FILE_FREE,
  FILE_LAST_FREE,
  FILE_LAST_PREFETCH,
  FILE_DEMANDS_RECLAIM,
  FILE_DEMANDS_STANDARD
} file_state_e;

task automatic test_window_same_line_three_ports();
  home_lat_mode = 0;
  prefetcher_off();
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  for (int round = 0; round < 50; round++) begin
    paddr_t target;
    paddr_t fillers[$];
    paddr_t prefetch[$];
    file_state_e state;
    int group;
    int first;
    int ids[$];
    int store_id;
    int rfo_id;
    int retried;
    int reads_before_release;
    longint since;
    longint at;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    group = round % 5;
    state = file_state_e'((round / 5) % 5);
    first = (round / 25 + round) % NUM_LD_PORTS;
    apb_write(0, REG_MODE, state == FILE_DEMANDS_STANDARD ? 32'h0 : 32'h3);
    // An entry freed in the last round can stay held for a retried demand for up to 64 cycles
    // (architecture, departures), and a filler would then wait instead of holding it
    tick(64);
    since = cycle;
    case (state)
      FILE_LAST_FREE: hold_demands(MSHR_ENTRIES - 1, fillers);
      FILE_LAST_PREFETCH: begin
        hold_rfos(1, prefetch);
        wait_reads(0, line_key(prefetch[0]), since, 1);
        hold_demands(MSHR_ENTRIES - 1, fillers);
      end
      FILE_DEMANDS_RECLAIM, FILE_DEMANDS_STANDARD: hold_demands(MSHR_ENTRIES, fillers);
      default: ;
    endcase
    tick(40);

    read_decide_counts(start);
    retried = loads_retried;
    target = make_addr(fresh_tag(), 45, 0);
    at = cycle + 4;
    store_id = -1;
    rfo_id = -1;
    case (group)
      0: begin
        what = "three loads";
        for (int p = 0; p < NUM_LD_PORTS; p++) ids.push_back(ld(0, p, target | paddr_t'(8 * p), SIZE_D, 1'b0, at));
      end
      1: begin
        what = $sformatf("a STORE and loads on ports %0d and %0d", first, (first + 1) % NUM_LD_PORTS);
        store_id = st(0, target | 56, rand64(), 8'hff, at);
        for (int k = 0; k < 2; k++)
          ids.push_back(ld(0, (first + k) % NUM_LD_PORTS, target | paddr_t'(8 * k), SIZE_D, 1'b0, at));
      end
      2: begin
        what = $sformatf("a STORE, an RFO and a load on port %0d", first);
        store_id = st(0, target | 56, rand64(), 8'h0f, at);
        rfo_id = rfo(0, target, at);
        ids.push_back(ld(0, first, target | 8, SIZE_D, 1'b0, at));
      end
      3: begin
        what = $sformatf("an RFO and loads on ports %0d and %0d", first, (first + 1) % NUM_LD_PORTS);
        rfo_id = rfo(0, target, at);
        for (int k = 0; k < 2; k++)
          ids.push_back(ld(0, (first + k) % NUM_LD_PORTS, target | paddr_t'(8 * k), SIZE_D, 1'b0, at));
      end
      default: begin
        what = "a STORE and three loads";
        store_id = st(0, target | 56, rand64(), 8'hff, at);
        for (int p = 0; p < NUM_LD_PORTS; p++) ids.push_back(ld(0, p, target | paddr_t'(8 * p), SIZE_D, 1'b0, at));
      end
    endcase
    what = $sformatf("round %0d, %s, %s", round, what, state.name());
    tick(40);
    reads_before_release = reads_since(0, line_key(target), since);
    home_hold_line.delete();
    wait_quiet();
    read_decide_counts(finish);
    delta = counts_since(start, finish);

    foreach (ids[i]) check_done(ids[i], what);
    foreach (ids[i])
      tb_check(ld_log[ids[i]].accept == at, $sformatf("%s: a load was accepted %0d cycles late", what,
                                                      ld_log[ids[i]].accept - at));
    tb_check(loads_retried == retried, $sformatf("%s: %0d loads answered RETRY", what,
                                                 loads_retried - retried));
    if (store_id >= 0) begin
      check_store_done(store_id, what);
      if (group != 4)
        tb_check(st_log[store_id].attempts == 1 && st_log[store_id].accept == at, $sformatf(
                 "%s: the STORE was accepted in %0d after %0d attempts, planned for %0d", what,
                 st_log[store_id].accept, st_log[store_id].attempts, at));
    end
    if (rfo_id >= 0) begin
      check_store_done(rfo_id, what);
      tb_check(st_log[rfo_id].accept == at, $sformatf("%s: the RFO was accepted %0d cycles late",
                                                      what, st_log[rfo_id].accept - at));
    end
    check_one_read(target, since, what);
    foreach (fillers[i]) check_one_read(fillers[i], since, what);
    foreach (prefetch[i]) check_one_read(prefetch[i], since, what);
    tb_check(reads_before_release == (state == FILE_DEMANDS_STANDARD ? 0 : 1), $sformatf(
             "%s: %0d reads of the line while the file was held", what, reads_before_release));
    tb_check(delta.reclaim == (state == FILE_LAST_PREFETCH ? 1 : 0) &&
             delta.d2p == (state == FILE_DEMANDS_RECLAIM ? 1 : 0) &&
             delta.untracked == (state == FILE_DEMANDS_RECLAIM ? 1 : 0) &&
             delta.pf_drop == (rfo_id >= 0 ? 1 : 0) && delta.rq_retry == 0, $sformatf(
             "%s: %s", what, show_counts(delta)));
  end
  apb_write(0, REG_MODE, 32'h3);
endtask

// ---------------------------------------------------------------------------
// The retry queue's last places taken by the first ports of a cycle
// ---------------------------------------------------------------------------

// Every entry holds a demand and the retry queue holds all but one or two of its
// entries, in the standard and the Homeless mode, where a demand with no entry
// waits and sends nothing. Two or three demands to new lines then miss in one
// cycle on ports 0 to 2, or one a cycle. As many as there are places wait in the
// queue, and the others find it full, are answered RETRY and send nothing. In
// consecutive cycles the first ones take the places. After the file drains the
// waiting demands are served, and the others, sent again, are too.
task automatic test_window_rq_room();
  home_lat_mode = 0;
  prefetcher_off();
  for (int round = 0; round < 24; round++) begin
    paddr_t fillers[$];
    paddr_t waiting[$];
    paddr_t probes[$];
    int probe_ids[$];
    int places;
    int count;
    int gap;
    int mode;
    int refused;
    int expect_refused;
    int retried;
    longint since;
    longint at;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    places = 1 + round % 2;
    count = 2 + (round / 2) % 2;
    gap = (round / 4) % 3;
    mode = (round / 12) % 2;
    expect_refused = count > places ? count - places : 0;
    what = $sformatf("%0d demands %0d cycles apart with %0d places left, mode %0d", count, gap,
                     places, mode);
    apb_write(0, REG_MODE, 32'(mode));
    since = cycle;
    retried = loads_retried;
    hold_demands(MSHR_ENTRIES, fillers);
    tick(30);
    for (int i = 0; i < RQ_ENTRIES - places; i++) begin
      waiting.push_back(make_addr(fresh_tag(), i % 32, 0));
      void'(ld(0, i % NUM_LD_PORTS, waiting[i]));
    end
    tick(RQ_ENTRIES / NUM_LD_PORTS + 30);
    tb_check(loads_retried == retried, $sformatf("%s: %0d loads answered RETRY while the queue filled",
                                                 what, loads_retried - retried));
    foreach (waiting[i])
      tb_check(reads_since(0, line_key(waiting[i]), since) == 0, $sformatf(
               "%s: waiting demand %0d sent a read", what, i));

    read_decide_counts(start);
    ld_reissue_retry = 1'b0;
    at = cycle + 4;
    for (int k = 0; k < count; k++) begin
      probes.push_back(make_addr(fresh_tag(), 48 + k, 0));
      probe_ids.push_back(ld(0, k, probes[k] | paddr_t'(8 * k), SIZE_D, 1'b0, at + k * gap));
    end
    tick(30);
    refused = 0;
    foreach (probe_ids[k]) begin
      tb_check(ld_log.exists(probe_ids[k]) ? ld_log[probe_ids[k]].accept == at + k * gap : 1'b1,
               $sformatf("%s: demand %0d was accepted late", what, k));
      if (ld_log.exists(probe_ids[k]) && ld_log[probe_ids[k]].status == STATUS_RETRY) begin
        refused++;
        tb_check(gap == 0 || k >= places, $sformatf(
                 "%s: demand %0d was answered RETRY while the queue had a place", what, k));
      end
    end
    tb_check(refused == expect_refused, $sformatf("%s: %0d demands answered RETRY, expected %0d",
                                                  what, refused, expect_refused));
    foreach (probes[k])
      tb_check(reads_since(0, line_key(probes[k]), since) == 0, $sformatf(
               "%s: demand %0d sent a read with the file full", what, k));

    home_hold_line.delete();
    wait_quiet();
    ld_reissue_retry = 1'b1;
    read_decide_counts(finish);
    delta = counts_since(start, finish);
    tb_check(delta.rq_retry == expect_refused, $sformatf("%s: CNT_RQ_RETRY rose by %0d, expected %0d",
                                                         what, delta.rq_retry, expect_refused));
    foreach (probe_ids[k]) begin
      if (!ld_log.exists(probe_ids[k]) || ld_log[probe_ids[k]].status == STATUS_RETRY) begin
        tb_check(reads_since(0, line_key(probes[k]), since) == 0, $sformatf(
                 "%s: demand %0d answered RETRY sent a read", what, k));
        probe_ids[k] = ld(0, k, probes[k] | paddr_t'(8 * k));
      end
    end
    wait_quiet();
    foreach (probe_ids[k]) check_done(probe_ids[k], what);
    foreach (probes[k]) check_one_read(probes[k], since, what);
    foreach (waiting[i]) check_one_read(waiting[i], since, what);
    foreach (fillers[i]) check_one_read(fillers[i], since, what);
  end
  apb_write(0, REG_MODE, 32'h3);
endtask

// ---------------------------------------------------------------------------
// The watermark crossed by the second of two prefetch-class misses
// ---------------------------------------------------------------------------

// With b entries held by demands and WATERMARK at b + 1, two RFOs to new lines
// come in one cycle (store ports 0 and 1) or one and two cycles apart. The first
// may allocate and the second may not, so the second is dropped (standard), sent
// as READ_L2 (Homeless) or sent untracked (reclaim). With WATERMARK at b + 2 both
// allocate. The RFOs' Data are held, so their entries stay busy.
task automatic test_window_watermark_second_miss();
  int modes[3] = '{0, 1, 3};
  home_lat_mode = 0;
  prefetcher_off();
  for (int round = 0; round < 36; round++) begin
    paddr_t fillers[$];
    paddr_t lines[2];
    int ids[2];
    int busy;
    int room;
    int gap;
    int mode;
    longint since;
    longint at;
    req_rec_t reads[$];
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    gap = round % 3;
    room = 1 + (round / 3) % 2;
    busy = 3 * ((round / 6) % 2);
    mode = modes[round / 12];
    what = $sformatf("mode %0d, %0d demand entries, WATERMARK %0d, RFOs %0d cycles apart", mode, busy,
                     busy + room, gap);
    apb_write(0, REG_MODE, 32'(mode));
    apb_write(0, REG_WATERMARK, 32'(busy + room));
    since = cycle;
    if (busy > 0) hold_demands(busy, fillers);
    tick(30);

    read_decide_counts(start);
    at = cycle + 4;
    for (int k = 0; k < 2; k++) begin
      lines[k] = make_addr(fresh_tag(), 52 + k, 0);
      home_hold_line[line_key(lines[k])] = 1'b1;
      ids[k] = rfo(0, lines[k], at + k * gap);
    end
    tick(30);
    read_decide_counts(finish);
    delta = counts_since(start, finish);

    for (int k = 0; k < 2; k++) begin
      check_store_done(ids[k], what);
      tb_check(st_log[ids[k]].accept == at + k * gap, $sformatf(
               "%s: RFO %0d was accepted %0d cycles late", what, k, st_log[ids[k]].accept - at - k * gap));
    end
    tb_check(gap > 0 || st_log[ids[1]].port == 1, $sformatf("%s: the second RFO came on port %0d",
                                                            what, st_log[ids[1]].port));
    reads_of(0, line_key(lines[0]), since, reads);
    tb_check(reads.size() == 1 && reads[0].op == REQ_READ_UNIQUE, $sformatf(
             "%s: the first RFO sent %0d reads", what, reads.size()));
    reads_of(0, line_key(lines[1]), since, reads);
    if (room == 2 || mode == 3)
      tb_check(reads.size() == 1 && reads[0].op == REQ_READ_UNIQUE, $sformatf(
               "%s: the second RFO sent %0d reads%s, expected one READ_UNIQUE", what, reads.size(),
               reads.size() > 0 ? $sformatf(", the first %s", reads[0].op.name()) : ""));
    else if (mode == 1)
      tb_check(reads.size() == 1 && reads[0].op == REQ_READ_L2, $sformatf(
               "%s: the second RFO sent %0d reads%s, expected one READ_L2", what, reads.size(),
               reads.size() > 0 ? $sformatf(", the first %s", reads[0].op.name()) : ""));
    else
      tb_check(reads.size() == 0, $sformatf("%s: the second RFO sent %0d reads, expected none", what,
                                            reads.size()));
    tb_check(delta.reclaim == 0 && delta.d2p == 0 &&
             delta.pf_drop == ((mode == 0 && room == 1) ? 1 : 0) &&
             delta.l2_only == ((mode == 1 && room == 1) ? 1 : 0) &&
             delta.untracked == ((mode == 3 && room == 1) ? 1 : 0), $sformatf(
             "%s: %s", what, show_counts(delta)));

    home_hold_line.delete();
    wait_quiet();
    foreach (fillers[i]) check_one_read(fillers[i], since, what);
  end
  apb_write(0, REG_MODE, 32'h3);
  apb_write(0, REG_WATERMARK, 32'((MSHR_ENTRIES * 7) / 10));
endtask

// ---------------------------------------------------------------------------
// Reclaims that lose their last victim in the decision cycle
// ---------------------------------------------------------------------------

// One prefetch entry is left and its Data are let go (beat setup), or two are
// left unsent, with the header credits spent, and one credit is given (issue
// setup). The demands come at a swept offset from the first beat or from the
// header of the first prefetch, so that in one round the last victim drops out
// in the decision cycle. The demand then goes on as the mode table gives: it
// reclaims another entry or waits in the retry queue with one untracked read,
// and a STORE is never answered RETRY for it. In the beat setup such a read
// leaves as soon as one of a demand that found only demand entries. The
// demands are a lone load or STORE, or loads of one line on two ports with or
// without a STORE of that line, which must follow their leader.
typedef enum int {
  LOST_BEAT,
  LOST_ISSUE
} lost_setup_e;

typedef enum int {
  GROUP_LOAD,
  GROUP_STORE,
  GROUP_TWO_LOADS,
  GROUP_TWO_LOADS_STORE
} lost_group_e;

// Cycles from acceptance to the untracked read of a demand that finds only
// demand entries, in the reclaim mode
task automatic untracked_read_latency(output int latency);
  paddr_t fillers[$];
  paddr_t line;
  longint since;
  int id;
  since = cycle;
  hold_demands(MSHR_ENTRIES, fillers);
  tick(40);
  line = make_addr(fresh_tag(), 46, 0);
  id = ld(0, 0, line);
  tick(40);
  home_hold_line.delete();
  wait_quiet();
  latency = int'(first_request(0, line, since) - ld_log[id].accept);
  figure("untracked_read_latency", real'(latency), "cycles from acceptance");
endtask

task automatic lost_victim_rounds(lost_setup_e setups[$], lost_group_e groups[$], string figure_name);
  int baseline;
  int on_event[lost_setup_e];
  home_credits = 16;
  home_credit_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  untracked_read_latency(baseline);
  foreach (setups[i]) on_event[setups[i]] = 0;

  foreach (setups[s]) begin
    foreach (groups[g]) begin
      for (int gap = -6; gap <= 2; gap++) begin
        paddr_t prefetch[$];
        paddr_t fillers[$];
        paddr_t target;
        lost_setup_e setup;
        lost_group_e group;
        int ids[$];
        int store_id;
        int port;
        int offset;
        int first;
        int first_reads;
        int second_reads;
        longint since;
        longint mark;
        longint event_at;
        decide_counts_t start;
        decide_counts_t finish;
        decide_counts_t delta;
        string what;
        setup = setups[s];
        group = groups[g];
        port = (gap + 6) % NUM_LD_PORTS;
        home_credits = setup == LOST_ISSUE ? MSHR_ENTRIES - 2 : 16;
        home_credit_hold = setup == LOST_ISSUE;
        restart();
        prefetcher_off();
        home_lat_mode = 0;
        apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
        since = cycle;
        if (setup == LOST_BEAT) begin
          hold_rfos(1, prefetch);
          wait_reads(0, line_key(prefetch[0]), since, 1);
          hold_demands(MSHR_ENTRIES - 1, fillers);
          tick(40);
        end else begin
          hold_demands(MSHR_ENTRIES - 2, fillers);
          tick(40);
          hold_rfos(2, prefetch);
          tick(20);
          tb_check(reads_since(0, line_key(prefetch[0]), since) == 0, $sformatf(
                   "%s setup: a prefetch header left without a credit", setup.name()));
        end

        read_decide_counts(start);
        target = make_addr(fresh_tag(), 47, 0);
        home_hold_line[line_key(target)] = 1'b1;
        mark = cycle + 10;
        store_id = -1;
        case (group)
          GROUP_LOAD: ids.push_back(ld(0, port, target | paddr_t'(8 * port), SIZE_D, 1'b0, mark + gap));
          GROUP_STORE: store_id = st(0, target | 56, rand64(), 8'hff, mark + gap);
          default: begin
            for (int k = 0; k < 2; k++)
              ids.push_back(ld(0, k, target | paddr_t'(8 * k), SIZE_D, 1'b0, mark + gap));
            if (group == GROUP_TWO_LOADS_STORE) store_id = st(0, target | 56, rand64(), 8'hff, mark + gap);
          end
        endcase
        while (cycle < mark) tick();
        if (setup == LOST_BEAT) home_hold_line.delete(line_key(prefetch[0]));
        else u_home.credits_init[0] = 1;
        tick(30);
        if (setup == LOST_ISSUE) begin
          home_credit_hold = 1'b0;
          u_home.credits_init[0] = 16;
        end
        home_hold_line.delete();
        wait_quiet();
        read_decide_counts(finish);
        delta = counts_since(start, finish);

        // Where the decision fell against the beat or the first header. In the
        // issue setup either prefetch may send first, and the other one waits.
        event_at = -1;
        first = 0;
        if (setup == LOST_BEAT) begin
          foreach (ack_log[i])
            if (ack_log[i].line == line_key(prefetch[0]) && ack_log[i].beat0 >= since) event_at = ack_log[i].beat0;
        end else begin
          event_at = read_after(0, line_key(prefetch[0]), since);
          if (read_after(0, line_key(prefetch[1]), since) >= 0 &&
              (event_at < 0 || read_after(0, line_key(prefetch[1]), since) < event_at)) begin
            first = 1;
            event_at = read_after(0, line_key(prefetch[1]), since);
          end
        end
        tb_check(event_at >= 0, $sformatf("%s setup: no %s for the prefetch", setup.name(),
                                          setup == LOST_BEAT ? "beat" : "header"));
        offset = int'((mark + gap + 3) - event_at);
        if (offset == 0) on_event[setup]++;
        what = $sformatf("%s, %s, S3 %0d cycles after the %s", setup.name(), group.name(), offset,
                         setup == LOST_BEAT ? "first beat" : "first prefetch header");
        $display("%s: %s", what, show_counts(delta));

        foreach (ids[i]) begin
          check_done(ids[i], what);
          tb_check(ld_log[ids[i]].accept == mark + gap, $sformatf("%s: a load was accepted %0d cycles late",
                                                                 what, ld_log[ids[i]].accept - mark - gap));
        end
        if (store_id >= 0) begin
          check_store_done(store_id, what);
          tb_check(st_log[store_id].attempts == 1 && st_log[store_id].accept == mark + gap, $sformatf(
                   "%s: the STORE was accepted in %0d after %0d attempts, planned for %0d", what,
                   st_log[store_id].accept, st_log[store_id].attempts, mark + gap));
        end
        check_one_read(target, since, what);
        foreach (fillers[i]) check_one_read(fillers[i], since, what);
        first_reads = reads_since(0, line_key(prefetch[first]), since);
        tb_check(first_reads == 1, $sformatf("%s: the first prefetch line was read %0d times", what,
                                             first_reads));

        // Beat setup: the prefetch can be reclaimed until its beat, and a beat
        // before the decision may also free the entry before it.
        if (setup == LOST_BEAT && offset < 0)
          tb_check(delta.reclaim == 1 && delta.d2p == 0, $sformatf("%s: %s", what, show_counts(delta)));
        else if (setup == LOST_BEAT && offset == 0)
          tb_check(delta.reclaim == 0 && delta.d2p == 1, $sformatf(
                   "%s: %s, expected the beat to keep the entry and one untracked read", what,
                   show_counts(delta)));
        else if (setup == LOST_BEAT)
          tb_check(delta.reclaim == 0 && delta.d2p <= 1, $sformatf("%s: %s", what, show_counts(delta)));

        // Issue setup: while the first prefetch waits for its credit the other
        // one is reclaimed and never sent, also in the cycle before the first
        // header is valid on the request channel. From that cycle on the first
        // counts as sent, the other waits and the first is reclaimed.
        if (setup == LOST_ISSUE) begin
          second_reads = reads_since(0, line_key(prefetch[1 - first]), since);
          if (offset < 0)
            tb_check(delta.reclaim == 1 && delta.d2p == 0 && second_reads == 0 && delta.pf_drop == 1,
                     $sformatf("%s: %s, the other prefetch line read %0d times, expected it reclaimed unsent",
                               what, show_counts(delta), second_reads));
          else
            tb_check(delta.reclaim == 1 && delta.d2p == 0 && second_reads == 1, $sformatf(
                     "%s: %s, the other prefetch line read %0d times", what, show_counts(delta),
                     second_reads));
        end

        // A pass decided again after a replay sends its read at least three
        // cycles later, so one cycle of slack is allowed
        if (setup == LOST_BEAT && delta.d2p == 1 && ids.size() > 0)
          tb_check(first_request(0, target, since) - ld_log[ids[0]].accept <= baseline + 1, $sformatf(
                   "%s: the untracked read left %0d cycles after acceptance, %0d with only demand entries",
                   what, first_request(0, target, since) - ld_log[ids[0]].accept, baseline));
      end
    end
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
  foreach (on_event[setup])
    tb_check(on_event[setup] >= groups.size(), $sformatf(
             "%s setup: the decision fell on the event in %0d rounds of %0d groups", setup.name(),
             on_event[setup], groups.size()));
  figure(figure_name, real'(baseline), "cycles from acceptance to an untracked read");
endtask

// ---------------------------------------------------------------------------
// A reclaim of the read that the issue picks in the decision cycle
// ---------------------------------------------------------------------------

// The issue setup of window_reclaim_victim_lost in each of the four modes, with
// a lone load or a lone STORE, alone or with a load of another new line in the
// same cycle on a higher port or one cycle later. Two RFOs wait without a credit, and one credit is given at
// a swept offset from the demand's S3, so that in one round the demand is
// decided in the cycle in which the other RFO's read is picked for the place
// its predecessor leaves. Expected outcomes follow the mode table and the rule
// for the next read header (Miss modes at the link):
//
// - modes 0 to 2: no reclaim, both RFOs send their read once, and the demands
//   wait in the retry queue (one READ_L2 each in mode 2);
// - mode 3, S3 before the first header's cycle: the other RFO's entry is
//   reclaimed and never sent. A second demand decided in the header's own cycle
//   finds the first RFO sent and reclaims it, and one decided earlier, or in
//   the same cycle, finds nothing reclaimable and sends one untracked read;
// - mode 3, S3 in or after the first header's cycle: the first RFO is
//   reclaimed and its read goes on untracked, and a second demand finds the
//   other RFO waiting and sends one untracked read.
//
// Every demand's line is read once with the opcode of its access, besides its
// READ_L2 in mode 2. A STORE must be taken at its first pass in mode 3 only,
// since in the other modes it comes back from the retry queue.
task automatic test_window_reclaim_issue_pick();
  int on_event[4];
  foreach (on_event[m]) on_event[m] = 0;
  for (int mode = 0; mode < 4; mode++) begin
    for (int variant = 0; variant < 6; variant++) begin
      for (int gap = -5; gap <= 1; gap++) begin
        paddr_t prefetch[$];
        paddr_t fillers[$];
        paddr_t target;
        paddr_t second;
        bit is_store;
        bit has_second;
        int second_gap;
        int load_id;
        int second_id;
        int store_id;
        int first;
        int offset;
        int other_reads;
        int first_reads;
        longint since;
        longint mark;
        longint event_at;
        decide_counts_t start;
        decide_counts_t finish;
        decide_counts_t delta;
        decide_counts_t want;
        string what;
        is_store = variant % 2;
        has_second = variant >= 2;
        second_gap = variant >= 4 ? 0 : 1;
        home_credits = MSHR_ENTRIES - 2;
        home_credit_hold = 1'b1;
        restart();
        prefetcher_off();
        home_lat_mode = 0;
        apb_write(0, REG_MODE, 32'(mode));
        apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
        since = cycle;
        hold_demands(MSHR_ENTRIES - 2, fillers);
        tick(40);
        hold_rfos(2, prefetch);
        tick(20);
        tb_check(reads_since(0, line_key(prefetch[0]), since) == 0 &&
                 reads_since(0, line_key(prefetch[1]), since) == 0,
                 $sformatf("mode %0d: an RFO header left without a credit", mode));

        read_decide_counts(start);
        target = make_addr(fresh_tag(), 47, 0);
        second = make_addr(fresh_tag(), 45, 0);
        home_hold_line[line_key(target)] = 1'b1;
        home_hold_line[line_key(second)] = 1'b1;
        mark = cycle + 10;
        load_id = -1;
        second_id = -1;
        store_id = -1;
        if (is_store) store_id = st(0, target | 56, rand64(), 8'hff, mark + gap);
        else load_id = ld(0, 1, target | 8, SIZE_D, 1'b0, mark + gap);
        if (has_second) second_id = ld(0, 2, second | 16, SIZE_D, 1'b0, mark + gap + second_gap);
        while (cycle < mark) tick();
        u_home.credits_init[0] = 1;
        tick(30);
        home_credit_hold = 1'b0;
        u_home.credits_init[0] = 16;
        home_hold_line.delete();
        wait_quiet();
        read_decide_counts(finish);
        delta = counts_since(start, finish);

        // Either RFO may send first, and the other one waits
        first = 0;
        event_at = read_after(0, line_key(prefetch[0]), since);
        if (read_after(0, line_key(prefetch[1]), since) >= 0 &&
            (event_at < 0 || read_after(0, line_key(prefetch[1]), since) < event_at)) begin
          first = 1;
          event_at = read_after(0, line_key(prefetch[1]), since);
        end
        tb_check(event_at >= 0, $sformatf("mode %0d: no header for either RFO", mode));
        offset = int'((mark + gap + 3) - event_at);
        if (offset == -1) on_event[mode]++;
        what = $sformatf("mode %0d, %s%s, S3 %0d cycles after the first RFO header", mode,
                         is_store ? "STORE" : "load", !has_second ? "" : second_gap == 0 ?
                         " and a load in the same cycle" : " and a load a cycle later",
                         offset);
        $display("%s: %s", what, show_counts(delta));

        if (is_store) begin
          check_store_done(store_id, what);
          if (mode == 3)
            tb_check(st_log[store_id].attempts == 1, $sformatf("%s: the STORE took %0d attempts", what,
                                                               st_log[store_id].attempts));
        end else check_done(load_id, what);
        if (has_second) check_done(second_id, what);
        foreach (fillers[i]) check_one_read(fillers[i], since, what);

        // Each demand's line: one read of its access's opcode, and its READ_L2
        // in the Homeless-D2P mode
        tb_check(saw_request(0, line_key(target), is_store ? REQ_READ_UNIQUE : REQ_READ_SHARED, since) &&
                 !saw_request(0, line_key(target), is_store ? REQ_READ_SHARED : REQ_READ_UNIQUE, since),
                 $sformatf("%s: the demand's line was not read with %s alone", what,
                           is_store ? "READ_UNIQUE" : "READ_SHARED"));
        tb_check(reads_since(0, line_key(target), since) == (mode == 2 ? 2 : 1), $sformatf(
                 "%s: the demand's line has %0d requests", what, reads_since(0, line_key(target), since)));
        if (has_second)
          tb_check(saw_request(0, line_key(second), REQ_READ_SHARED, since) &&
                   reads_since(0, line_key(second), since) == (mode == 2 ? 2 : 1), $sformatf(
                   "%s: the second demand's line has %0d requests", what,
                   reads_since(0, line_key(second), since)));

        first_reads = reads_since(0, line_key(prefetch[first]), since);
        other_reads = reads_since(0, line_key(prefetch[1 - first]), since);
        tb_check(first_reads == 1, $sformatf("%s: the first RFO line was read %0d times", what, first_reads));

        want = '{default: 0};
        if (mode != 3) begin
          tb_check(other_reads == 1, $sformatf("%s: the other RFO line was read %0d times", what, other_reads));
          tb_check(delta.reclaim == 0 && delta.pf_drop == 0 && delta.d2p == (mode == 2 ? 1 + has_second : 0),
                   $sformatf("%s: %s", what, show_counts(delta)));
        end else begin
          if (offset < 0) begin
            want.reclaim = 1 + (has_second && second_gap == 1 && offset == -1);
            want.pf_drop = 1;
            want.d2p = has_second && (second_gap == 0 || offset < -1);
          end else begin
            want.reclaim = 1;
            want.d2p = has_second;
          end
          tb_check(other_reads == (offset < 0 ? 0 : 1), $sformatf(
                   "%s: the other RFO line was read %0d times", what, other_reads));
          tb_check(delta.reclaim == want.reclaim && delta.pf_drop == want.pf_drop && delta.d2p == want.d2p,
                   $sformatf("%s: %s, expected %0d reclaims, %0d prefetch drops, %0d D2P", what,
                             show_counts(delta), want.reclaim, want.pf_drop, want.d2p));
        end
      end
    end
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
  apb_write(0, REG_MODE, 32'(MODE_RECLAIM));
  foreach (on_event[m])
    tb_check(on_event[m] >= 6, $sformatf("mode %0d: the decision fell in the cycle before the first header in %0d rounds of 6",
                                         m, on_event[m]));
endtask

// The same setup in the reclaim mode, but the first RFO's read is taken back out
// of the issue register by a CBO.CLEAN of its line, and a load of a new line is
// swept across that cycle. A demand decided while the first read waits as the
// next header reclaims the other RFO, and one decided after the withdrawal
// reclaims the first RFO, whose read was never sent (entries are taken in
// order after a reset). Either way exactly one RFO line is read once, after
// the CmoAck if it is the CBO's line, the load's line is read once, and the
// CBO sends its CLEAN_SHARED once.
task automatic test_window_reclaim_withdrawn_pick();
  int first_dropped;
  int other_dropped;
  bit order_broken;
  first_dropped = 0;
  other_dropped = 0;
  order_broken = 1'b0;
  amo_model_on();
  for (int gap = -8; gap <= 6; gap++) begin
    paddr_t prefetch[$];
    paddr_t fillers[$];
    paddr_t target;
    int load_id;
    int cbo_id;
    int first_reads;
    int other_reads;
    longint since;
    longint mark;
    longint cmo_at;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    what = $sformatf("load planned %0d cycles after the CBO", gap);
    home_credits = MSHR_ENTRIES - 2;
    home_credit_hold = 1'b1;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_MODE, 32'(MODE_RECLAIM));
    apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
    since = cycle;
    hold_demands(MSHR_ENTRIES - 2, fillers);
    tick(40);
    hold_rfos(2, prefetch);
    tick(20);

    read_decide_counts(start);
    target = make_addr(fresh_tag(), 47, 0);
    home_hold_line[line_key(target)] = 1'b1;
    mark = cycle + 10;
    cbo_id = cbo(0, ST_OP_CBO_CLEAN, prefetch[0], mark);
    load_id = ld(0, 1, target | 8, SIZE_D, 1'b0, mark + gap);
    tick(40);
    home_credit_hold = 1'b0;
    u_home.credits_init[0] = 16;
    home_hold_line.delete();
    wait_quiet();
    read_decide_counts(finish);
    delta = counts_since(start, finish);
    $display("%s: %s", what, show_counts(delta));

    check_done(load_id, what);
    check_store_done(cbo_id, what);
    foreach (fillers[i]) check_one_read(fillers[i], since, what);
    tb_check(saw_request(0, line_key(target), REQ_READ_SHARED, since) &&
             reads_since(0, line_key(target), since) == 1, $sformatf(
             "%s: the load's line has %0d requests", what, reads_since(0, line_key(target), since)));
    tb_check(count_line_requests(line_key(prefetch[0]), REQ_CLEAN_SHARED, since) == 1, $sformatf(
             "%s: the CBO sent %0d CLEAN_SHARED", what,
             count_line_requests(line_key(prefetch[0]), REQ_CLEAN_SHARED, since)));
    cmo_at = request_at(line_key(prefetch[0]), REQ_CLEAN_SHARED, since);

    first_reads = reads_since(0, line_key(prefetch[0]), since);
    other_reads = reads_since(0, line_key(prefetch[1]), since);
    tb_check(first_reads + other_reads == 1 && first_reads <= 1, $sformatf(
             "%s: the RFO lines were read %0d and %0d times, expected one of them once", what,
             first_reads, other_reads));
    if (first_reads == 1)
      tb_check(read_after(0, line_key(prefetch[0]), since) > cmo_at, $sformatf(
               "%s: the CBO's line was read at %0d, before its CLEAN_SHARED at %0d", what,
               read_after(0, line_key(prefetch[0]), since), cmo_at));
    tb_check(delta.reclaim == 1 && delta.pf_drop == 1 && delta.d2p == 0, $sformatf("%s: %s", what,
                                                                                  show_counts(delta)));
    if (first_reads == 0) first_dropped++;
    if (other_reads == 0) begin
      other_dropped++;
      if (first_dropped > 0) order_broken = 1'b1;
    end
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
  tb_check(first_dropped > 0 && other_dropped > 0 && !order_broken, $sformatf(
           "the other RFO was dropped in %0d rounds and the CBO's RFO in %0d, %s", other_dropped,
           first_dropped, order_broken ? "not in one run" : "in one run"));
endtask

// Count and first cycle of one line's requests of one opcode
function automatic int count_line_requests(longint line, req_op_e op, longint since);
  int count;
  count = 0;
  foreach (req_log[i])
    if (req_log[i].cache == 0 && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since)
      count++;
  return count;
endfunction

function automatic longint request_at(longint line, req_op_e op, longint since);
  foreach (req_log[i])
    if (req_log[i].cache == 0 && longint'(req_log[i].line) == line && req_log[i].op == op &&
        req_log[i].at >= since)
      return req_log[i].at;
  return -1;
endfunction

// ---------------------------------------------------------------------------
// A STORE that waits in the retry queue
// ---------------------------------------------------------------------------

// In every mode a STORE that finds every entry held by demands waits in the
// retry queue as the pending store miss (with one untracked read in the
// reclaim mode, one READ_L2 in the Homeless-D2P mode).
// Its answer is DONE after its fill, and no RETRY may come later than t+5
// (Stores). The demands' Data are let go at a swept time, so the fills of
// every entry meet the STORE's retried pass, on a word of each bank in turn.
task automatic test_store_waits_in_retry_queue();
  int late;
  late = 0;
  for (int mode = 0; mode < 4; mode++) begin
    for (int round = 0; round < 16; round++) begin
      paddr_t fillers[$];
      paddr_t target;
      int store_id;
      longint since;
      string what;
      what = $sformatf("mode %0d, Data let go %0d cycles after the STORE, word %0d", mode, round,
                       round % 8);
      home_credits = 16;
      home_credit_hold = 1'b0;
      restart();
      prefetcher_off();
      home_lat_mode = 0;
      apb_write(0, REG_MODE, 32'(mode));
      since = cycle;
      hold_demands(MSHR_ENTRIES, fillers);
      tick(40);
      target = make_addr(fresh_tag(), 47, 0);
      store_id = st(0, target | paddr_t'(8 * (round % 8)), rand64(), 8'hff, cycle + 2);
      tick(2 + round);
      home_hold_line.delete();
      wait_quiet();
      check_store_done(store_id, what);
      foreach (fillers[i]) check_one_read(fillers[i], since, what);
      tb_check(saw_request(0, line_key(target), REQ_READ_UNIQUE, since), $sformatf(
               "%s: the STORE's line was not read with READ_UNIQUE", what));
      if (store_late_retries.exists(store_id)) begin
        late++;
        tb_check(1'b0, $sformatf("%s: the STORE was answered RETRY %0d times later than t+5", what,
                                 store_late_retries[store_id]));
      end
    end
  end
  $display("STOREs answered RETRY later than t+5 in %0d of 64 rounds", late);
endtask

task automatic test_reclaim_beat_single_victim();
  lost_victim_rounds('{LOST_BEAT}, '{GROUP_LOAD, GROUP_STORE}, "single_victim_untracked_read_latency");
endtask

task automatic test_window_reclaim_victim_lost();
  lost_victim_rounds('{LOST_BEAT, LOST_ISSUE}, '{GROUP_TWO_LOADS, GROUP_TWO_LOADS_STORE},
                     "victim_lost_untracked_read_latency");
endtask

// ---------------------------------------------------------------------------
// A reclaim of a sent prefetch against the untracked ID limit
// ---------------------------------------------------------------------------

// One entry holds a sent RFO and the others demands, and 31 RFOs above the
// watermark hold untracked reads, one below the limit. A demand to a new line
// reclaims the RFO's entry, whose read joins the untracked ones and makes 32.
// An RFO to a new line decided in the same cycle (after the demand, on a higher
// miss port) or later must then be dropped and counted. One decided a cycle or
// two before the demand still finds room and sends its untracked read.
task automatic test_window_reclaim_at_untracked_limit();
  for (int round = 0; round < 10; round++) begin
    paddr_t prefetch[$];
    paddr_t fillers[$];
    paddr_t untracked[$];
    paddr_t demand;
    paddr_t probe;
    longint since;
    longint at;
    int gap;
    int port;
    int id;
    int probe_id;
    int sent;
    bit room;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    gap = round % 5 - 2;
    port = round % NUM_LD_PORTS;
    room = gap < 0;
    what = $sformatf("RFO decided %0d cycles after the reclaiming demand on port %0d", gap, port);
    home_credits = 16;
    home_credit_hold = 1'b0;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
    since = cycle;
    hold_rfos(1, prefetch);
    wait_reads(0, line_key(prefetch[0]), since, 1);
    hold_demands(MSHR_ENTRIES - 1, fillers);
    tick(40);
    apb_write(0, REG_WATERMARK, 32'h0);
    at = cycle + 3;
    for (int i = 0; i < UNTRACKED_LIMIT - 1; i++) begin
      untracked.push_back(make_addr(fresh_tag(), i % 64, 0));
      home_hold_line[line_key(untracked[i])] = 1'b1;
      void'(rfo(0, untracked[i], at + 2 * i));
    end
    tick(2 * UNTRACKED_LIMIT + 30);
    sent = 0;
    foreach (untracked[i]) sent += reads_since(0, line_key(untracked[i]), since);
    tb_check(sent == UNTRACKED_LIMIT - 1, $sformatf("%s: %0d of %0d RFOs sent their read", what, sent,
                                                    UNTRACKED_LIMIT - 1));

    read_decide_counts(start);
    demand = make_addr(fresh_tag(), 48, 0);
    probe = make_addr(fresh_tag(), 49, 0);
    home_hold_line[line_key(demand)] = 1'b1;
    home_hold_line[line_key(probe)] = 1'b1;
    at = cycle + 6;
    id = ld(0, port, demand | paddr_t'(8 * port), SIZE_D, 1'b0, at);
    probe_id = rfo(0, probe, at + gap);
    tick(30);
    read_decide_counts(finish);
    delta = counts_since(start, finish);

    tb_check(ld_log.exists(id) ? 1'b0 : 1'b1, $sformatf("%s: the demand was answered before its Data", what));
    check_store_done(probe_id, what);
    tb_check(st_log[probe_id].accept == at + gap, $sformatf("%s: the RFO was accepted %0d cycles late",
                                                            what, st_log[probe_id].accept - at - gap));
    tb_check(reads_since(0, line_key(probe), since) == (room ? 1 : 0), $sformatf(
             "%s: the RFO sent %0d reads with the untracked count at %0d", what,
             reads_since(0, line_key(probe), since), room ? UNTRACKED_LIMIT - 1 : UNTRACKED_LIMIT));
    tb_check(delta.reclaim == 1 && delta.d2p == 0 && delta.untracked == (room ? 1 : 0) &&
             delta.pf_drop == (room ? 0 : 1), $sformatf("%s: %s", what, show_counts(delta)));
    home_hold_line.delete();
    wait_quiet();
    check_done(id, what);
    check_one_read(demand, since, what);
    check_one_read(prefetch[0], since, what);
    foreach (untracked[i]) check_one_read(untracked[i], since, what);
  end
  apb_write(0, REG_WATERMARK, 32'((MSHR_ENTRIES * 7) / 10));
endtask

// ---------------------------------------------------------------------------
// A demand on a line whose one-shot read waits unsent
// ---------------------------------------------------------------------------

// With the header credits spent, a load of line L that finds only demand entries
// places a one-shot read for L (untracked in the reclaim mode, READ_L2 in the
// Homeless-D2P mode), in every other round behind the one-shot reads of loads of
// two other lines. Or, with free entries and WATERMARK at 0, an RFO of L places
// one, alone or behind those of two other RFOs. A second load of L comes zero to
// three cycles later. Each line is read once in the reclaim mode, and in the
// Homeless-D2P mode once with READ_SHARED after at most one READ_L2. The home
// node checks that no two reads of a line are outstanding.
task automatic test_window_oneshot_waiting_demand();
  for (int round = 0; round < 32; round++) begin
    paddr_t fillers[$];
    paddr_t target;
    bit free_entries;
    bit behind;
    int gap;
    int mode;
    int ids[$];
    int shared_reads;
    int unique_reads;
    int l2_reads;
    longint since;
    longint at;
    req_rec_t reads[$];
    string what;
    gap = round % 4;
    behind = (round / 4) % 2;
    free_entries = (round / 8) % 2;
    mode = (round / 16) ? 2 : 3;
    what = $sformatf("mode %0d, %s, second load %0d cycles later%s", mode, free_entries ?
                     "free entries, RFO" : "only demand entries, load", gap, behind ?
                     ", behind two other one-shot reads" : "");
    home_credits = free_entries ? 0 : MSHR_ENTRIES;
    home_credit_hold = 1'b1;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_MODE, 32'(mode));
    since = cycle;
    if (free_entries) apb_write(0, REG_WATERMARK, 32'h0);
    else begin
      hold_demands(MSHR_ENTRIES, fillers);
      tick(40);
    end

    target = make_addr(fresh_tag(), 50, 0);
    at = cycle + 4;
    if (free_entries) begin
      for (int k = 0; k < 2 && behind; k++) void'(rfo(0, make_addr(fresh_tag(), 51 + k, 0), at - 2 + k));
      void'(rfo(0, target, at));
    end else begin
      for (int k = 0; k < 2 && behind; k++)
        ids.push_back(ld(0, 2, make_addr(fresh_tag(), 51 + k, 0), SIZE_D, 1'b0, at - 2 + k));
      ids.push_back(ld(0, 0, target, SIZE_D, 1'b0, at));
    end
    ids.push_back(ld(0, 1, target | 8, SIZE_D, 1'b0, at + gap));
    tick(30);
    reads_of(0, line_key(target), since, reads);
    tb_check(reads.size() == 0, $sformatf("%s: %0d reads left without a credit", what, reads.size()));
    home_credit_hold = 1'b0;
    u_home.credits_init[0] = 16;
    tick(10);
    home_hold_line.delete();
    wait_quiet();

    foreach (ids[i]) check_done(ids[i], what);
    foreach (fillers[i]) check_one_read(fillers[i], since, what);
    reads_of(0, line_key(target), since, reads);
    shared_reads = 0;
    unique_reads = 0;
    l2_reads = 0;
    foreach (reads[i]) begin
      if (reads[i].op == REQ_READ_SHARED) shared_reads++;
      if (reads[i].op == REQ_READ_UNIQUE) unique_reads++;
      if (reads[i].op == REQ_READ_L2) l2_reads++;
    end
    if (mode == 3)
      tb_check(reads.size() == 1, $sformatf("%s: %0d reads of the line", what, reads.size()));
    else
      tb_check(shared_reads == 1 && unique_reads == 0 && l2_reads <= 1, $sformatf(
               "%s: %0d READ_SHARED, %0d READ_UNIQUE and %0d READ_L2 for the line", what,
               shared_reads, unique_reads, l2_reads));
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
  apb_write(0, REG_MODE, 32'h3);
  apb_write(0, REG_WATERMARK, 32'((MSHR_ENTRIES * 7) / 10));
endtask

// ---------------------------------------------------------------------------
// The retry queue's last place after a reclaim on a lower port
// ---------------------------------------------------------------------------

// One entry holds a sent RFO, the others demands, and the retry queue has one
// place left (filled in the standard mode, where its demands send nothing). In
// the reclaim mode a demand to a new line reclaims the RFO's entry, and a second
// demand on a higher port finds no entry and no victim: a load of a new line, or
// a load of a dirty line whose write-back waits for its WbAck. The reclaim takes
// no place, so the second demand must wait in the queue and not be answered
// RETRY. It is decided in the same cycle as the reclaim or one cycle later.
task automatic test_window_rq_room_reclaim();
  for (int round = 0; round < 8; round++) begin
    paddr_t prefetch[$];
    paddr_t fillers[$];
    paddr_t demand;
    paddr_t second;
    bit written_back;
    bit on_buffer;
    int gap;
    int id;
    int second_id;
    int retried;
    longint since;
    longint at;
    decide_counts_t start;
    decide_counts_t finish;
    decide_counts_t delta;
    string what;
    gap = round % 2;
    on_buffer = (round / 2) % 2;
    what = $sformatf("second demand %0d cycles after the reclaim, %s", gap, on_buffer ?
                     "its line in the write-back buffer" : "a new line");
    home_credits = 16;
    home_credit_hold = 1'b0;
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
    since = cycle;
    second = make_addr(fresh_tag(), 52, 0);
    if (on_buffer) begin
      warm(0, second | 8, 1'b1);
      wait_quiet();
      home_hold_wback = 1'b1;
      evict_by_loads(0, second, since, written_back);
      tb_check(written_back, $sformatf("%s: the dirty line was never written back", what));
      wait_core_idle();
    end

    hold_rfos(1, prefetch);
    wait_reads(0, line_key(prefetch[0]), since, 1);
    hold_demands(MSHR_ENTRIES - 1, fillers);
    tick(40);
    apb_write(0, REG_MODE, 32'h0);
    retried = loads_retried;
    for (int i = 0; i < RQ_ENTRIES - 1; i++) fillers.push_back(make_addr(fresh_tag(), 16 + i % 32, 0));
    for (int i = MSHR_ENTRIES - 1; i < fillers.size(); i++) void'(ld(0, i % NUM_LD_PORTS, fillers[i]));
    tick(RQ_ENTRIES / NUM_LD_PORTS + 30);
    tb_check(loads_retried == retried, $sformatf("%s: %0d loads answered RETRY while the queue filled",
                                                 what, loads_retried - retried));
    apb_write(0, REG_MODE, 32'h3);

    read_decide_counts(start);
    demand = make_addr(fresh_tag(), 53, 0);
    home_hold_line[line_key(demand)] = 1'b1;
    ld_reissue_retry = 1'b0;
    at = cycle + 4;
    id = ld(0, 0, demand, SIZE_D, 1'b0, at);
    second_id = ld(0, 1, second | 8, SIZE_D, 1'b0, at + gap);
    tick(30);
    tb_check(!ld_log.exists(second_id) || ld_log[second_id].status != STATUS_RETRY, $sformatf(
             "%s: the second demand was answered RETRY with a place left in the queue", what));
    home_hold_wback = 1'b0;
    home_hold_line.delete();
    wait_quiet();
    ld_reissue_retry = 1'b1;
    if (ld_log.exists(second_id) && ld_log[second_id].status == STATUS_RETRY) begin
      second_id = ld(0, 1, second | 8);
      wait_quiet();
    end
    read_decide_counts(finish);
    delta = counts_since(start, finish);
    check_done(id, what);
    check_done(second_id, what);
    tb_check(delta.reclaim == 1 && delta.rq_retry == 0 && delta.d2p == (on_buffer ? 0 : 1), $sformatf(
             "%s: %s", what, show_counts(delta)));
    check_one_read(demand, since, what);
    foreach (fillers[i]) check_one_read(fillers[i], since, what);
    tb_check(reads_since(0, line_key(second), at) == 1, $sformatf(
             "%s: the second demand's line was read %0d times", what,
             reads_since(0, line_key(second), at)));
  end
  apb_write(0, REG_MODE, 32'h3);
endtask

// Dispatch
`MDL_TEST("reclaim_lanes_on_prefetches", test_reclaim_lanes_on_prefetches())
`MDL_TEST("window_reclaim_victim_beat", test_window_reclaim_victim_beat())
`MDL_TEST("window_merge_then_reclaim", test_window_merge_then_reclaim())
`MDL_TEST("window_same_line_three_ports", test_window_same_line_three_ports())
`MDL_TEST("window_rq_room", test_window_rq_room())
`MDL_TEST("window_watermark_second_miss", test_window_watermark_second_miss())
`MDL_TEST("reclaim_beat_single_victim", test_reclaim_beat_single_victim())
`MDL_TEST("window_reclaim_victim_lost", test_window_reclaim_victim_lost())
`MDL_TEST("window_reclaim_issue_pick", test_window_reclaim_issue_pick())
`MDL_TEST("window_reclaim_withdrawn_pick", test_window_reclaim_withdrawn_pick())
`MDL_TEST("store_waits_in_retry_queue", test_store_waits_in_retry_queue())
`MDL_TEST("window_reclaim_at_untracked_limit", test_window_reclaim_at_untracked_limit())
`MDL_TEST("window_oneshot_waiting_demand", test_window_oneshot_waiting_demand())
`MDL_TEST("window_rq_room_reclaim", test_window_rq_room_reclaim())

`include "plan_tests.svh"
