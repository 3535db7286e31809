=============================
Meadowlands-L1D design review
=============================

The plan (*Meadowlands-L1D architecture*) was reviewed before design work by
reviewers who had only the requirements and the plan. Each row below is a
fault they showed with a concrete case, the fix the plan took, and the test or
run that covers it. A second review of the plan found six more cases, which
follow in the second table. The prefetcher's distance, training queue and
forced slots were reviewed in the same way, and the third table holds that
result. Test names are those of ``dv/tests.list``, and the
models are those of ``dv/model`` (run by ``make model``). Every test named
below is in the test list. ``delta_stream_busy`` (row 26) and
``prefetch_stream`` (row 9, with its two engine rows) stand in the
known-issues list.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 1
     - A load reads its set's tags in the cycle a fill installs the line,
       misses, finds the entry already retired and sends a second read.
     - Duplicate request, possible second copy
     - Every M-lane tag write replays the lane operations of the set that read
       the tags before it. A tracked fill that finds its line in E or M fails
       an assertion.
     - ``load_meets_install``, ``fill_stream``, the duplicate-request checker
       of every random test, pipeline model
   * - 2
     - The older store of a pair replays on a set conflict while the younger
       one hits and is answered DONE, so another cache can see the younger
       store first.
     - Data corruption (TSO store order)
     - Stores are performed strictly in order. A store that cannot be
       performed makes every younger store RETRY (completed by the retry
       state of the second review's case 1).
     - ``store_order_replay``, store-order check of the ``two_cache_*`` tests
   * - 3
     - A demand reclaims a prefetch entry one cycle after the first beat of its
       response was accepted. Or it reclaims an entry whose read was never
       sent, leaving an ID that waits forever.
     - Data corruption or hang
     - An entry becomes unreclaimable in the cycle its first beat is accepted.
       A reclaimed prefetch that was never sent is dropped.
     - ``reclaim_beat``, ``reclaim_unsent``
   * - 4
     - A store adopts an untracked READ_SHARED that is granted S. Its entry
       holds the CompAck until its own READ_UNIQUE completes, while the home
       node waits for that CompAck before serving the other cache.
     - Deadlock, and a writable line under an S grant
     - Every Data response is acknowledged at the end of its own pass. The
       READ_UNIQUE goes out after that. A pending store merges only into an E
       grant.
     - ``adopt_shared_upgrade``, protocol model (a copy that holds the CompAck
       deadlocks)
   * - 5
     - A miss waits for the WbAck of its line, but a snoop took the line from
       the write-back buffer before the WRITE_BACK was sent, so no WbAck comes.
     - Hang
     - A miss waits for the buffer entry to leave for any reason, and the
       buffer broadcasts every release.
     - ``snoop_wb_buffer``, protocol model
   * - 6
     - A byte store into a word with a double-bit error re-encodes the merged
       word, which then reads as clean with seven bad bytes.
     - Silent data corruption
     - A partial store into an uncorrectable word writes the poison code. A
       full store clears it.
     - ``ecc_double_bit``
   * - 7
     - A tag parity error on a dirty way makes every access to the set replay
       forever, snoops included.
     - Hang reaching the home node and the other cache
     - The way becomes a lost way with good parity, never a victim, answering
       ERROR to accesses within one bit of its tag until software releases it.
     - ``injection_campaign``, ``lost_way`` (tag injection on a dirty line,
       then traffic, a snoop and the release of the way)
   * - 8
     - S4 with correction, alignment and sign extension needs about 2.4 ns, a
       partial-store merge and re-encode 2.7 ns and an AMO 4.3 ns, against
       2.5 ns.
     - Timing cannot close
     - S4 carries only the syndrome, a corrected word is answered a cycle
       late, stores write only over a clean word, and AMO arithmetic has its
       own stage.
     - ``make synth`` at 400 MHz, ``ecc_load_correctable``
       (``ecc_correctable_latency``)
   * - 9
     - With a four-line fill buffer and about nine cycles per line, one line
       per two cycles needs 4.05 lines, so the fill channel cannot reach 90%.
     - Target missed
     - The fill buffer holds eight lines. Over a long stream on three ports
       the target is still missed, because the stream's one data bank is busy
       in every cycle and the ports drift apart until the stride entry loses
       the stream. It stands in the known issues of the README.
     - ``prefetch_stream`` (``fill_channel_busy``, known issue),
       ``fill_stream`` (``response_channel_data_busy``,
       ``fill_buffer_residency``)
   * - 10
     - A read header plus a CompAck per fill fill 90% of a one-message request
       channel, and write-back beats push a store stream past 100%.
     - Target missed
     - A request flit carries a header, a CompAck and a write-back beat side
       by side.
     - ``header_rate`` (``headers_per_cycle_three_loads``), ``fill_stream``
   * - 11
     - A TSO store stream with dirty victims needs four store slots, two fill
       writes and two victim reads, all eight bank slots a cycle.
     - Target missed
     - A full store takes no read slot.
     - ``tso_store_stream`` (``store_stream_hit_rate``), ``dirty_evict``
   * - 12
     - Every entry holds a prefetch and three loads miss in one cycle. With one
       allocation a cycle the third allocates ten cycles after its tag result.
       A reclaimed ID beyond the untracked limit had no slot.
     - Target missed
     - Three misses are decided a cycle and each may reclaim. Reclaimed IDs
       stay in the shared pool and only new untracked requests are limited.
     - ``reclaim_three`` (``reclaim_extra_latency``, against
       ``miss_read_latency``), ``mshr8_reclaim_three``

Second review
=============

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Store A misses, B is answered RETRY, A completes and C, accepted after
       that, hits. C is performed before the core can resend B.
     - Data corruption (TSO store order)
     - A restart bit on the store port. After any RETRY every store is
       answered RETRY until the oldest retried store comes back with restart
       set.
     - ``store_restart``
   * - 2
     - An untracked fill passes its MSHR check and decides to install. A load
       of the line then misses, finds the ID outstanding and adopts it, but
       the fill never looks again, so the load hangs.
     - Hang, or a duplicate request
     - A lane miss on a fill's line replays from the S1 of the fill's pass
       until its CompAck is queued (hazard rule 5 of the microarchitecture).
     - ``adopt_untracked``, ``adopt_untracked_2``,
       ``adopt_in_decision_cycle``, pipeline model
   * - 3
     - A load fill that is not installed gives no release, and an installed
       fill can be snooped before its merged loads are answered, so the core
       retires loads out of TSO order.
     - Data corruption (TSO load order)
     - An uninstalled load fill answers its loads, gives the release, then
       sends its CompAck. Every CompAck waits for the fill's merged loads.
     - ``uninstalled_fill_release``, ``release_after_old_loads``,
       ``miss_before_compack``
   * - 4
     - CBO.CLEAN keeps a writable copy after a WriteBack that the home node
       takes as giving up the line, so two caches can write.
     - Data corruption
     - WRITE_BACK gives up the line. WRITE_CLEAN keeps it, for CBO.CLEAN.
     - ``writeback_ownership``, ``cbo_states`` (CBO.CLEAN of an M line sends
       WRITE_CLEAN and keeps the line), ``random_atomics_*`` (one writable
       copy checked under two-cache traffic)
   * - 5
     - A Data response cannot carry per-word poison, so a poisoned line either
       installs as good data or cannot be installed at all.
     - Silent data corruption, or a line that can never be cleared
     - Data responses carry per-word poison, installed as the poison code. A
       load of such a word is answered ERROR and nothing is refetched.
     - ``poison_response``
   * - 6
     - Prefetches and untracked reads hold so many IDs that demands which
       reclaimed entries cannot send, and the untracked count passes 32.
     - Target missed (demand waits behind prefetch)
     - Prefetch-class and untracked requests stay within ``56 - MSHR_ENTRIES``
       IDs, and untracked and L2-only within 32.
     - ``id_limit``, ``mshr24_id_limit``

Prefetcher review
=================

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - Case
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - All three load ports are busy in every cycle and a trained stream keeps
       the prefetch queue full. Its oldest line is then always past its wait
       bound, so port 0 loses its ready in every cycle. When the untracked ID
       limit is full, each prefetch that takes the slot is dropped as well, so
       port 0 stalls for nothing.
     - Hang of a core port
     - A registered credit allows one forced slot per period of two cycles,
       rotating over the three ports, and none while the watermark or the ID
       limits would drop the prefetch. A line that waits 64 cycles at the queue head
       is dropped and counted in CNT_PF_STALE instead of being forced.
     - ``prefetch_port_wait`` (all three ports load in every cycle under a
       trained stream, and each port's longest wait is printed and checked
       against its bound)

Review of the pipelined miss path
=================================

The miss path was later split over two stages to meet the clock: the searches
moved to S2, the decision stayed in S3, and part of each write moved one cycle
later (see *Meadowlands-L1D microarchitecture*, section Misses). That change
was reviewed in the same way, and the four faults it found are numbered on
from the first review. The review also worked through, and found safe, two
misses to one new line in one cycle or in consecutive cycles, a fill that
retires an entry or an ID, a queued CompAck or an adoption inside the window
between search and decision, the room counts of the retry queue and the
watermark under conservative counting, and the replay after a tag write.

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 13
     - Every entry holds a prefetch. Demand A (line L) reclaims entry 0 in
       cycle c+1. Demand B searched in c+1, before A's write, and decides in
       c+2. If B's line is new, nothing tells it that entry 0 changed, so B
       reclaims entry 0 as well and overwrites A. If B's line is the
       prefetch's line P, B merges into entry 0, which now holds L, and is
       answered with L's word.
     - Data corruption, lost miss
     - The entry's valid bit, line and class are written at the S3/S4 edge,
       so the next decision picks from current vectors. The decision corrects
       its S2 results from records of the previous cycle's takes: a hit on a
       rewritten entry is dropped, the record's line is matched instead, and
       a hit on a reclaimed prefetch becomes a hit on its ID, now untracked,
       which the demand adopts.
     - ``unit_mshr_reclaim_burst``, ``unit_mshr_random`` (the assertions
       ``corrected_entry_search`` and ``distinct_takes``),
       ``window_last_free_entry``, ``window_last_reclaimable_entry``,
       ``window_miss_after_reclaim``
   * - 14
     - A reclaim decided in c+1 would land at the end of c+2, but the
       prefetch's first beat is accepted in c+2 and the fill unit records
       entry 0 as its owner. Or the prefetch's header leaves in c+2 with its
       ID while the entry is rewritten as an unsent demand.
     - Data corruption or hang
     - The reclaim's one-bit effects are written at the S3/S4 edge with the
       entry: the victim leaves the issue choice and the fill claims, and the
       link treats its ID as untracked from the next cycle. A first beat in
       the decision cycle still removes its entry from the victims. An entry
       that the issue picks in the decision cycle stays a victim, and when it
       is reclaimed the issue register is not loaded at that edge.
     - ``reclaim_beat``, ``unit_mshr_reclaim_race``,
       ``window_reclaim_sweep``, ``window_reclaim_victim_lost``
   * - 15
     - A load finds its line in a sent write-back slot in cycle c, the WbAck
       releases the slot between c and c+2, and the load enters the retry
       queue at the end of c+2, where it waits for a release that has
       already happened.
     - Hang
     - A slot releasing in the search cycle is not found. A retry-queue push
       is checked against the releases of its own cycle and the cycle before,
       which covers every later release since the search, and enters awake
       when its line was released.
     - ``snoop_wb_buffer``, ``window_wb_ack_release``
   * - 16
     - With every write of the decision in S4, a demand that reclaims
       allocates three cycles after its tag result, past the two-cycle
       target.
     - Target missed
     - The entry is written at the S3/S4 edge, and only the merged-load
       fields and the pending store one cycle later.
     - ``reclaim_three`` (``reclaim_extra_latency``), ``unit_mshr_reclaim_burst``,
       ``reclaim_alloc_latency``

Review of the parallel miss decision
====================================

The miss decision was rewritten so that the three ports are decided in
parallel (see *Meadowlands-L1D microarchitecture*, section Misses). Its
description was reviewed before the design work, and the six faults found are
numbered on from the review of the pipelined miss path. The review found safe
three misses to one new line, a ninth load on one line, load and store and
demand and prefetch mixes on one line, a merge into a prefetch entry in the
cycle another demand reclaims, a reclaim followed by misses to either line in
the next cycle, the watermark crossed by a lower port's allocation, and the
budget of victims at 8 and 16 entries. The proof ``mshr_decide_4`` and
``mshr_decide_16`` (``make formal``) shows that every port is answered as the
serial decision answers it with cancelled ports left out, for any searches,
counts, lists and cancels. It fails on copies of the design with each of the
six faults put back.

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 17
     - Two loads of a new line are on ports 0 and 1. Port 0 plans a reclaim of
       the only victim, whose first beat is accepted in the decision cycle.
       The reclaim is lost, but port 1 still merges into the victim, and the
       victim's ID moves to untracked while the prefetch still owns its
       second beat.
     - Data corruption or hang
     - A reclaim is kept only when its victim survives the late exclusions.
       Everything that follows from it (the take, the followers' merges, the
       ID move, the record, the one-shot cancel and the events) is formed
       from the kept reclaim.
     - ``mshr_decide_4``, ``mshr_decide_16``, ``window_reclaim_victim_lost``, ``window_reclaim_victim_beat``
   * - 18
     - A store reclaims the only victim, which is lost late. The description
       replayed the port, so the store was answered RETRY, which the
       interface does not allow for this case, and a load's untracked read
       went out cycles late.
     - Requirement missed
     - A demand whose reclaim is lost goes on as in the mode table's row
       "none reclaimable": it waits in the retry queue and, in Reclaim mode,
       sends its one-shot read. Its followers wait with it.
     - ``mshr_decide_4``, ``mshr_decide_16``, ``reclaim_beat_single_victim``
   * - 19
     - The untracked count is 31. Port 0 reclaims a sent prefetch, whose ID
       becomes untracked, and an RFO on port 1 that may not allocate sends an
       untracked read, so the count reaches 33. The serial decision had the
       same fault.
     - Requirement missed (ID limit)
     - A reclaim of a sent prefetch counts against the untracked room of the
       ports above it in the same cycle, as the registered count already
       does for the next cycles.
     - ``mshr_decide_4``, ``mshr_decide_16``, ``window_reclaim_at_untracked_limit``
   * - 20
     - A demand finds the one-shot read of its line waiting unsent. The
       description gave no class for it, so it could send a second read or
       wait on an ID the read does not have yet.
     - Duplicate request or hang
     - Stated in the description: such a demand is a new demand. With an
       entry it takes the entry and cancels the one-shot read. Without one it
       reclaims or waits in the retry queue, and it never sends a second
       one-shot read.
     - ``mshr_decide_4``, ``mshr_decide_16``, ``window_oneshot_waiting_demand``
   * - 21
     - Two retried demands and a new demand meet one reserved entry and two
       open entries. Depending on how the open rank counts the retried demand
       that found no reserved entry, two ports take one open entry, or the new
       demand reclaims while an open entry is free.
     - Data corruption, or requirement missed
     - A port counts in the rank of the list it asks: a retried demand in the
       reserved rank, and in the open rank when no reserved entry was left at
       its rank. The victim rank counts only new demands that found neither.
     - ``mshr_decide_4``, ``mshr_decide_16``
   * - 22
     - A port cancelled by a tag write, or a kept reclaim, still held its
       place in the retry queue, the one-shot queue or the victim list, so a
       higher port was answered RETRY with a free slot, an RFO was dropped
       with the one-shot queue not full, or a demand reclaimed the
       second-lowest entry.
     - Requirement missed (port answers and counters)
     - Ranks count only ports that are alive after the lanes' cancels, and a
       reclaim counts as a retry-queue or one-shot user only when its victim
       is lost. The cancels are formed from registered state a few gates
       deep, so they can enter the ranks.
     - ``mshr_decide_4``, ``mshr_decide_16``, ``window_rq_room_reclaim``, ``window_rq_room``

Review of the full-size miss decision
=====================================

To meet the clock at full size the miss decision was planned over two stages,
S3 forming each port's plan and S4 applying the late cancels and exclusions
(see *Meadowlands-L1D architecture*, section Changes after release 1.0). The
plan was reviewed before the design work, and the three faults it found in the
miss decision are numbered on from the review of the parallel miss decision.
The tests were written against the ports and the interface specification as
they stand, so they hold for a decision in one cycle or in two.

The decision was kept in one cycle, because the two-cycle form was not built
(the timing attempts are in the README's known issues). In the one-cycle form
no plan waits in S4. A decision is complete at the S3/S4 edge, and what a later
port sees of it is the decision as made, including its late cancels. So the
three faults below cannot occur in the design as built, and their tests check
that the one-cycle form handles the same cases. The fix column gives the fix
that the two-cycle form would need.

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - #
     - Failing case
     - Severity
     - Fix in the two-cycle form
     - Covered by
   * - 23
     - Reclaim mode, no free entry, and entry 3 holds an unsent prefetch of
       line X. Demand A (line Y) plans to reclaim entry 3 in cycle c and is
       cancelled in S4 in c+1 by a tag write to its set. Load B (line X) is in
       S3 in c+1 and takes A's plan as a correction, so it becomes a new demand
       and takes entry 4 in c+2, while entry 3 still sends its read of X. The
       line is read twice, or one ID has two owners if the victim was sent.
     - Duplicate request, or data corruption
     - Whether each S4 plan took effect is registered, and a port whose S3
       result was corrected by a plan that then failed is cancelled in its own
       S4 and replays.
     - ``window_cancelled_plan_follower``,
       ``mshr8_window_cancelled_plan_follower``,
       ``mshr24_window_cancelled_plan_follower``
   * - 24
     - Every entry holds a prefetch, answered in entry order at one line per
       two cycles, so the lowest reclaimable entry is often the next one to
       take its first beat. A plans it, the beat arrives in A's S4, and A goes
       on as "none reclaimable" with eleven reclaimable entries left. The
       demand misses the 2-cycle allocation target.
     - Target missed
     - Each reclaiming plan carries its victim and two spares, and all three
       are left out of the lists of S3.
     - ``reclaim_alloc_beat_sweep``, ``mshr8_reclaim_alloc_beat_sweep``,
       ``mshr24_reclaim_alloc_beat_sweep``
   * - 25
     - A plans to reclaim entry 0 and is cancelled in S4. B is in S3 one cycle
       later, leaves entry 0 out and plans entry 1, although entry 0 is the
       lowest reclaimable entry in B's S4, which is where the specification
       places the decision. The rooms fail in the same way: a cancelled plan
       counted in S3 makes a demand RETRY with a retry-queue place free, and
       plans that are not counted let two prefetches cross the watermark
       together.
     - Requirement missed (port answers and counters)
     - S3 counts every plan in S4 as used, whatever its outcome, and the
       interface specification states the rules of the ports in these terms,
       so that the reference model follows them.
     - ``window_cancelled_plan_reclaim``,
       ``mshr8_window_cancelled_plan_reclaim``,
       ``window_cancelled_plan_rq_slot``, ``window_cancelled_plan_watermark``

Review of the delta prefetcher
==============================

The same review covered the delta engine of the prefetcher, planned after
release 1.0 (*Meadowlands-L1D architecture*, section Delta prefetcher), and
showed two faults. The engine was built with the fixes below, and its exact
rules are in the interface specification (section Delta engine).

.. list-table::
   :header-rows: 1
   :widths: 4 34 14 30 18

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covered by
   * - 26
     - A +1 +2 pattern with a load every cycle asks for 1.5 lines a cycle,
       three times what the response channel carries at one line per two
       cycles, so fewer than 55% of the loads could find their line present
       or in flight, whatever the prefetcher does.
     - Target could not be met
     - The coverage target is taken at one load every four cycles, below
       the channel's rate, and the streams with a load every cycle are held
       to the fill channel's 90%, as the stride engine's are. The first
       target is met (94.1% to 95.5% over the four patterns). The second is
       missed at 79.7% to 81.1%, because the loads of these streams and the
       fills' writes share one data bank, which is busy in nearly every
       cycle. It stands in the known issues of the README.
     - ``delta_streams`` (coverage per pattern, page crossings included),
       ``delta_stream_busy`` (known issue)
   * - 27
     - With +1 +1 +1 +2 the smallest matching period runs 4, 4, 3, 1, so
       three restarts in four loads keep the run under six steps ahead and
       send lines off the pattern. With +1 +2 and two training loads swapped,
       six loads pass without a trigger.
     - Target missed, wasted fills
     - An entry's own period is tried first and kept while the pattern goes
       on (rule 3). A load on a line that the pattern passed leaves the entry
       and its run alone (rule 5), and a load one or two steps early moves the
       pattern on as if the skipped loads had been seen (rule 4).
     - ``delta_streams``, ``delta_swapped``, ``delta_period_change``,
       ``unit_pf_delta`` and its other rows
