// Miss decisions whose take is lost to a tag write or a first beat

// The cancelled demand's set, and the first set of the held lines. Held lines
// stay clear of the set, so that the tag write cancels only the demand.
localparam int PLAN_SET = 44;
localparam int HELD_SET = 8;
localparam int WAITING_SET = 48;

// Demand loads or RFOs to new lines of consecutive sets, their Data held
task automatic hold_set_demands(int count, int first_set, output paddr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_addr(fresh_tag(), first_set + i, 0));
    home_hold_line[line_key(lines[i])] = 1'b1;
    void'(ld(0, i % NUM_LD_PORTS, lines[i] | paddr_t'(8 * (i % WORDS_PER_LINE))));
  end
endtask

task automatic hold_set_rfos(int count, int first_set, output paddr_t lines[$]);
  lines.delete();
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_addr(fresh_tag(), first_set + i, 0));
    home_hold_line[line_key(lines[i])] = 1'b1;
    void'(rfo(0, lines[i]));
  end
endtask

// Loads of new lines that wait in the retry queue and send nothing, placed in
// the standard mode with every entry held
task automatic fill_retry_queue(int count, output paddr_t lines[$]);
  int retried;
  lines.delete();
  retried = loads_retried;
  apb_write(0, REG_MODE, 32'h0);
  for (int i = 0; i < count; i++) begin
    lines.push_back(make_addr(fresh_tag(), WAITING_SET + i % 16, 0));
    void'(ld(0, i % NUM_LD_PORTS, lines[i]));
  end
  tick(count / NUM_LD_PORTS + 30);
  tb_check(loads_retried == retried, $sformatf("%0d loads answered RETRY while the retry queue filled",
                                               loads_retried - retried));
  apb_write(0, REG_MODE, 32'h3);
endtask

// A line of the cancelled demand's set, held in E, whose SnpUnique is the tag
// write
task automatic warm_blocker(output paddr_t blocker);
  blocker = make_addr(fresh_tag(), PLAN_SET, 0);
  warm(0, blocker | 8);
  wait_quiet();
endtask

// Cycle in which a load or RFO was decided, seen at the ports: from its RETRY
// answer, or from its read header and the header latency of an undisturbed
// decision on its port
function automatic longint retry_decision(int id);
  return ld_log[id].resp - 2;
endfunction

function automatic longint header_decision(paddr_t line, longint since, int latency);
  longint header;
  header = read_after(0, line_key(line), since);
  if (header < 0) return -1;
  return header - latency + 3;
endfunction

// ---------------------------------------------------------------------------
// A port behind a plan that fails
// ---------------------------------------------------------------------------

// Reclaim mode, no free entry. Demand A (a load of a new line in PLAN_SET, port
// 0) has one victim to reclaim: a sent RFO (entry 0) among demands, the one of
// two unsent RFOs that does not wait as the next header, or entry 0 of a file
// of sent RFOs. Loads of the victims' lines follow A by 0 to 3 cycles on ports
// 1 and 2. A's take is lost to a SnpUnique of another line of its set, whose
// tag write is swept across A's S2 to S5, or to the victim's first beat, swept
// the same way. Whatever A does, the followers merge into the victim or wait
// for its read, or adopt it once A has reclaimed, so every line is read exactly
// once. A reclaims or sends one untracked read, and in the file of RFOs a
// follower that adopts may reclaim an entry of its own.
typedef enum int {
  FOLLOW_TAG_SENT,
  FOLLOW_TAG_UNSENT,
  FOLLOW_TAG_PREFETCHES,
  FOLLOW_BEAT_SENT
} follow_setup_e;

// Builds the file of one round and returns the victims
task automatic follow_file(follow_setup_e setup, output paddr_t blocker, output paddr_t victims[$],
                           output paddr_t fillers[$], output longint since);
  home_credits = setup == FOLLOW_TAG_UNSENT ? MSHR_ENTRIES - 1 : 16;
  home_credit_hold = setup == FOLLOW_TAG_UNSENT;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  apb_write(0, REG_MODE, 32'h3);
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  warm_blocker(blocker);
  since = cycle;
  if (setup == FOLLOW_TAG_UNSENT) begin
    hold_set_demands(MSHR_ENTRIES - 2, HELD_SET, fillers);
    tick(40);
    hold_set_rfos(2, HELD_SET + MSHR_ENTRIES, victims);
    tick(20);
    foreach (victims[k])
      tb_check(reads_since(0, line_key(victims[k]), since) == 0, $sformatf(
               "unsent setup: RFO %0d sent its header without a credit", k));
  end else if (setup == FOLLOW_TAG_PREFETCHES) begin
    fillers.delete();
    hold_set_rfos(MSHR_ENTRIES, HELD_SET, victims);
    foreach (victims[k]) wait_reads(0, line_key(victims[k]), since, 1);
    tick(10);
  end else begin
    hold_set_rfos(1, HELD_SET + MSHR_ENTRIES, victims);
    wait_reads(0, line_key(victims[0]), since, 1);
    hold_set_demands(MSHR_ENTRIES - 1, HELD_SET, fillers);
    tick(40);
  end
endtask

task automatic test_window_cancelled_plan_follower();
  int reclaim_latency;
  int untracked_latency;
  int replayed[4];
  int kept[4];
  int beat_in_s3[4];
  int beat_in_s4[4];
  int nearest;
  int farthest;

  // Header latencies of an undisturbed A, reclaiming and with only demand entries
  begin
    paddr_t blocker;
    paddr_t victims[$];
    paddr_t fillers[$];
    paddr_t target;
    longint since;
    int id;
    follow_file(FOLLOW_TAG_SENT, blocker, victims, fillers, since);
    target = make_addr(fresh_tag(), PLAN_SET, 0);
    id = ld(0, 0, target, SIZE_D, 1'b0, cycle + 4);
    tick(30);
    home_hold_line.delete();
    wait_quiet();
    reclaim_latency = int'(read_after(0, line_key(target), since) - ld_log[id].accept);
    restart();
    prefetcher_off();
    home_lat_mode = 0;
    untracked_read_latency(untracked_latency);
    figure("plan_follower_reclaim_read_latency", real'(reclaim_latency), "cycles from acceptance");
  end

  nearest = 1 << 20;
  farthest = -(1 << 20);
  for (int setup = 0; setup < 4; setup++) begin
    follow_setup_e kind;
    kind = follow_setup_e'(setup);
    foreach (replayed[g]) begin
      replayed[g] = 0;
      kept[g] = 0;
      beat_in_s3[g] = 0;
      beat_in_s4[g] = 0;
    end
    for (int gap = 0; gap < 4; gap++) begin
      for (int shift = -12; shift <= 4; shift++) begin
        paddr_t blocker;
        paddr_t victims[$];
        paddr_t fillers[$];
        paddr_t target;
        int id;
        int follower_ids[$];
        int latency;
        int offset;
        longint since;
        longint mark;
        longint event_at;
        decide_counts_t start;
        decide_counts_t finish;
        decide_counts_t delta;
        string what;
        follow_file(kind, blocker, victims, fillers, since);
        read_decide_counts(start);
        target = make_addr(fresh_tag(), PLAN_SET, 0);
        home_hold_line[line_key(target)] = 1'b1;
        mark = cycle + 14;
        id = ld(0, 0, target, SIZE_D, 1'b0, mark);
        for (int k = 0; k < (kind == FOLLOW_TAG_UNSENT ? 2 : 1); k++)
          follower_ids.push_back(ld(0, 1 + k, victims[k] | paddr_t'(8 * (1 + k)), SIZE_D, 1'b0,
                                    mark + gap));
        if (kind == FOLLOW_BEAT_SENT) begin
          while (cycle < mark + shift) tick();
          home_hold_line.delete(line_key(victims[0]));
        end else snoop(0, blocker, SNP_UNIQUE, mark + shift);
        tick(40);
        if (kind == FOLLOW_TAG_UNSENT) begin
          home_credit_hold = 1'b0;
          u_home.credits_init[0] = 16;
        end
        home_hold_line.delete();
        wait_quiet();
        read_decide_counts(finish);
        delta = counts_since(start, finish);

        // Where A's S3 fell against the tag write (the blocker's release) or the beat
        event_at = -1;
        if (kind == FOLLOW_BEAT_SENT) begin
          foreach (ack_log[i])
            if (ack_log[i].line == line_key(victims[0]) && ack_log[i].beat0 >= since)
              event_at = ack_log[i].beat0;
        end else event_at = last_release(0, line_key(blocker), since);
        tb_check(event_at >= 0, $sformatf("%s: no %s", kind.name(), kind == FOLLOW_BEAT_SENT ?
                                          "first beat for the victim" : "release of the blocker"));
        offset = int'(mark + 3 - event_at);
        what = $sformatf("%s, followers %0d cycles behind, A's S3 %0d cycles after the %s", kind.name(),
                         gap, offset, kind == FOLLOW_BEAT_SENT ? "victim's first beat" :
                         "blocker's release");
        $display("%s: %s", what, show_counts(delta));
        if (offset < nearest) nearest = offset;
        if (offset > farthest) farthest = offset;

        check_done(id, what);
        foreach (follower_ids[i]) check_done(follower_ids[i], what);
        tb_check(ld_log[id].accept == mark, $sformatf("%s: A was accepted %0d cycles late", what,
                                                     ld_log[id].accept - mark));
        foreach (follower_ids[i])
          tb_check(ld_log[follower_ids[i]].accept == mark + gap, $sformatf(
                   "%s: a follower was accepted %0d cycles late", what,
                   ld_log[follower_ids[i]].accept - mark - gap));
        check_one_read(target, since, what);
        foreach (victims[k]) check_one_read(victims[k], since, what);
        foreach (fillers[k]) check_one_read(fillers[k], since, what);

        // A reclaims or sends one untracked read. An unsent victim that A reclaims
        // is dropped, and its follower then sends the line's one untracked read.
        // A beat before the decision may retire the victim's entry, which A then
        // takes as a free entry.
        case (kind)
          FOLLOW_TAG_SENT:
            tb_check(delta.reclaim + delta.d2p == 1 && delta.untracked == delta.d2p, $sformatf(
                     "%s: %s", what, show_counts(delta)));
          FOLLOW_TAG_UNSENT:
            tb_check(delta.d2p == 1 && delta.untracked == 1 && delta.reclaim <= 1 &&
                     delta.pf_drop == delta.reclaim, $sformatf("%s: %s", what, show_counts(delta)));
          FOLLOW_TAG_PREFETCHES:
            tb_check(delta.reclaim >= 1 && delta.reclaim <= 2 && delta.d2p == 0 && delta.untracked == 0,
                     $sformatf("%s: %s", what, show_counts(delta)));
          default:
            tb_check(delta.reclaim + delta.d2p <= 1 && delta.untracked == delta.d2p, $sformatf(
                     "%s: %s", what, show_counts(delta)));
        endcase

        // A replayed if its read left later than an undisturbed decision's would
        latency = int'(read_after(0, line_key(target), since) - ld_log[id].accept);
        if (kind == FOLLOW_TAG_SENT) begin
          if (latency > (delta.reclaim == 1 ? reclaim_latency : untracked_latency) + 1) replayed[gap]++;
          else kept[gap]++;
        end
        if (kind == FOLLOW_TAG_PREFETCHES) begin
          if (latency > reclaim_latency + 1) replayed[gap]++;
          else kept[gap]++;
        end
        if (kind == FOLLOW_BEAT_SENT && offset == 0) beat_in_s3[gap]++;
        if (kind == FOLLOW_BEAT_SENT && offset == -1) beat_in_s4[gap]++;
      end
    end
    for (int gap = 0; gap < 4; gap++) begin
      if (kind inside {FOLLOW_TAG_SENT, FOLLOW_TAG_PREFETCHES})
        $display("%s, followers %0d cycles behind: A replayed in %0d rounds, kept its pass in %0d",
                 kind.name(), gap, replayed[gap], kept[gap]);
      if (kind == FOLLOW_BEAT_SENT)
        $display("%s, followers %0d cycles behind: beat in A's S3 in %0d rounds, in its S4 in %0d",
                 kind.name(), gap, beat_in_s3[gap], beat_in_s4[gap]);
      if (kind inside {FOLLOW_TAG_SENT, FOLLOW_TAG_PREFETCHES})
        tb_check(replayed[gap] > 0 && kept[gap] > 0, $sformatf(
                 "%s, followers %0d cycles behind: A replayed in %0d rounds and kept its pass in %0d",
                 kind.name(), gap, replayed[gap], kept[gap]));
      if (kind == FOLLOW_BEAT_SENT)
        tb_check(beat_in_s3[gap] > 0 && beat_in_s4[gap] > 0, $sformatf(
                 "%s, followers %0d cycles behind: the beat fell in A's S3 in %0d rounds and in its S4 in %0d",
                 kind.name(), gap, beat_in_s3[gap], beat_in_s4[gap]));
    end
  end
  home_credits = 16;
  home_credit_hold = 1'b0;
  figure("plan_follower_sweep_first", real'(nearest), "cycles from the event to A's S3");
  figure("plan_follower_sweep_last", real'(farthest), "cycles from the event to A's S3");
  tb_check(nearest <= -3 && farthest >= 2, $sformatf(
           "the sweep ran from %0d to %0d cycles, not from A's S6 back to its S1", nearest, farthest));
endtask

// ---------------------------------------------------------------------------
// Allocation of three reclaiming demands across a victim's first beat
// ---------------------------------------------------------------------------

// Every entry holds a sent RFO whose Data the home node holds (entry k holds RFO
// k). Then the first RFO's Data alone are let go, or every RFO's Data in entry
// order, one line per two cycles on the response channel. Three demands to new
// lines come in one cycle at a swept offset from the release, so that the lowest
// reclaimable entry takes its first beat in the demands' S3, in their S4 or in
// neither. While three entries or more are unanswered in the decision cycle,
// every demand must reclaim or take a freed entry, and none may fall to an
// untracked read. Each must allocate within 2 cycles of its tag result.
//
// The fill passes write the banks, and a demand that loses its bank replays
// before its tag result, which the ports do not show. So each round is run
// twice from the same state: first with three loads that hit in the demands'
// sets, then with the demands. The latency is checked in the rounds whose hits
// were all answered in t+5, since the demands' first pass then kept its bank.
typedef enum int {
  BEAT_FIRST_ONLY,
  BEAT_STREAM
} beat_release_e;

// The file of prefetch_file, with a line of each demand set brought in first
task automatic beat_file(output paddr_t rfo_lines[$], output paddr_t probes[$], output longint since);
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  probes.delete();
  for (int p = 0; p < NUM_LD_PORTS; p++) begin
    probes.push_back(make_addr(fresh_tag(), PLAN_SET + p, 0));
    warm(0, probes[p] | paddr_t'(8 * p));
  end
  wait_quiet();
  rfo_lines.delete();
  for (int k = 0; k < MSHR_ENTRIES; k++) rfo_lines.push_back(make_addr(fresh_tag(), HELD_SET + k, 0));
  since = cycle;
  for (int k = 0; k < MSHR_ENTRIES; k++) begin
    home_hold_line[line_key(rfo_lines[k])] = 1'b1;
    void'(rfo(0, rfo_lines[k], since + 2 + k));
  end
  for (int k = 0; k < MSHR_ENTRIES; k++) wait_reads(0, line_key(rfo_lines[k]), since, 1);
  tick(10);
  for (int k = 0; k < MSHR_ENTRIES; k++)
    tb_check(saw_request(0, line_key(rfo_lines[k]), REQ_READ_UNIQUE, since), $sformatf(
             "RFO %0d of the file sent no READ_UNIQUE", k));
endtask

task automatic test_reclaim_alloc_beat_sweep();
  int free_latency[NUM_LD_PORTS];
  int worst;
  int on_beat[2];
  int before_beat[2];
  int timed;
  restart();
  prefetcher_off();
  home_lat_mode = 0;

  // Free-entry header latencies of three misses in one cycle, in order
  begin
    paddr_t lines[NUM_LD_PORTS];
    int ids[NUM_LD_PORTS];
    int order[$];
    longint at;
    at = cycle + 3;
    for (int p = 0; p < NUM_LD_PORTS; p++) begin
      lines[p] = make_addr(fresh_tag(), PLAN_SET + p, 0);
      ids[p] = ld(0, p, lines[p] | paddr_t'(8 * p), SIZE_D, 1'b0, at);
    end
    wait_quiet();
    for (int p = 0; p < NUM_LD_PORTS; p++)
      order.push_back(int'(first_request(0, lines[p], at) - ld_log[ids[p]].accept));
    order.sort();
    foreach (order[i]) free_latency[i] = order[i];
    figure("free_entry_read_latency_three", real'(free_latency[NUM_LD_PORTS-1]),
           "cycles from acceptance to the last of three headers");
  end

  worst = 0;
  timed = 0;
  on_beat = '{0, 0};
  before_beat = '{0, 0};
  for (int setup = 0; setup < 2; setup++) begin
    beat_release_e release_kind;
    release_kind = beat_release_e'(setup);
    for (int shift = -6; shift <= 14; shift++) begin
      paddr_t rfo_lines[$];
      paddr_t demands[NUM_LD_PORTS];
      int ids[NUM_LD_PORTS];
      int order[$];
      paddr_t probes[$];
      int victim;
      int offset;
      int unanswered;
      bit clear;
      longint since;
      longint mark;
      longint decided;
      longint beats[$];
      decide_counts_t start;
      decide_counts_t finish;
      decide_counts_t delta;
      string what;
      // The hits first, in the same cycles
      beat_file(rfo_lines, probes, since);
      read_decide_counts(start);
      mark = cycle + 12;
      for (int p = 0; p < NUM_LD_PORTS; p++)
        ids[p] = ld(0, p, probes[p] | paddr_t'(8 * p), SIZE_D, 1'b0, mark + shift);
      while (cycle < mark) tick();
      if (release_kind == BEAT_FIRST_ONLY) home_hold_line.delete(line_key(rfo_lines[0]));
      else foreach (rfo_lines[k]) home_hold_line.delete(line_key(rfo_lines[k]));
      tick(60);
      home_hold_line.delete();
      wait_quiet();
      clear = 1'b1;
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        check_done(ids[p], $sformatf("%s, hits %0d cycles after the release", release_kind.name(), shift));
        if (ld_log[ids[p]].accept != mark + shift || ld_log[ids[p]].resp - ld_log[ids[p]].accept != 5)
          clear = 1'b0;
      end

      beat_file(rfo_lines, probes, since);
      read_decide_counts(start);
      mark = cycle + 12;
      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        demands[p] = make_addr(fresh_tag(), PLAN_SET + p, 0);
        home_hold_line[line_key(demands[p])] = 1'b1;
        ids[p] = ld(0, p, demands[p] | paddr_t'(8 * p), SIZE_D, 1'b0, mark + shift);
      end
      while (cycle < mark) tick();
      if (release_kind == BEAT_FIRST_ONLY) home_hold_line.delete(line_key(rfo_lines[0]));
      else foreach (rfo_lines[k]) home_hold_line.delete(line_key(rfo_lines[k]));
      tick(60);
      home_hold_line.delete();
      wait_quiet();
      read_decide_counts(finish);
      delta = counts_since(start, finish);

      // The lowest entry whose first beat was not taken by the decision cycle,
      // and where its beat fell
      decided = mark + shift + 3;
      foreach (rfo_lines[k]) begin
        longint beat;
        beat = -1;
        foreach (ack_log[i])
          if (ack_log[i].line == line_key(rfo_lines[k]) && ack_log[i].beat0 >= since) beat = ack_log[i].beat0;
        beats.push_back(beat);
      end
      victim = 0;
      while (victim < beats.size() && beats[victim] >= 0 && beats[victim] <= decided) victim++;
      offset = victim < beats.size() && beats[victim] >= 0 ? int'(beats[victim] - decided) : 1 << 20;
      what = $sformatf("%s, demands %0d cycles after the release, S3 %0d cycles after the first beat, entry %0d the lowest unanswered%s%s",
                       release_kind.name(), shift, beats[0] >= 0 ? int'(decided - beats[0]) : 1 << 20,
                       victim, offset == 1 ? " with its beat in S4" : "",
                       clear ? "" : ", hits of these cycles lost their banks");
      $display("%s: %s", what, show_counts(delta));

      for (int p = 0; p < NUM_LD_PORTS; p++) begin
        check_done(ids[p], what);
        tb_check(ld_log[ids[p]].accept == mark + shift, $sformatf("%s: demand %0d was accepted %0d cycles late",
                                                                  what, p, ld_log[ids[p]].accept - mark - shift));
        check_one_read(demands[p], since, what);
      end
      foreach (rfo_lines[k]) check_one_read(rfo_lines[k], since, what);
      // With fewer unanswered entries than demands, as at 8 entries late in the
      // stream, the rest may find none reclaimable
      unanswered = 0;
      foreach (beats[k]) if (beats[k] < 0 || beats[k] > decided) unanswered++;
      if (unanswered >= NUM_LD_PORTS)
        tb_check(delta.d2p == 0 && delta.untracked == 0 && delta.reclaim <= NUM_LD_PORTS, $sformatf(
                 "%s: %s with %0d entries unanswered, expected every demand to reclaim or take a free entry",
                 what, show_counts(delta), unanswered));
      else
        tb_check(delta.reclaim <= unanswered && delta.reclaim + delta.d2p <= NUM_LD_PORTS &&
                 delta.untracked == delta.d2p, $sformatf("%s: %s with %0d entries unanswered", what,
                                                         show_counts(delta), unanswered));

      if (!clear) continue;
      timed++;
      if (victim > 0 && beats[victim-1] == decided) on_beat[setup]++;
      if (offset == 1) before_beat[setup]++;
      for (int p = 0; p < NUM_LD_PORTS; p++)
        order.push_back(int'(first_request(0, demands[p], since) - ld_log[ids[p]].accept));
      order.sort();
      foreach (order[i]) begin
        int latency;
        latency = FREE_ENTRY_ALLOC + order[i] - free_latency[i];
        if (latency > worst) worst = latency;
        tb_check(latency <= ALLOC_LIMIT, $sformatf(
                 "%s: header %0d of the three left %0d cycles after acceptance, an allocation %0d cycles after the tag result",
                 what, i, order[i], latency));
      end
    end
  end
  figure("demand_alloc_latency_beat_sweep", real'(worst), "cycles from the tag result");
  figure("beat_sweep_timed_rounds", real'(timed), "rounds of 42 whose hits kept their banks");
  for (int setup = 0; setup < 2; setup++) begin
    beat_release_e release_kind;
    release_kind = beat_release_e'(setup);
    tb_check(on_beat[setup] > 0 && before_beat[setup] > 0, $sformatf(
             "%s: the lowest reclaimable entry took its first beat in the demands' S3 in %0d timed rounds and in their S4 in %0d",
             release_kind.name(), on_beat[setup], before_beat[setup]));
  end
endtask

// ---------------------------------------------------------------------------
// Decision rules after a cancelled demand
// ---------------------------------------------------------------------------

// Reclaim mode. A, a load of a new line in PLAN_SET on port 0, and B, a load of
// a new line of another set on port 1, 0 to 3 cycles later, meet one last
// resource: the only reclaimable prefetch entry with the retry queue full
// (PLAN_RECLAIM), or the last place of the retry queue with every entry held by
// a demand (PLAN_RQ_SLOT). A SnpUnique of another line of A's set is swept
// across A's decision, so that in some rounds A is cancelled and decided again
// after B. The rules of the ports are those of the decision cycle: the demand
// decided first takes the resource (the lower port in one cycle, where the
// specification leaves the order free), and the other finds it taken and is
// answered RETRY, sending nothing. A cancelled pass takes nothing.
typedef enum int {
  PLAN_RECLAIM,
  PLAN_RQ_SLOT
} plan_rule_e;

task automatic rule_file(plan_rule_e rule, output paddr_t blocker, output paddr_t held[$],
                         output longint since);
  paddr_t lines[$];
  home_credits = 16;
  home_credit_hold = 1'b0;
  restart();
  prefetcher_off();
  home_lat_mode = 0;
  apb_write(0, REG_MODE, 32'h3);
  apb_write(0, REG_WATERMARK, 32'(MSHR_ENTRIES));
  warm_blocker(blocker);
  since = cycle;
  held.delete();
  if (rule == PLAN_RECLAIM) begin
    hold_set_rfos(1, HELD_SET + MSHR_ENTRIES, lines);
    wait_reads(0, line_key(lines[0]), since, 1);
    foreach (lines[i]) held.push_back(lines[i]);
    hold_set_demands(MSHR_ENTRIES - 1, HELD_SET, lines);
  end else hold_set_demands(MSHR_ENTRIES, HELD_SET, lines);
  foreach (lines[i]) held.push_back(lines[i]);
  tick(40);
  fill_retry_queue(rule == PLAN_RECLAIM ? RQ_ENTRIES : RQ_ENTRIES - 1, lines);
  foreach (lines[i]) held.push_back(lines[i]);
endtask

// Header latency of one undisturbed demand of a rule's file on a port
task automatic rule_latency(plan_rule_e rule, int port, output int latency);
  paddr_t blocker;
  paddr_t held[$];
  paddr_t target;
  longint since;
  int id;
  rule_file(rule, blocker, held, since);
  target = make_addr(fresh_tag(), PLAN_SET + port, 0);
  home_hold_line[line_key(target)] = 1'b1;
  id = ld(0, port, target | paddr_t'(8 * port), SIZE_D, 1'b0, cycle + 4);
  tick(30);
  home_hold_line.delete();
  wait_quiet();
  check_done(id, $sformatf("%s calibration on port %0d", rule.name(), port));
  latency = int'(read_after(0, line_key(target), since) - ld_log[id].accept);
endtask

task automatic cancelled_rule_rounds(plan_rule_e rule);
  int latency[2];
  int lost_by_a[4];
  int lost_by_b[4];
  for (int p = 0; p < 2; p++) rule_latency(rule, p, latency[p]);
  figure($sformatf("%s_read_latency", rule == PLAN_RECLAIM ? "cancelled_plan_reclaim" :
                   "cancelled_plan_rq_slot"), real'(latency[0]), "cycles from acceptance on port 0");
  foreach (lost_by_a[g]) begin
    lost_by_a[g] = 0;
    lost_by_b[g] = 0;
  end

  for (int gap = 0; gap < 4; gap++) begin
    for (int shift = -12; shift <= 4; shift++) begin
      paddr_t blocker;
      paddr_t held[$];
      paddr_t lines[2];
      int ids[2];
      int refused[$];
      int taker;
      int loser;
      int offset;
      longint since;
      longint mark;
      longint released;
      longint taken_at;
      longint lost_at;
      decide_counts_t start;
      decide_counts_t finish;
      decide_counts_t delta;
      string what;
      rule_file(rule, blocker, held, since);
      read_decide_counts(start);
      ld_reissue_retry = 1'b0;
      mark = cycle + 14;
      for (int p = 0; p < 2; p++) begin
        lines[p] = make_addr(fresh_tag(), PLAN_SET + p, 0);
        home_hold_line[line_key(lines[p])] = 1'b1;
        ids[p] = ld(0, p, lines[p] | paddr_t'(8 * p), SIZE_D, 1'b0, mark + p * gap);
      end
      snoop(0, blocker, SNP_UNIQUE, mark + shift);
      tick(40);
      read_decide_counts(finish);
      delta = counts_since(start, finish);
      released = last_release(0, line_key(blocker), since);
      tb_check(released >= 0, $sformatf("%s: no release of the blocker", rule.name()));
      offset = int'(mark + 3 - released);
      what = $sformatf("%s, B %0d cycles behind A, A's S3 %0d cycles after the blocker's release",
                       rule.name(), gap, offset);
      $display("%s: %s", what, show_counts(delta));

      for (int p = 0; p < 2; p++) begin
        tb_check(ld_log.exists(ids[p]) ? ld_log[ids[p]].accept == mark + p * gap : 1'b1, $sformatf(
                 "%s: load %s was accepted late", what, p ? "B" : "A"));
        if (ld_log.exists(ids[p]) && ld_log[ids[p]].status == STATUS_RETRY) refused.push_back(p);
      end
      tb_check(refused.size() == 1 && delta.rq_retry == 1, $sformatf(
               "%s: %0d of A and B answered RETRY, %s", what, refused.size(), show_counts(delta)));
      if (rule == PLAN_RECLAIM)
        tb_check(delta.reclaim == 1 && delta.d2p == 0, $sformatf("%s: %s", what, show_counts(delta)));
      else
        tb_check(delta.reclaim == 0 && delta.d2p == 1 && delta.untracked == 1, $sformatf(
                 "%s: %s", what, show_counts(delta)));

      // The one that took the resource must have been decided no later than the
      // one refused, with a cycle of slack on the header latency
      if (refused.size() == 1) begin
        loser = refused[0];
        taker = 1 - loser;
        lost_at = retry_decision(ids[loser]);
        taken_at = header_decision(lines[taker], since, latency[taker]);
        tb_check(reads_since(0, line_key(lines[loser]), since) == 0, $sformatf(
                 "%s: %s was answered RETRY and sent a read", what, loser ? "B" : "A"));
        tb_check(taken_at >= 0 && taken_at <= lost_at + 1, $sformatf(
                 "%s: %s took the %s in cycle %0d, after %s was refused it in %0d", what,
                 taker ? "B" : "A", rule == PLAN_RECLAIM ? "victim" : "retry-queue place", taken_at,
                 loser ? "B" : "A", lost_at));
        if (loser == 0) lost_by_a[gap]++;
        else lost_by_b[gap]++;
      end

      home_hold_line.delete();
      ld_reissue_retry = 1'b1;
      foreach (refused[i]) ids[refused[i]] = ld(0, refused[i], lines[refused[i]] | paddr_t'(8 * refused[i]));
      wait_quiet();
      for (int p = 0; p < 2; p++) begin
        check_done(ids[p], what);
        check_one_read(lines[p], since, what);
      end
      foreach (held[i]) check_one_read(held[i], since, what);
    end
  end
  apb_write(0, REG_MODE, 32'h3);
  for (int gap = 0; gap < 4; gap++)
    $display("%s, B %0d cycles behind: A refused in %0d rounds, B in %0d", rule.name(), gap,
             lost_by_a[gap], lost_by_b[gap]);
  // A loses the resource only when it was cancelled and decided after B
  for (int gap = 1; gap < 4; gap++)
    tb_check(lost_by_a[gap] > 0 && lost_by_b[gap] > 0, $sformatf(
             "%s, B %0d cycles behind: A was refused in %0d rounds and B in %0d", rule.name(), gap,
             lost_by_a[gap], lost_by_b[gap]));
endtask

task automatic test_window_cancelled_plan_reclaim();
  cancelled_rule_rounds(PLAN_RECLAIM);
endtask

task automatic test_window_cancelled_plan_rq_slot();
  cancelled_rule_rounds(PLAN_RQ_SLOT);
endtask

// Standard and Homeless modes. b entries hold demands and WATERMARK is b + 1.
// RFO P1 of a new line in PLAN_SET and RFO P2 of a new line of another set come
// 0 to 3 cycles apart, and a SnpUnique of another line of P1's set is swept
// across P1's decision. P1 cancelled by the tag write sends nothing and is not
// counted, so it leaves its place under the watermark to P2. Exactly one RFO
// allocates (one READ_UNIQUE), and the other is dropped and counted (standard)
// or sends one READ_L2 (Homeless), unless it was the cancelled P1.
task automatic test_window_cancelled_plan_watermark();
  int modes[2] = '{0, 1};
  int cancelled[2][4];
  int busy;
  busy = 3;
  foreach (cancelled[m, g]) cancelled[m][g] = 0;
  for (int m = 0; m < 2; m++) begin
    for (int gap = 0; gap < 4; gap++) begin
      for (int shift = -12; shift <= 4; shift++) begin
        paddr_t blocker;
        paddr_t fillers[$];
        paddr_t lines[2];
        int ids[2];
        int allocated[$];
        int refused[$];
        int offset;
        int mode;
        longint since;
        longint mark;
        longint released;
        req_rec_t reads[$];
        decide_counts_t start;
        decide_counts_t finish;
        decide_counts_t delta;
        string what;
        mode = modes[m];
        home_credits = 16;
        home_credit_hold = 1'b0;
        restart();
        prefetcher_off();
        home_lat_mode = 0;
        apb_write(0, REG_MODE, 32'(mode));
        warm_blocker(blocker);
        apb_write(0, REG_WATERMARK, 32'(busy + 1));
        since = cycle;
        hold_set_demands(busy, HELD_SET, fillers);
        tick(30);

        read_decide_counts(start);
        mark = cycle + 14;
        for (int k = 0; k < 2; k++) begin
          lines[k] = make_addr(fresh_tag(), PLAN_SET + k, 0);
          home_hold_line[line_key(lines[k])] = 1'b1;
          ids[k] = rfo(0, lines[k], mark + k * gap);
        end
        snoop(0, blocker, SNP_UNIQUE, mark + shift);
        tick(40);
        read_decide_counts(finish);
        delta = counts_since(start, finish);
        released = last_release(0, line_key(blocker), since);
        tb_check(released >= 0, "watermark rule: no release of the blocker");
        offset = int'(mark + 3 - released);
        what = $sformatf("mode %0d, P2 %0d cycles behind P1, P1's S3 %0d cycles after the blocker's release",
                         mode, gap, offset);
        $display("%s: %s", what, show_counts(delta));

        for (int k = 0; k < 2; k++) begin
          check_store_done(ids[k], what);
          tb_check(st_log[ids[k]].accept == mark + k * gap, $sformatf(
                   "%s: RFO %0d was accepted %0d cycles late", what, k + 1,
                   st_log[ids[k]].accept - mark - k * gap));
          reads_of(0, line_key(lines[k]), since, reads);
          tb_check(reads.size() <= 1, $sformatf("%s: RFO %0d sent %0d reads", what, k + 1, reads.size()));
          if (reads.size() == 1 && reads[0].op == REQ_READ_UNIQUE) allocated.push_back(k);
          else if (reads.size() == 1) begin
            tb_check(mode == 1 && reads[0].op == REQ_READ_L2, $sformatf(
                     "%s: RFO %0d sent %s", what, k + 1, reads[0].op.name()));
            refused.push_back(k);
          end
        end
        // Drops are seen only in the counter, and only in the standard mode
        if (mode == 0 && delta.pf_drop == 1 && allocated.size() == 1) refused.push_back(1 - allocated[0]);
        tb_check(allocated.size() == 1, $sformatf(
                 "%s: %0d RFOs allocated below the watermark, expected one, %s", what, allocated.size(),
                 show_counts(delta)));
        tb_check(delta.pf_drop + delta.l2_only == refused.size() && refused.size() <= 1 &&
                 (mode == 0 ? delta.l2_only == 0 : delta.pf_drop == 0) && delta.reclaim == 0 &&
                 delta.untracked == 0, $sformatf("%s: %s", what, show_counts(delta)));
        if (allocated.size() == 1 && refused.size() == 0) begin
          tb_check(allocated[0] == 1, $sformatf("%s: P2 was neither allocated nor refused", what));
          cancelled[m][gap]++;
        end

        home_hold_line.delete();
        wait_quiet();
        foreach (fillers[i]) check_one_read(fillers[i], since, what);
      end
    end
  end
  apb_write(0, REG_MODE, 32'h3);
  apb_write(0, REG_WATERMARK, 32'((MSHR_ENTRIES * 7) / 10));
  for (int m = 0; m < 2; m++)
    for (int gap = 0; gap < 4; gap++)
      $display("mode %0d, P2 %0d cycles behind: P1 cancelled in %0d rounds of 17", modes[m], gap,
               cancelled[m][gap]);
  for (int m = 0; m < 2; m++)
    for (int gap = 0; gap < 4; gap++)
      tb_check(cancelled[m][gap] > 0 && cancelled[m][gap] < 17, $sformatf(
               "mode %0d, P2 %0d cycles behind: P1 was cancelled in %0d rounds of 17", modes[m], gap,
               cancelled[m][gap]));
endtask

// Dispatch
`MDL_TEST("window_cancelled_plan_follower", test_window_cancelled_plan_follower())
`MDL_TEST("reclaim_alloc_beat_sweep", test_reclaim_alloc_beat_sweep())
`MDL_TEST("window_cancelled_plan_reclaim", test_window_cancelled_plan_reclaim())
`MDL_TEST("window_cancelled_plan_rq_slot", test_window_cancelled_plan_rq_slot())
`MDL_TEST("window_cancelled_plan_watermark", test_window_cancelled_plan_watermark())
