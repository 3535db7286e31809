===================================
Meadowlands-L1D microarchitecture
===================================

Meadowlands-L1D is a 48 KB, 12-way, 64-byte-line MESI data cache with three
load ports and two store ports. Every access enters one of six lanes, reads
its set's tags from flops, compares them with the physical tag in stage 2 and
reads one 8-byte word from one of eight SECDED-protected SRAM banks. Misses go
to a 16-entry MSHR file, to a 32-entry retry queue, or out as untracked
requests whose fills install without an MSHR, as one of four run-time miss
policies decides. Fills, snoops and evictions share one maintenance lane (the
M lane), so every change to a line's tag and state happens in one place and in
one order. The next level is a home node behind a four-channel coherent link.
What the ports do is specified in the interface specification (Meadowlands-L1D
interface specification). This document explains how the design does it.

The plan for this design is the document *Meadowlands-L1D architecture*. The
design follows it except where the section Departures from the plan says
otherwise.

Block diagram
=============

::

     load ports 0-2 + TLB      store ports 0-1          APB4       irq
            |                        |                   |          |
   +--------v------------------------v-------+    +------v----------+--+
   | mdl_pipe: 3 load lanes, 2 store lanes,   |<---+ mdl_csr: mode,     |
   |           M lane, bank arbitration       |    | counters, irq      |
   +--+--------+---------+---------+------+---+    +------^-------------+
      |        |         |         |      |               |
   +--v----+ +-v------+ +v-------+ +v-----+ +v-------+  +--+------+
   |mdl_arr| |mdl_mshr| |mdl_ufill| |mdl_wb| |mdl_snp |  |mdl_ras  |
   |tags,  | |MSHR    | |fill buf,| |wb buf| |snoops  |  |records, |
   |PLRU,  | |file    | |installs | |      | |        |  |scrub,   |
   |banks  | +-+---+--+ +--^---+--+ +--+---+ +---+----+  |repair   |
   +-------+   |   |       |   |       |         |       +---------+
         +-----v+  |  +----+---v-------v--+      |       +---------+
         |mdl_rq|  +->| mdl_link: request  |     |       | mdl_pf  |
         |retry |     | and response, IDs  |     |       | prefetch|
         +------+     +---------+----------+     |       +---------+
                                |                |       +---------+
                                |                |       | mdl_amo |
                                |                |       | atomics,|
                                |                |       | CBOs    |
                                |                |       +---------+
                       request / response   snoop / snoop response

``mdl_amo`` sits beside the store lanes and the M lane: the lanes hand it
their atomic and cache-block requests, it runs its passes through the M lane,
and it sends its CMOs through ``mdl_link`` and locks its line in ``mdl_snp``.

Key figures
===========

=====================================  ===========================================
Item                                   Figure
=====================================  ===========================================
Sets, ways, line                       64, 12, 64 bytes
Load-to-use on a hit                   5 cycles (t to t+5), t+6 with a corrected word
Data banks                             8, one 8-byte word of every line each,
                                       768 rows of 72 bits
MSHR file                              16 entries (8 to 24), 8 merged loads each
Retry queue                            32 entries (16 to 32)
Fill buffer, write-back buffer         8 lines each
Snoop queue                            8 entries
Transaction IDs                        64, 56 to 63 for write-backs
Clock                                  400 MHz on ASAP7, one clock and one reset
=====================================  ===========================================

Units
=====

==============  =====================================================================
Unit            Role
==============  =====================================================================
``mdl_pipe``    lane arbitration, the six lanes, bank arbitration, replay, hazards,
                responses
``mdl_arr``     tag and state flops with parity, tree-PLRU, the eight data banks
``mdl_mshr``    MSHR file, CAM searches, merged loads, class bits, reclaim, policy,
                pending store
``mdl_rq``      retry queue, wake-up, injection into the lanes
``mdl_ufill``   fill buffer, every install, merge and drop (its S3 decision in
                ``mdl_ufill_decide``), merged-load returns, store merge, CompAck
``mdl_wb``      victim selection, write-back buffer
``mdl_snp``     snoop queue, snoop channel and credits, snoop responses
``mdl_link``    request and response channels, header credits, ID pool and ID table
``mdl_pf``      IP-stride and delta prefetchers, prefetch queue, prefetch history table
``mdl_ras``     error records, scrub and repair passes, lost ways, watchdog, error
                counters and interrupt causes
``mdl_amo``     AMO, LR/SC and CBO sequencer, reservation, line lock and LR
                hold-off (the S3 decision of its passes in ``mdl_amo_pass``, its
                decode, ALU and encode in ``mdl_amo_data``)
``mdl_csr``     APB4 registers, counters, interrupt
==============  =====================================================================

The MSHR file is built from nine modules. ``mdl_mshr`` holds the entries,
their parity and injection, and instantiates ``mdl_mshr_search`` (the S2
searches and the records that correct them in S3), ``mdl_mshr_count`` (busy
entries, ID counts and retry-queue room), ``mdl_mshr_victim`` (reclaim
victims), ``mdl_mshr_class`` (the class of each miss port),
``mdl_mshr_decide`` (the three-port decision), ``mdl_mshr_write``
(entry writes, the fill unit's view and the pending store),
``mdl_mshr_reserve`` (entries held for the retry queue) and ``mdl_mshr_issue``
(request issue and the one-shot queue).

The other units are split in the same way. ``mdl_pipe`` holds the three
load lanes (``mdl_pipe_load_lane``, each with its replay queue
``mdl_pipe_replay_q``), the two store lanes (``mdl_pipe_store_lane`` with
``mdl_pipe_store_write``), the M
lane (``mdl_pipe_mlane``), the bank arbiter (``mdl_bank_arb``) and the line
mover (``mdl_line_mover``). ``mdl_ufill`` keeps its lines in
``mdl_fill_buffer``, ``mdl_wb`` picks victims in ``mdl_victim``, and
``mdl_link`` keeps its ID pool and ID table in ``mdl_link_ids``. ``mdl_pf`` is
built from ``mdl_pf_train`` (training queue and stride table),
``mdl_pf_delta`` (delta table, with its helpers in ``mdl_pf_delta_pkg``),
``mdl_pf_queue`` and ``mdl_pf_pht`` (prefetch history table), and ``mdl_ras``
from ``mdl_ras_scrub``, ``mdl_ras_repair`` (repairs and lost ways),
``mdl_ras_watchdog`` and ``mdl_ras_records`` (record queue, counters and
interrupt causes).

The shared types live in ``mdl_pkg``. The lanes, the fill unit, the
prefetcher, the error unit and the sequencer keep their own types in
``mdl_pipe_pkg``, ``mdl_fill_pkg``, ``mdl_pf_pkg``, ``mdl_ras_pkg`` and
``mdl_amo_pkg``. The SECDED encoder and decoder (``mdl_secded_pkg``), the
FIFO, the round-robin arbiter and the RAM wrappers are common modules. The
data banks use the one-port wrapper ``mdl_ram_1p`` and the stride table the
1R1W wrapper ``mdl_ram_2p``, which map arrays over 4,096 bits onto the ASAP7
macros of ``rtl/macros`` and keep smaller ones in flops.

Pipeline
========

Each load lane serves one load port. The two store lanes serve the two store
ports, port 0 being the older in a cycle. A store lane is built from two
modules: ``mdl_pipe_store_lane`` holds S0 to S3 (source select, tag read and
compare, the partial store's read, the write slot and the miss request) and
``mdl_pipe_store_write`` holds S4 and S5 (merge, encode and write, the miss
port's answer, the hand-over to the AMO sequencer, scrub and the response). The M lane carries fills, snoops,
scrubs, repairs and the AMO sequencer's passes, one operation per cycle.

=====  =====  ======================================================================
Stage  Cycle  Work
=====  =====  ======================================================================
S0     t      lane source selected, TLB request for a core load
S1     t+1    tags and states of the set read from flops, TLB answer captured, bank
              arbitration for the S2 slot
S2     t+2    tag compare with the physical tag, parity of all 12 ways, hit way,
              bank address. The line is searched in the MSHR file, the one-shot
              queue, the ID table, the write-back buffer and the busy fill slots.
S3     t+3    bank read. A miss is decided from the registered S2 searches,
              corrected by records of the previous cycle's decisions.
S4     t+4    syndrome, alignment and sign extension. An MSHR entry's valid bit,
              line and class are written at the S3/S4 edge, its merged loads and
              the pending store at the S4/S5 edge. Store writes go to the bank.
S5     t+5    response registered at the port
=====  =====  ======================================================================

S4 carries only the syndrome, because correction, alignment and sign extension
do not fit 2.5 ns together. A load whose word has a single-bit error has its
response held in S5, is corrected in that cycle and is answered in t+6, taking
the response slot of the next operation of the lane, which replays.

A load lane picks its S0 source in this order: a merged-load return from a
fill, the lane's replay slot, the core port, the retry queue, the prefetch
queue. In a forced prefetch cycle the prefetch comes right after the
merged-load return. The port's ready comes from registered state, so a lane
taken by an internal source, or forced for a prefetch, shows ready low in that
cycle.

A store lane picks the repass register of the pending store miss first (see
Retry queue), then the core port, then the retry queue. When the queue has to
yield to the core port, the port pauses for the next cycle.

The replay slot is a six-entry queue that takes up to five replays a cycle,
one from each of S1 to S4 and the held S5 word. The replays are decided late,
behind the tag writes of the M lane, so they land in a register of one place
per stage and are packed into the queue a cycle later. While the queue is
empty its head is the oldest landed replay, so a replay re-enters S0 in the
next cycle as before.

Bank rows are ``way * 64 + set``. Each bank allows one access a cycle. The S1
arbiter gives each bank's S2 slot in this order: store writes, scrub writes,
partial-store reads, loads that have replayed four times, the line mover
(fill writes and line reads), then the other loads, which take turns. A load
that loses replays.

A partial store reads its word like a load, merges its bytes in S4, encodes
and writes. It writes only over a word whose syndrome is zero. A partial store
into an uncorrectable word writes the merged word with the poison code (encode,
then invert the check bits in ``POISON_FLIP``), so the word stays poisoned. A
full store takes no read slot and clears any poison. A younger access to a word
that an older store is still writing takes the merged word from a forwarding
path.

Hazard rules
============

These rules keep every read of line state in S1 and S2 consistent with the
writes made in S4 and by the M lane. Cycle W is the cycle at whose end a tag
write takes effect.

1. A store lane and the M lane never hold the same set between S1 and S4 at
   once. The younger replays, and when both would enter S1 in one cycle the M
   lane wins. A store that replays is answered RETRY, except a STORE back
   from the retry queue, which runs again (see Retry queue).
2. Two M-lane operations on one set are serialized until the first one's line
   move is done.
3. A tag write in cycle W (taking effect at its end) replays every lane
   operation that hit the written way and has not been answered. These are the
   operations in S2, S3 and S4 in cycle W, a load held in S5 for correction,
   and the operation in S1 in cycle W, which captures the written ways and
   replays in S2 a cycle later. A load in S5 is answered in cycle W. An
   operation in S1 in cycle W+1 already sees the write. Misses that read the
   tags before an install are caught by rule 5.
4. The M lane invalidates a victim's tag first and writes the new data no
   earlier than two cycles later, so every load that matched the old tag has
   read its word. A fill's tag becomes valid in the cycle its last data word
   is written.
5. A fill slot is *busy* from the S1 of its M-lane pass until its CompAck is
   queued, and an ID whose CompAck is queued is no longer found by the lane
   searches. A lane op compares its line with the busy lines in S2, together
   with its MSHR search, and a miss on a busy line replays in S3 and never
   reaches the MSHR file. A miss on the fill's line in the same cycle as the
   fill's S3 also replays. The window has no cycle to spare: a miss that
   searched in the fill's S0 cycle decides in the fill's S1 cycle, its entry
   lands at the end of that cycle and its merged load at the end of the
   fill's S2, just before the fill's S3 search. An assertion in the MSHR file checks that no allocation
   or merge for a line lands after the S3 search of that line's fill.
6. The line release of an invalidation, eviction or downgrade is given in the
   cycle of its tag write. By rule 3, every load that read the old copy has
   been answered by then or replays.
7. Stores are performed in acceptance order. The retry state of the interface
   specification keeps a younger store from being performed before an older
   store that was answered RETRY.
8. A miss is decided one cycle after its search. The decision sees the entry
   valid bits, classes and phases of earlier edges, and corrects its search
   results with registered records of the previous cycle's decisions and
   events only, never by searching again (see Misses). Counts and limits that
   lag the decision count the pending changes so that no limit is exceeded.
9. An AMO, LR, SC or CBO holds its set against the M lane from S1 to S4 like a
   store, and a held op's lock starts at the edge after its S4. An M-lane pass
   that enters S1 in that S4 cycle reaches S3 under the lock: a snoop replays
   to its queue, and a fill's victim choice skips the locked way. An op for
   the sequencer kills every younger store in S0 to S4, as a store miss does.

Rules 3, 5 and 6 were settled with the pipeline model, which shows a
counterexample for each weaker timing (see Protocol models). Rule 8 is checked
by assertions that compare the corrected results with the file as it is.

The S3 checks of rules 3 and 5 against the tag writes of the current cycle do
not compare sets in S3. Both tag writers know their set a cycle ahead. The M
lane writes for the pass that is in its S3, and the line mover for the move
that it plans next. A lane compares those two sets with its own in S2 and
registers the results, and in S3 it only combines them with the writers' valid
bits and ways. This keeps the set compare off the miss request and the MSHR
decision behind it. An assertion in each lane checks the registered result
against the write it stands for.

Unit interfaces
===============

This section describes how the units talk to each other. "Comb" means the
answer comes in the same cycle, and "pulse" means one cycle.

Arrays
------

``mdl_pipe`` reads the 12 tag entries of a set for each lane through
``tag_rd_set_o`` and ``tag_rd_ways_i``, combinationally and reflecting the
writes of earlier edges. Lanes 0 to 2 are the load lanes, 3 and 4 the store
lanes and 5 the M lane. ``lane_hit_o`` applies a PLRU touch, ``set_dirty`` (the
line becomes M) or ``clear_prefetch`` at the edge, lanes in index order.
``tag_wr_o`` writes two tag entries a cycle, port 1 winning on the same way. A
tag write and a lane hit on the same way never meet, and an assertion checks
it. ``bank_req_o`` reads or writes one code word per bank, and read data arrive
the cycle after the read. An armed injection flips one or two bits in the next
write to its target and pulses ``inj_done_o``.

Misses
------

Every core lane offers the line of its S2 operation on ``lane_line_o``. The
MSHR file compares it with its entries and its one-shot queue, the link with
its ID table and the write-back buffer with its slots, and the MSHR file
registers all four results for S3. A missing operation raises ``miss_req_o``
in its S3, at most three a cycle, demands first, and ``lane`` names the lane
whose results it takes. The ports are given out from registered S3 state only
(valid, missed, tag read not overwritten, line not busy in the fill unit). A
tag write of the cycle on the lane's set, and for a store the hold behind an
older store that may still fail, raise ``miss_cancel_o`` for the lane's port
instead. A cancelled lane replays or fails its store as a blocked lane does,
its port is answered MISS_REPLAY, and the prefetcher does not train on it. A
fourth miss replays, also when a cancelled lane took the port it would have
had, and an RFO left without a port ends there and is counted as a dropped
prefetch. ``write`` marks a STORE or RFO
and ``upgrade`` a line present in S. ``mdl_mshr`` registers one answer per
request, valid in S4:

=================  ===============================================================
Answer             Meaning
=================  ===============================================================
MISS_MERGED        merged into a live entry, answered later by the fill
MISS_ALLOCATED     new entry, or adopted untracked request, answered later
MISS_QUEUED        pushed into the retry queue, comes back through injection
MISS_RETRY         retry queue full, answered RETRY now
MISS_REPLAY        the lane replays the operation
MISS_DROPPED       prefetch-class operation dropped (an RFO is still answered DONE)
=================  ===============================================================

``rq_hit_o`` pulses in S4 when a retried operation completes without a miss,
so the MSHR file can release an entry reserved for it.

The S2 results are one cycle old when the miss is decided. The decision never
searches again. It corrects them with registers that record what the previous
cycle did, and with the state of earlier edges:

=================================  ==============================================
Change since the search            Correction in S3
=================================  ==============================================
entry taken (allocated, adopted    a hit on that entry index is dropped, and the
or reclaimed) by a miss            miss's line in the record is matched instead
prefetch entry reclaimed           a hit on it becomes a hit on its ID, now
                                   untracked, which a demand adopts; an unsent
                                   victim leaves no hit
entry retired                      the valid bit of the current file masks it
one-shot pushed                    the pushed slots' lines are matched instead
one-shot header sent               the ID and owner of ``req_sent`` replace the
                                   ID-table result at the search edge
CompAck queued                     the ID result is cleared at the search edge
response frees an ID               the ID is not found by the search
write-back slot releases           a slot releasing in the search cycle is not
                                   found, and a retry-queue push checks the
                                   releases of its own and the previous cycle
ID completes                       a retry-queue push checks ``id_done`` of its
                                   own and the previous cycle
entry freed after the decision     a retry-queue push checks the freed entry of
                                   its own cycle
=================================  ==============================================

The file writes a decision in two steps. At the S3/S4 edge it writes an
entry's valid bit, line, class (demand, write, upgrade), phase and adopted ID,
so the next decision sees the entry, a first beat or header in the next cycle
meets the entry whole, and a reclaimed victim at once leaves the issue choice
and the fill claims while the link treats its ID as untracked. The merged
load fields, the pending store and the store's ``has_store`` bit are written
at the next edge from registers. Until then the decision adds the pending loads
to an entry's load count, and the fill unit's view shows them. The link takes
the owner updates at the S3/S4 edge and counts them in its untracked count one
cycle later, so the decision adds last cycle's reclaims to that count and
takes off last cycle's adoptions. A take writes the merged loads as they
were, because nothing reads past the cleared load count, and this keeps the
take's select off the load fields.

The fields of a taken entry do not wait for the take. For every port the
decision gives the entry that its take would write and the entry that its
merge reaches, as one-hot masks formed from the lists, the ranks and the
victims, without the checks that decide whether the port takes (its rooms, or
for a prefetch the outcome of the demands below it). The take masks of live
ports never meet, so each entry builds its new line, class, phase and ID from
the port whose take mask names it, and applies this cycle's merges both to
that value and to the entry as it stands. The take, which still carries a
lane's cancel and the victims' late drops, then only chooses between the two.
For example, when ports 0 and 1 both ask for an open entry and port 0 is
cancelled, port 1's take mask moves to the first open entry, and that entry is
written with port 1's line.

Miss decision
-------------

The three ports are decided in parallel by ``mdl_mshr_class`` and
``mdl_mshr_decide``. Each port is classified from its own request and its own
corrected search, and then takes from each list of entries or slots the
candidate at its rank, the number of lower ports that ask the same list.
Every list and every room is used from its first place, so a port takes from a
list exactly when the candidate at its rank exists: when a lower port asked
and found nothing, the list was already empty at a lower rank. No port waits
for a lower port's result, only for the few bits that say what the lower
ports ask for.

=============  ==================================================================
Class          Condition
=============  ==================================================================
merge          demand that hits a live entry that still merges (a load within
               eight loads, or a store)
wait on hit    ninth load on a sent entry
follow         demand whose line a lower port leads in this cycle
wait on line   demand whose line is in the write-back buffer
wait on ID     demand whose line has a tracked or L2-only request outstanding
adopt          demand whose line has an untracked read outstanding
new demand     demand on a new line, also when the line's one-shot read waits
               unsent (an entry then cancels the read, and no second read is
               sent)
new prefetch   prefetch-class miss on a new line with no one-shot read waiting
replay         demand whose line's fill is being claimed or installed, or whose
               one-shot read is on the link
drop           any other prefetch-class miss, and a prefetch-class miss below a
               demand
=============  ==================================================================

The lanes compare their S2 lines with each other, and the five-by-five result
is registered with the searches, so the port matrix of same-line misses needs
no line compare in S3. On a new line the leader of a port is the lowest lower
live port on the same line, and a prefetch-class port never leads a demand. A
follower merges into the entry its leader takes, waits on what its leader
waits on, or replays with it. The loads of one line take their slots in port
order, so a load's slot is the entry's load count plus the lower loads of its
line. For example, three loads of one new line on ports 0, 1 and 2 take one
entry with loads in slots 0, 1 and 2.

The lists are formed from the entry and reservation flops: the first three
open entries, the first three reserved entries and six reclaim candidates.
Each entry's place in its list comes from the number of listed entries below
it. These counts are summed as thermometer codes (bit n set for at least n + 1)
in a prefix tree, so the places are found side by side in a few gate levels.
Entries taken at the last edge are already valid there. A retried demand takes
a reserved entry while one is left at its rank among retried demands, and
otherwise counts in the open rank. An adopt or a new demand that finds an
entry takes it. A new demand that finds none reclaims in Reclaim mode at its
victim rank, which counts the lower new demands that found no entry. The
limits are read from "room for n more" bits, each a compare of a registered
count with its limit: below the watermark after n more allocations,
prefetch-ID and untracked-ID room after n more, and a free retry-queue slot
and one-shot slot after n more pushes. A port reads place n of each, where n
counts the lower ports that use that room. A reclaim of a sent prefetch counts
against the untracked room of the ports above it. The prefetch-class ports
sit above every demand, and once one of them cannot allocate or send its
one-shot read, no higher one can, so a prefetch port needs only the number of
new-line prefetch ports below it.

Two kinds of signal come late, and neither enters a class. A port is alive
unless its lane cancels it or a lower demand on its line is cancelled. The
cancels are formed from registered state a few gates deep (the writers' valid
bits with the set compares made in S2, and the store hold), so the ranks count
only live ports, and a dead port takes nothing and answers MISS_REPLAY. The
second kind are the victims' late exclusions. The victim module first drops
the entries that a live demand port hits, which keeps the entry a demand
merges into from being reclaimed, and a demand plans its reclaim on the
candidates left. It then drops the entries whose first Data beat
the link has taken from the response channel (in this cycle, or earlier while
the beat waits for the fill buffer), and the entry on the line of the fill
pass in S3. Each reclaiming port takes the kept candidate at its victim rank,
and the kept candidates below each one are counted by a prefix tree of codes
as well.
These late drops remove at most three entries, and the ports that hit and the
ports that reclaim number at most three, so six candidates leave a victim
for every planned reclaim whenever six or more entries are reclaimable. A
reclaim whose victim is lost goes on as the mode table's row "none
reclaimable", and it counts as a retry-queue and one-shot user for the ports
above it only then. Only a live demand port's hit keeps an entry from reclaim:
a lane that hits in the cache, a lane without a port and a prefetch-class miss
on the entry's line do not.

The entry whose read sits in the issue register is never a candidate, but the
entry that the issue picks in the decision cycle still is. That pick is loaded
at the same edge as the reclaim, so the register compares it with the entries
taken at that edge and stays empty when its pick was reclaimed. It picks again
in the next cycle, usually the demand's own read, which then goes first. Only
the register's valid bit and source wait for the take, and the payload is
loaded as before. The register reads the same taken entries as the entry
writes, which are the take masks of the ports that take. Dropping the pick
from the candidates would be simpler, but it costs a demand its reclaim in the
cycle before the previous header goes out, when the pick is often the only
unsent prefetch left.

The proof jobs ``mshr_decide_4`` and ``mshr_decide_16`` of ``make formal``
compare the decision with its serial form, kept in ``formal/``, which decides
the ports one after another with the counts the lower ports leave, for any
searches, counts, lists and cancels. They also check that the take mask and
the merge mask of a port name the entry that the serial form gives, and that
no two take masks meet while the lists and victims are apart, as the file
forms them.

Retry queue
-----------

``mdl_mshr`` pushes up to three entries a cycle at the S4 edge and decides
MISS_QUEUED only while the registered free count covers every push of that
cycle. An entry waits for a free MSHR entry, the completion of a named ID
(``id_done``) or the release of a write-back line. Whatever a STORE waits for,
it also wakes when a fill pass installs its line writable. The line request of
an AMO, LR or CBO.ZERO waits as a STORE, and its lock starts with that install,
so it must not wait for a freed entry or for an ID, which frees only when the
request channel takes the CompAck. Loads keep to their own events, because
waking them at every install only adds passes (a strided stream's fill channel
fell by four points). Releases and installs are registered before
the 32 line compares, so an entry wakes the cycle after them, and a push checks
the registered ones only. A freed MSHR entry is reserved for the
oldest waiter. One entry leaves the queue a cycle. The oldest awake load moves
to a two-entry buffer that injects into the load's own lane, and the oldest
awake STORE to a one-entry register that injects into the store lane of its
port, both valid/ready and with a flag when the entry failed its parity check.
The STORE goes first when both could leave. A load at the head of its buffer
can wait many cycles for its lane behind replays and merged-load returns, and a
STORE that waited behind it would hold an ordered op's answer past its bound.

A STORE that comes back from the queue is the pending store miss, so it must
end with DONE or ERROR and never with RETRY. Its pass can still fail like any
store pass. It can lose its bank slot, meet the M lane on its set, find a tag
write or a busy fill slot on its line, have its miss port cancelled, or get
MISS_REPLAY or MISS_RETRY from the decision. Its store lane then keeps it in a
one-entry repass register instead of answering it. Eight cycles later the
register takes the lane's S0 ahead of the core port and the retry queue (the
port's ready is low in that cycle), and the store runs again with ``retried``
set. The wait gives the fill or M-lane pass that stopped it time to finish, so
we do not take the set again while it is still busy. The store stays pending
in ``mdl_pipe`` throughout, so younger stores are still answered RETRY, and
the lane reports no completion on ``rq_hit``, so an MSHR entry reserved for
the store stays reserved for its next pass as for a replay. A pass that misses
again is decided as before and may queue the store once more. Only STOREs
repass. An AMO, LR or CBO.ZERO line request that fails its pass from the queue
is answered RETRY, which the interface allows.

For example, in the Homeless mode with every entry held by demands, a STORE
waits in the queue for a freed entry. The first fill installs into the
STORE's set while the STORE is in S1 or S2, so its S3 sees the tag write and
the pass fails. The store runs again eight cycles after its S4, allocates an
entry and is answered DONE after its own fill.

MSHR file and link
------------------

The MSHR file offers one header a cycle to the link (``mshr_req``), demands
before prefetch-class requests. ``req_sent`` returns the ID that the link
allocated in the handshake cycle. ``beat_arrive`` pulses when the first beat of
a Data response for an entry's ID is accepted, which makes the entry
unreclaimable in that cycle. ``id_update`` moves an ID between owners at the
edge: an untracked ID to an entry that adopts it, or an entry's ID to untracked
on a reclaim. The link searches its ID table combinationally for the three miss
lines, and counts untracked and L2-only IDs and free read IDs in registers. It
frees an ID at the CompAck handshake of a Data response, or on L2Ack or
CmoAck. IDs 56 to 63 belong to the eight write-back slots.

The owner, entry and demand bit of the response in the link's response
register are read from the ID table a cycle ahead, for the ID that the
register will hold next, with that cycle's table writes applied. At the output
only the owner updates of ``id_update`` that reach the table at the next edge
are compared with the register's ID. This keeps the 64-way table read off the
path from a first beat through ``beat_arrive`` into the miss decision.

Fills
-----

The link hands every Data flit to ``mdl_ufill`` with the owner it found in the
ID table. A fill asks for an M-lane pass and, in S3, sees the set's tags, the M
port of the MSHR CAM, the snoop queue's pending match and the victim. It
answers with ``m_act``: replay, a tag write, a line read into the write-back
buffer or the snoop buffer, a line write from its slot, a release and a PLRU
touch. ``fill_claim`` stops an entry from merging more loads and from being
reclaimed. ``fill_reissue`` sends an entry whose store adopted an S grant back
to unsent, to ask for READ_UNIQUE after the CompAck. ``fill_retire`` frees the
entry once the pass is done and the merged loads have been read out of the
slot, without waiting for the CompAck, and the pending store completes on
``st_done`` in the same cycle. From then on only the busy slot (hazard rule 5)
keeps new misses off the line. This matters twice. An AMO, LR or CBO.ZERO
holds its line lock from the install, so its answer must not wait on a
request channel that the home node holds, and a strided stream keeps more
reads in flight when each entry is free for reuse a few cycles sooner. Merged
loads return through ``fill_ret`` into S0 of their own lane with the
corrected word and their slot. Each lane reports a return on ``ret_done`` from
S4, the cycle before its answer, which is certain once the return is there,
and the slot counts its returns down at those reports. The CompAck leaves
after the pass and after every merged load was answered at its port, which
can be several cycles after the return when a corrected word in S5 takes the
return's response slot and the return replays. Queueing it takes a cycle and
the link's CompAck queue another, so it reaches the request channel at the
earliest one cycle after the last answer. Each slot records the way that
holds its line after its pass. While the slot still has loads to answer, the
fill unit offers that way to victim selection as busy whenever a pass of the
same set reaches S3, so no later fill evicts a line whose merged loads are
still on their way to the ports. A fill then takes another way, or, when none
is left, answers its loads from the slot without installing. Only a fill that
carries the pending store waits for a usable way, and the open ways can make
that wait longer.

M lane
------

AMO passes enter the M lane first, then snoops, then fills, and fills ahead of
the error unit's scrubs and repairs, except that a fill waits while the error unit asks for its
own set (see Errors). In S3 the lane offers ``m_s3`` (line,
set, hit way, the 12 tag entries and the PLRU bits) to the owner of the
operation, which answers ``m_act`` combinationally. From S4 the lane applies
the answer. S3 passes the set's twelve tags on, and S4 picks the read way's tag for
the write-back slot's line, so the owner's late victim choice does not feed a
tag multiplexer in S3. A line read moves the eight words of a way to the write-back slot
or the snoop buffer, one per bank the cycle after each bank read. A line write
moves the eight words of a fill slot into a way, each after that bank's line
read, and writes the new tag with the last word. ``m_done`` pulses when the
pass is complete.

Write-back buffer
-----------------

``mdl_wb`` chooses the victim for the set in M-lane S3: an invalid way first,
then the PLRU way, skipping lost ways, ways with a live MSHR entry, the AMO
sequencer's locked way and ways whose line has merged loads open, and also
reports the best clean way and a free slot. A slot that receives a dirty line
offers a WRITE_BACK header to the link, which then reads the two beats with the
poison bits of uncorrectable words. The WbAck frees the slot and broadcasts the
line's release to the MSHR file and the retry queue. A snoop that finds a line
in the buffer takes its data. An unsent slot is dropped at once and its header
is withdrawn, and a sent slot stays until its WbAck.

Snoops
------

``mdl_snp`` owns the snoop channel, the snoop response channel and the snoop
credits. Each snoop takes one M-lane pass. SnpUnique invalidates and SnpShared
downgrades E or M to S. An M line is read through the line mover and kept as
code words, which are corrected as each response beat is built and sent with
poison on uncorrectable words. The code words of a beat are picked with the
response arbiter's one-hot grant, not with an encoded entry index, so the
grant reaches the decoders through one AND-OR level. A line found only in the
write-back buffer is answered from there. The queue tells the fill unit when a
snoop to the fill's line is still waiting, and the fill then replays.

AMO sequencer
-------------

The store lanes carry AMO, LR, SC and CBO requests through S0 to S4 with the
order, set exclusion and parity checks of a store, but these ops never take a
bank slot or write. A hit in E or M in S2 makes the op *held*. An AMO, LR or
CBO.ZERO that is not held sends a store miss with no byte enabled, which the
MSHR file keeps as the pending store miss in every miss mode. An SC and the
other CBOs never miss. In S4 the lane reports the op on ``amo_req`` unless it
answers the op itself (RETRY, or ERROR near a lost way). The op is a blocker
in every stage, and while the sequencer is busy the S0 doom in ``mdl_pipe``
kills new stores as the pending store does, so one op runs at a time in store
order.

The line comes back in one of two ways. A tracked fill completes the request
on ``st_done``, which the sequencer claims (``done_claim``) while it waits. A
request that went to the retry queue comes back as a retried STORE with mask 0
on store lane 0, which reports only how the pass ended: held, pending
again, or answered by the lane.

With the line held, we lock it and run at most two M-lane passes of kind
``MOP_CBO``. The read pass moves one code word through the line mover into the
sequencer, and the write pass writes the tag as M and the new code word to one
bank, or zeros to all eight for CBO.ZERO. In between, decode, the ALU
(``mdl_amo_alu``) and encode take a register stage each, because an AMO's
read-operate-write is about 4.3 ns. The decode stage also registers the ALU's
op, its size and both operands, a 32-bit half already widened to 64 bits, so
the ALU stage holds only the add or compare and the select. The add and the
compare (the borrow of a subtraction) take their carries from a Kogge-Stone
prefix written out in the RTL, because synthesis builds a plain ``+`` and
``<`` of 64 bits as ripple chains that miss the clock. These stages sit in
``mdl_amo_data``, and the state machine in ``mdl_amo`` picks what each of
their registers loads.
The S3 decision of a pass (the tag write, the word access, a CBO's write-back
slot and its replay) and the spotting of the fill that grants the line are in
``mdl_amo_pass``. A word move is a line move with
``word_rd`` or ``word_wr`` set, and the mover takes its write data from the
sequencer, which holds it until the pass is done. CBO.CLEAN, CBO.FLUSH and
CBO.INVAL first set ``cmo_hold``, which stops the link from sending a read of
the line and keeps such reads out of the MSHR file's issue register, and wait
until the link's ID table has no read of the line left
(``cmo_busy``). A read already sent would otherwise install the line after our
pass, and the home node would record the cache as not holding a line that it
holds. Then they take one pass, which moves a dirty line into a write-back slot
(marked WRITE_CLEAN for CBO.CLEAN) and rewrites or clears the tag. They then
wait until ``mdl_wb`` no longer holds the line, send the CMO through
``mdl_link`` and wait for the CmoAck.

The lock keeps ``mdl_snp`` from offering a snoop to the line, and a snoop pass
that entered before the lock replays in S3 back to its queue. ``busy_ways``
joins the MSHR file's upgrade ways in victim selection, so the locked way is
never evicted. The lock starts at the edge after the S4 report of a held op,
or in the S3 of the fill pass that installs the line writable, and ends when
the write pass is done. After an LR it stays on for LR_HOLDOFF cycles, and a
new op ends it. The reservation is one line register, cleared by every line
release, every LR or SC taken, and reset.

AMO passes enter the M lane ahead of snoops, fills and the error unit. A locked
line holds its snoops, so its passes must not wait behind snoop and fill
traffic. A pass still waits for its set to be free of other passes, line moves
and stores, and for room in the line mover. Each of these is bounded: at most
eight moves wait, and the stores that are killed meanwhile hold only S0. The
lock bound of the interface specification (128 cycles) covers both passes
with the line mover full ahead of each, but it is argued from these limits
and not proven.

Events and registers
--------------------

``mdl_pipe`` reports hits, misses, useful prefetches and RFOs left without a
miss port, ``mdl_pf`` the prefetcher's own events (issues, forced slots, queue
and training drops, stale lines, late prefetches and the lines offered by each
engine), and ``mdl_mshr`` the
other events. Each drives one ``perf_evt_t`` with the other fields at zero,
so the top ORs the three. ``mdl_csr`` drives the configuration (mode,
watermark, prefetcher enable, distance and engine, LR hold-off, watchdog
limit).

Miss handling and the four policies
===================================

A miss is a demand (load, STORE, or the line request of an AMO, LR or
CBO.ZERO) or prefetch-class (RFO, and the prefetch queue). Its line is
searched in S2 in the MSHR file, the ID table and the write-back buffer, and
it is decided in S3. Up to three misses are decided a cycle and misses to one new
line in a cycle share an entry. A load merges into a live entry for its line,
up to eight loads. A demand that merges into a prefetch entry makes it a demand
entry. A demand whose line has an untracked request outstanding adopts it and
sends nothing. A miss whose line sits in the write-back buffer waits for the
buffer's release of that line.

When a new entry is needed, the MODE register picks the policy. The four
policies are those of *Rebasing and Optimizing Cache Miss Handling: Fetching
Beyond MSHR Capacity*.

Standard
  Demands that find no entry wait in the retry queue, which has first access
  to the pipe (Section II-D of the paper). RFOs and prefetches that may not
  allocate are dropped and counted. In the paper the prefetch queue also
  stalls, but ours keeps offering lines to free lane slots, and only its
  forced slots wait while a prefetch would be dropped (see Prefetcher).

Homeless
  Prefetch-class requests that may not allocate are sent to the next level as
  L2-only requests, which fill the home level and not this cache (Section
  IV-A.1).

Homeless-D2P
  As Homeless, and a demand that finds no entry also sends one L2-only
  request before it waits in the retry queue. Its retries never send another
  (Section IV-A.2).

Reclaim (the default)
  Prefetch-class requests that may not allocate are sent untracked and still
  fill the cache (Section V-B). A demand that finds no entry reclaims the
  lowest-numbered prefetch entry, whose request continues untracked (Section
  V-C, which takes the first entry held by a prefetch). A demand that finds
  only demand entries sends one untracked request and waits in the retry
  queue, so that its retry hits (Section V-D).

A prefetch-class request may allocate only while the busy count after it stays
at or below the watermark. Untracked fills are matched by line address, which
is why every response carries one (Section V-A.3 of the same paper), and they
choose their way on arrival (Section V-A.6).

A reclaim writes the demand into the entry at the S3/S4 edge. If the prefetch
had sent its request, its ID moves to the ID table as untracked. If not, the
prefetch is dropped. The first beat of the prefetch's Data response makes the
entry unreclaimable from the cycle the link takes it from the response
channel. Because the fill buffer holds at
most eight responses, at least eight of 16 prefetch entries stay reclaimable.

The ID pool has 64 IDs, eight of them for write-backs. Prefetch-class entries,
untracked requests and L2-only requests together hold at most
``56 - MSHR_ENTRIES`` IDs, and untracked and L2-only requests at most 32. New
prefetch-class allocations, untracked requests and L2-only requests are made
only within both limits. A reclaim moves an ID without a check. Every demand
entry therefore always finds an ID.

Fills and write-backs
=====================

Every Data response lands in the fill buffer as two beats, where it is encoded
with SECDED (and words marked poisoned get the poison code). The fill then
takes one M-lane pass. It looks for its line in the set, for a live entry on
the line and for an older snoop to the line, and then installs, merges or
drops.

Install
  The line is absent. The victim is an invalid way, else the PLRU way,
  skipping locked and lost ways, ways upgraded in place and ways whose line
  still has merged loads to answer. A dirty victim's eight words are read
  into the write-back buffer before the fill writes its data.

Merge
  A live entry takes the fill through the demand path, or a line present in S
  is upgraded in place.

Drop
  An untracked fill whose line is present with enough permission, or whose
  only victim is dirty while the write-back buffer is full. Fills grant only S
  or E, so nothing is lost.

A fill never waits on the write-back buffer unless it carries the pending
store, which cannot be served otherwise. Other fills take a clean way or are
dropped, and a load fill whose set has only dirty ways and no write-back slot
answers its loads from the fill buffer without installing. For such a fill the
loads are answered first, then the line's release is given, then the CompAck.
This keeps the fill buffer draining, so the response channel never blocks the
WbAcks that would free the write-back buffer.

The pending store's bytes are merged into an E-granted fill before the data
write, and the line installs as M. A partial store decodes the old word in the
fill buffer and merges its bytes into the corrected data. When that word had a
correctable error, the fill unit reports it to the error unit a cycle later,
with the Data response's ID, because the merged word is written back with
good check bits and no later read would see the error. A full store replaces
the word without reporting anything. When the fill grants S, it installs as S,
is acknowledged, and the entry asks again with READ_UNIQUE. Every Data response
is acknowledged once, after its pass and its merged loads, and the CompAck is
never held for a later request.

Coherence
=========

Clean lines are evicted silently and dirty ones through the write-back buffer.
A snoop to an absent line is answered invalid. SnpUnique invalidates, and
SnpShared downgrades E or M to S, with data only from M. The home node snoops a
line only after the CompAck of its fill, so a snoop never overtakes an install
or the loads of a fill. Every invalidation, eviction and downgrade is reported
on the line-release port in the cycle of the tag write (hazard rules 3 and 6).

Errors
======

Data words carry SECDED (72,64) with a reserved poison code, check bits 6 to 0
inverted. That pattern is three flips from every code word, so a poisoned word
that takes one more flip reads as uncorrectable and is never corrected back
into plain data. Only the exact pattern counts as poison, because its
single-flip neighbours are also two-bit errors of good words, which a clean
line must refetch. Tags and states carry parity. A single-bit error in a
load's word is corrected on the way out (t+6), and the lane reports the word
to the error unit, which queues a scrub
pass that writes it back corrected through the M lane. The pass asks for its
bank slot in S3 and writes in S4. A store that writes the word in the pass's
S3 makes the pass skip its write, and the slot it was granted goes unused,
because waiting for that cycle's bank writes before asking would put them in
front of the bank grants of every lane. An uncorrectable word
in a clean line is not answered. The error unit invalidates the line and the
load replays until it misses and refetches. In a dirty line the load is
answered ERROR, and the word's poison travels with write-backs and snoop data.
An error response from the home node answers the waiting loads and the
pending store with ERROR and installs nothing.

A tag or state parity error makes the access replay while a repair pass fixes
the way: a clean line is invalidated and a dirty line with a bad state is
written back and invalidated. A dirty line with a bad tag cannot be written
back, because its address is unknown. Its way becomes a lost way with good
parity, which is never a victim and answers ERROR (poisoned data for a snoop)
to every access whose tag is within one bit of the stored tag, until software
releases it. The repair unit lists up to four lost ways in a table, which
LOST_COUNT counts. A way lost while the table is full is marked in the array
only. A lost way whose state fails its parity stays lost, in the table or not,
and is never written back.

A CBO's pass leaves its line clean or invalid, and the sequencer reports the
line (``cmo_line``) from then until the CmoAck. A bad state on that line is
invalidated and not written back. This happens when the injected flip lands on
the CBO's own state write. For a CBO.CLEAN, a write-back would then put the
line in a second buffer slot next to its WRITE_CLEAN copy, or send a
WRITE_BACK while the line's CMO is outstanding. A snoop that replays on the bad
way can also hold that CmoAck at the home node, so the repair must not wait
for it. Any other repair write-back replays while the write-back buffer still
holds its line, because the buffer keeps a line in one slot only.

A bad state on a line with a read of this cache in flight is dropped as well.
The cache reads only lines that it does not hold in E or M, so such a way is
clean, and a write-back would reach the home node ahead of the read's CompAck
and overwrite the newer data of the fill. The typical case is a line in S
whose READ_UNIQUE for a store is outstanding. The fill of that read replays on
the bad state, so the repair cannot wait for it. The repair looks for a read
of the line in three places: the link's ID table (a read ID that is sent or
whose Data has been taken), the MSHR file's unsent entries and the one-shot
queue. A read is held in the MSHR file up to the cycle the link takes its
header, and the ID table has it from the next cycle, so together they are
exact in every cycle. Once the read's fill pass has decided (its fill slot is
busy, from the pass to the queued CompAck), the way may hold the fill's E or
M line. The write-back then replays until the CompAck is queued, because the
link never sends a header ahead of a queued CompAck of the same line.

These searches compare the bad way's line with 56 IDs, 20 MSHR and one-shot
entries, eight fill slots and eight write-back slots. To keep them off the
parity check and the way pick, the repair unit picks the bad way's tag in S2
from the M lane's S2 tags, which are the tags that S3 sees a cycle later, and
registers it. The searches in S3 then start from that register.

A repair pass goes ahead of fill passes to its set. A fill that meets a bad
tag or state replays, and if fills ranked ahead of the error unit it would
re-enter the lane every time the set came free, so a stream of fills could
hold the repair off for good. The M lane therefore holds back a fill pass
whose set matches the error unit's waiting request (a repair or a scrub), and
the error pass waits only for the one pass or line move that holds the set,
for stores to it and for snoops.

MSHR entries and retry-queue entries carry one parity bit each. The MSHR file
computes an entry's bit in the cycle after the entry is written, which keeps
the parity tree off the decision path, and checks every entry that was not
written in the previous cycle. A failing entry is marked: it takes no more
merges, is never reclaimed, and the fill unit answers its loads and store
ERROR, installs nothing and retires it. Its record is queued with the line
captured in the cycle of the failure, because the entry can be freed and
reused before the one-a-cycle record port gets to it. The retry queue checks
an entry as it moves to its output place. The entry goes on to its lane
marked, and the lane answers it ERROR from its own S5 without reading tags or
banks. A marked store ends the pending store miss, so the store port's order
rules need nothing new.

Every event is logged in an eight-entry record queue with its class, unit,
address, set, way and syndrome, counted per class and raised as an interrupt
cause. Words come to the error unit from two kinds of source. Bank reads (the
five core lanes and the sequencer's read through the M lane) arrive as raw
code words in a fixed slot after the read, and the error unit decodes them
again, so the scrub queue can drop a word that was rewritten in between. The
sequencer's source never asks for an invalidation, because its line is locked,
so an uncorrectable word there is simply kept and logged. Words decoded
outside the banks (merged-load returns and store merges in the fill unit,
beats leaving the write-back buffer as the link takes them, and snoop beats as
the channel takes them) arrive already classified with their line, word and
syndrome, and are only logged. Their per-class counts are summed and registered apart
from those of the bank words, whose classes come late from the decoders, and
the two increments are added to the counters a cycle later. Only one record a
cycle enters the queue, and the others set the overflow flag but are still
counted. The per-ID watchdog stamps every read ID when its header is sent and
scans one ID a cycle. An ID past the limit is offered to the link, which
holds the response channel off while the offer is up and then loads its
response register with a made-up error response for the ID. The fill unit
treats that like any error response. The ID stays quarantined until its late
response has been dropped (a late Data still gets its CompAck) or software
releases it. The link marks a late response's ID as the first flit leaves its
response register. A release reaches the ID table a cycle after it reaches the
link and is ignored while a late first flit of its ID waits in the register,
which covers a flit taken in the release's own cycle too. The ID is therefore
not handed out again before the late Data's CompAck.

Error injection reaches every array and queue. The arrays flip bits in the
next tag, state or bank write. The MSHR file inverts the check bit of an idle
busy entry and the retry queue that of the next push, so the entry's fields
stay true and its record can be checked. The fill buffer flips one or two bits
of the chosen word's code in the next beat that carries it, and the
write-back buffer in the next line read into a slot. Both keep SECDED code
words, so the flip shows up, and is logged, where the word is next decoded: at
a merged load, at a load of the installed line, or on the link.

Prefetcher
==========

The prefetcher (``mdl_pf``) learns the stride of each load PC, or a repeating
pattern of line deltas, and runs a programmable distance ahead of the stream.
Its rules, numbers and timing are given in the interface specification
(section Prefetcher), and this section explains how the units carry them out.
The stride engine is described first, and the delta engine, which shares its
training queue and everything after its table, follows under Delta engine.

Every load lane hands its first pass to the prefetcher from a register in S2,
so each accepted load with a good translation is offered once. The three
offers of a cycle enter ``mdl_pf_train``'s eight-entry training queue in port
order, and what does not fit is counted. The queue feeds the stride table at
one entry a cycle, which matches the table's one read and one write port. The
table sits in the 1R1W register-file macros (1,024 entries of 53 bits in eight
128x64 tiles), with a flop per entry that says whether it has been
written since reset or since the prefetcher was last turned off.

The table pipeline has three steps. The queue head addresses the read in the
first cycle. In the second the entry arrives, and the update and the trigger's
candidates are worked out together, so the write in the third cycle carries
the final ``ahead`` and ``front``. An entry read in the cycle before, or two
cycles before, its own write comes from those writes instead of the macro, so
back-to-back loads of one PC see each other's updates. The candidates are
formed from both possible starts (the stored front and the load's own offset)
while the stride compare settles, and only the choice waits for it. This keeps
one adder on the path from the macro to the write.

The three ports rarely stall alike, so the loads of one PC reach the table out
of order. In the stride test of the requirements, one port was seen running
some 25 strides ahead of another. The entry therefore keeps the low 16 address
bits of the furthest load, a load up to four strides ahead still counts as a
match, and one up to 32 strides behind leaves the entry alone. Without this
the stream lost its confidence within a few pages, and the prefetcher fell
silent.

The lines of a trigger pass a register and then ``mdl_pf_queue``, which drops
lines it already holds, counts those that find it full, and keeps the head's
wait count. The queue's head is offered to the lanes. A lane takes it in a
slot that nothing else wants. When all three ports are busy, such a slot
seldom comes, because the replays of loads that lost their bank fill the
lanes. The queue then asks for a forced slot, once it holds two lines or its
head has waited three cycles. A credit in ``mdl_pf`` lets at most one forced
slot through every other cycle, and only while ``mdl_mshr``'s room signal,
taken from its registered counts, says that the prefetch would not be
dropped. The slot goes to a port whose lane has offered no training load for
63 cycles, taken in turn from the port after the last forced one, and to a
busy port only when no port is idle. A count per port keeps a port from being
forced twice in six cycles, and while every idle port is held by it the
credit waits. A stream on one port therefore keeps its ready while the other
ports are idle. The grant is a register, so ``mdl_pipe`` drops
that port's ready from a flop, and the lane puts the prefetch ahead of its
replay queue and the retry queue. A head that reaches a wait of 64 is dropped
and counted instead.

A forced slot every other cycle is what a stream of one line every two cycles
needs, since the prefetcher must send a line for every load. With one forced
slot in four or eight cycles the stride test stayed between 81% and 88%
busy. The distance must cover the time from a trigger to the install of its
line, about 35 cycles with the 15-cycle L2 model, or some 18 strides at one
load every two cycles. The stride test was run at distances from 10 to 48.
The figures move by a few percent from one distance to the next, and the
reset value of 32 gave the highest of the lowest figures over the three
strides (93.0%).

A line installed by a prefetch has its prefetch bit set, and the first demand
hit clears it and counts a useful prefetch. A 16-entry prefetch history table
records issued prefetch lines, is searched by every demand miss, and counts a
late prefetch when the fill of a line that a demand asked for returns. The
prefetch bit and the history table are those of Section III-E of *A
Thread-Aware Adaptive Data Prefetcher*. Nothing else of that paper is used.

Delta engine
------------

``mdl_pf_delta`` learns patterns such as +1 +2 or +3 -1 +2, which a stride
table never locks on. Each load PC has an entry with its last line, its six
newest line deltas, the period it is locked on and its run (``ahead``,
``front`` and ``phase``). The engine takes the same loads as the stride table,
in the same cycle, and its lines reach the prefetch queue in the same cycle as
a stride trigger's would.

The table has ``PF_DELTA_ENTRIES`` entries (128 by default) of 84 bits in the
1R1W register-file macros, two 128x64 tiles side by side at 128 entries and
four at 256. At 64 entries the array (5,376 bits) is still above the
wrapper's 4,096-bit limit for flops, so it takes the same two tiles, half
used. The tag is stored at the 9 bits of the 64-entry table at every size, so
the entry type in ``mdl_pf_pkg`` does not depend on the parameter. The valid
bits are flops, and they are all cleared in the cycle after the engine is
deselected.

The pipeline follows the stride table's:

======  ========================================================================
Cycle   Work
======  ========================================================================
c-1     the macro is read for ``next_o`` of ``mdl_pf_train``, the load that
        will be at the queue head in c
c       the entry's source is picked and the entry is registered, with its
        valid bit and its step sums
c+1     update: the rules, the new history and period, and the run
c+2     the entry is written, and the repeated lines of the trigger are removed
c+3     the lines are offered to the prefetch queue
======  ========================================================================

The read in c-1 misses the updates of c-2, c-1 and c, so the entry of such a
load comes from the write pipeline. Unlike the stride table, which registers
the macro data and picks among the sources in the update cycle, we pick in
cycle c and register the entry that was picked. For back-to-back loads of one
PC the pick takes the entry that the update of cycle c is forming, which costs
one multiplexer at the end of that update instead of a pick of some 200 bits,
on a high-fanout select, at the start of the next. The valid bit and the
choice of source are cleared with the enable. This matters because the
training queue keeps running while the engine is off, and a load whose entry
was read just before the engine was turned off must find the table invalid.

The path that must close in one cycle runs from the registered entry through
the pattern compares, the choice of rule and the run into the new entry, and
back through the pick. We keep the sums off it in four ways.

- A trigger can only go one of seven ways: rule 3 or 4 with one, two or three
  steps moved, or a new lock on period 1 to 4. The lines of each way are formed
  while the compares settle, and the rule only picks one (a one-hot AND-OR,
  not a row of choices).
- Each entry travels with values that follow from it and are not stored in
  the macro: the sums of the first one, two and three steps of its pattern
  after each of its places (12 sums of 9 bits), the lines one, two and three
  steps ahead of ``last``, and the passed lines ``P1`` to ``P6``. They are
  formed from the macro data in cycle c, or come with a bypassed entry. The
  pattern compares of rules 3 to 5 are then plain compares of the load's line
  with these lines, and a candidate is the run's start plus one sum.
- An update forms the values of the entry it writes with hardly any adding.
  A move of ``r`` steps along the pattern turns the places of the sums by
  ``r``. The passed lines move down by the steps shifted in, and the old lines
  ahead, which lie between the old ``last`` and the load's line, come in on
  top. A new lock on period p takes sums formed from the old history, since
  its delta equals ``h(p-1)``. Only the new lines ahead need an adder each,
  on data that the rule merely picks. An assertion checks every value against
  what a read of the written entry would give.
- The period search tests ``d == h(p-1)`` as ``last + h(p-1) == line`` bit by
  bit, without a carry chain.
- The adds that remain on the loop (the delta, the candidates and the new
  lines ahead) use a parallel-prefix carry written out in
  ``mdl_pf_delta_pkg``, because plain sums missed the clock there in
  full-size synthesis.

A kept run goes on from its front, and the steps after the front do not
depend on how far the load moved. With ``ahead`` steps already sent, the next
step is the pattern's step ``ahead + 1`` after the old ``last``, whatever
``r`` is. For example, at period 2 with ``ahead = 3`` and ``phase = 1``, the
steps from the front are the pattern's places 0, 1 and 0, whether the load was
on the pattern or skipped a step. One set of front sums therefore serves the
three moves.

The phase keeps the run's place in the pattern, so no step count is ever
taken modulo the period. The phase after ``n`` lines reached is a table of the
stored phase, the period, ``r`` and ``n``, all of them small. Lines that
repeat the load's own line or an earlier line of the same trigger are removed
in the write cycle, since that changes nothing in the entry.

``mdl_pf`` decodes PF_CTRL.ENGINE into an enable for each table, while the
training queue stays on ENABLE. With ENGINE at its reset value the stride
table's enable equals ENABLE, so the stride engine works exactly as before.
With both engines on, the stride update gives ``stride_trigger_o`` in the
update cycle, and the delta engine takes it into its entry write. A stride
trigger silences the delta lines of its load, and if the delta update was a
trigger too, it restarts the delta run, which counted lines that are never
offered. The stride entry is always left as its own rules made it, so the
delta engine's ``trigger_o`` goes no further than an assertion in ``mdl_pf``.
The stride trigger does not depend on the delta engine, so no combinational
loop is formed. Since a load's lines come from one engine at
most, ``mdl_pf`` takes whichever push has valid lines and counts the lines of
each push for CNT_PF_STRIDE_LINES and CNT_PF_DELTA_LINES. Each push is gated
with its engine's enable in the offer cycle too, so a line is offered only if
its engine was on from the update to the offer.

The delta table's tiles are placed by ``syn/macro_placement.tcl`` with the
other macros that are not data banks, in the prefetcher's spine beside the
stride table's eight. The script needed no change for this, and the layout of
the final RTL placed them there.

Reset
=====

One active-low asynchronous reset clears every control flop, the valid bits of
all tags, every queue and buffer, the MSHR file, the ID table, the credits, the
AMO sequencer with its lock and reservation, and the registers. Data banks are
not cleared. No port accepts a transfer while reset is asserted.

Protocol models
===============

Two Murphi models under ``dv/model`` check the protocol and the pipeline at the
smallest size at which requests collide. ``make model`` builds them with rumur
and runs them.

The protocol model
------------------

``protocol.m`` has two caches, one home node and one line, at message level.
Each cache has the line's array state, an MSHR entry, its outstanding request
by ID owner (tracked, untracked or L2-only), its retry-queue state, its
write-back buffer slot, and the AMO sequencer with its line lock, reservation
and LR hold-off. Every channel is a one-place slot per cache and line. Loads,
stores, prefetches, RFOs and the ordered requests (AMO, LR, SC, CBO.CLEAN,
CBO.FLUSH, CBO.INVAL and CBO.ZERO) arrive at any time, and a miss may take
any outcome that some miss mode allows (an entry, an untracked request, an
L2-only request, the retry queue, or a drop), so the four modes are covered
at once.
Reclaims, evictions and the home node's choices (S or E grant, an error
answer, snoops to caches that are not recorded holders) are free. An error
answer to a read leaves the cache unrecorded at the home node (interface
specification, home node obligation 12), so the cache drops an S copy it
still holds. A message that a state does not expect is an error.

An AMO or LR whose line is not held in E or M asks for it as the pending
store miss, and a fetched line is installed in M. With the line held, the
sequencer locks it until a free step, its write pass, performs the operation.
The free step stands for the lock bound of the interface specification (128
cycles), so any path on which the lock is never released shows up as a
deadlock. An LR may leave a hold-off behind,
which another free step ends, as do the next ordered request and a release of
the line. Snoops to a locked or held-off line wait in their slot. An SC
succeeds on the reserved line held in E or M. A CBO holds back the line's
reads, waits until none is outstanding, acts on the local copy (a WRITE_CLEAN
or a WRITE_BACK of a dirty line, and an invalidation for CBO.FLUSH and
CBO.INVAL), waits for the write-back to leave, and sends its CMO. The home
node snoops the other cache and answers with a CmoAck (interface
specification, home node obligation 14).

A CBO.ZERO fetches and locks its line as an AMO does and writes the whole
line at its write pass. An illegal AMO or LR also takes the same steps as a
legal one and writes nothing at its write pass, which also stands for the
sequencer's RETRY after a parity error that its own pass finds. An illegal
SC clears the reservation and writes nothing. A STORE, AMO, LR or CBO.ZERO
whose line request comes back from the retry queue may be answered RETRY,
which ends it.

The model checks a single writer, that every valid copy holds the last write,
that every load, AMO and LR returns the last write, that the home node's
memory is current whenever no dirty copy exists, that the home node records
every copy, that a locked line stays writable, that the reservation lies on a
present line, and that an SC never succeeds after another cache wrote its
line. When the home node sends a CmoAck, its memory holds the last write and
no other cache holds the line dirty, or at all after CLEAN_INV and MAKE_INV.
From every state all transactions can finish, locks, hold-offs and the
pending store miss included (a liveness property, which also rules out
deadlock).

To stay within five minutes on one core, ``make model`` runs the model three
times, and the home node may answer any read with an error in each. As written
the model has the ordered requests and error answers to CMOs, while a demand
miss always takes an MSHR entry and there are no prefetches or RFOs, so there
are no untracked reads, no READ_L2 and no retry queue. As ``protocol-misses``
it has every miss outcome and no ordered requests. As ``protocol-edges`` the
two meet. There a CBO.FLUSH waits for untracked reads and READ_L2 of
prefetches and RFOs, and the line request of an AMO, LR or CBO.ZERO may wait
in the retry queue. It also holds CBO.ZERO, the illegal forms and the RETRY
answers from the retry queue. In exchange loads and STOREs take MSHR entries
only, prefetches and RFOs take none, and it has no CBO.CLEAN or CBO.INVAL, no
snoop of a cache that is not a recorded holder and no error answer to a CMO.
The model lets a held-off line and a line whose WRITE_CLEAN is buffered be
evicted, which the design never does, so it covers more than the design can do
there.

The model has one line, so it leaves out what depends on two lines: channel
order across lines, victim choice and MSHR capacity. Capacity is covered
instead by letting every miss take any policy outcome. No run holds poison,
which roughly tripled the states of the third scope, a CBO.CLEAN that waits
for an untracked read or a READ_L2, or a load or STORE in the retry queue
alongside the ordered requests. Untracked reads and READ_L2 are sent when
their miss is decided or never, so none waits in the one-shot queue behind a
CBO until its CmoAck.

The pipeline model
------------------

``pipeline.m`` runs one set with two ways and two lines cycle by cycle, with
one load lane (S1 to S5), one store lane for STOREs and RFOs, the M lane, a
two-entry MSHR file, the ID table, one fill slot, one write-back slot and one
snoop slot. It has exactly the stalls and replays of the hazard rules above.
Lane ops take the busy flag with their S2 search, lane decisions in S3 see the
MSHR file of earlier edges, an entry's merged load or store lands one edge
after its decision, and the fill's CAM in M-lane S3 does not see allocations
made in the same cycle. It reports an error when a merge lands after the S3
search of its line's fill. The home node's answers, snoops and write-back acknowledgements come at
any time, and victim choice and the drop of a fill are free. The model checks
at most one copy per set, at most one MSHR entry per line, that no second
request for a line and no read for a present line is sent, that every entry
has its request outstanding (an entry without one would hang its loads or lose
its store), that every valid copy holds the last write (so no store is lost),
that stores and loads use a way that still holds their line, and that no load
is answered after the release of the copy it read. It explores about 1.26
million states in about two minutes.

To stay within five minutes the model keeps one load and one store operation
in flight. STOREs and snoops go to one of the two lines, and the other line
stays clean and serves as a victim and as the target of untracked fills. RFOs
are sent only untracked, so the model has no prefetch entries and no reclaims
(the protocol model covers them), and snoops are only SnpUnique. The model
leaves out the retry queue (a demand that finds no entry replays), bank
conflicts, the correctable-error slot, the replay slot (a replayed load simply
leaves), merged-load returns through the lanes (loads are answered at the end
of the fill's pass) and the other lanes.

The pipeline model has no AMOs, LR/SC, line lock, LR hold-off, CBOs, CMOs or
WRITE_CLEAN. The crossing of a read and a CMO of one line at the home node,
which the CBO's hold on reads of its line prevents, was found by the
top-level tests. The protocol model fails without that hold and passes with
it.

What the models found
---------------------

.. list-table::
   :header-rows: 1
   :widths: 4 60 36

   * - #
     - Finding
     - Resolution
   * - 1
     - A cache that has sent a WRITE_BACK answers a snoop with the buffered
       data until the WbAck arrives. A home node that snoops a cache it no
       longer records as a holder, after it took that WRITE_BACK, receives
       stale data and overwrites newer memory.
     - The home node takes snoop data only from the cache it records as
       owner (interface specification, home node obligation 7).
   * - 2
     - With the release in the cycle of the tag write (S4 of the pass) and
       the replay covering only S2 and S3, a load that hit the old copy and
       was in S3 or S4 is answered after the release with the old data. One
       cycle later is not enough either.
     - Loads past S2 that hit the written way replay (hazard rule 3). A
       release two cycles after the tag write also passes the model.
   * - 3
     - With the busy flag raised only after the install decision, a load
       missing in S3 in the same cycle as the fill's decision adopts the
       untracked ID. The fill installs or drops without serving it, and the
       entry waits for a response that never comes.
     - The busy window starts before the decision, at the pass's S1
       (hazard rule 5, finding 5).
   * - 4
     - With the busy flag cleared at the final tag write, an entry retires
       before its CompAck frees the ID. A miss in that window finds the ID
       table naming a retired entry, or adopts the ID of an untracked fill
       that was dropped, and its entry then waits forever.
     - The busy flag holds until the CompAck is queued, and a queued
       CompAck's ID is no longer searchable (hazard rule 5).
   * - 5
     - With the busy flag taken at the S2 search and merges written one edge
       after the decision, a busy flag that starts one cycle after the pass's
       S1 lets a miss decide in the pass's S2 cycle, and its merged load lands
       after the fill's S3 search. The fill misses the load, which is never
       answered.
     - The busy flag starts at the pass's S1 (hazard rule 5), which leaves no
       cycle to spare.

Each finding was confirmed on a copy of the model with the weaker rule, and
each such copy fails within seconds, which also shows that the checks can
fail. The holding of the CompAck until a store's upgrade completes (the fourth
finding of the plan's review) was run the same way on the protocol model,
which reports the deadlock at once.

Choices the models settled
--------------------------

- A tracked entry retires before its CompAck frees the ID. The pipeline model
  retires it in the step that answers its loads, and the RTL retires it once
  its pass is done and its loads have left the fill buffer. Until the CompAck
  the ID names a retired entry, and only the busy
  window (hazard rule 5) keeps a miss from using it.
- When a store lane and the M lane would enter S1 in the same cycle on one
  set, the M lane goes first.
- A fill whose victim is unusable (a live entry on the line, or a dirty line
  with the write-back buffer full) replays its pass. Only a fill carrying the
  pending store waits this way. Other fills take a clean way or are dropped.
- A sent write-back keeps answering snoops with its data until its WbAck, and
  the home node decides whether those data count (interface specification,
  home node obligation 7).

Departures from the plan
========================

The plan is the document *Meadowlands-L1D architecture*. The design departs
from it as follows.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Departure
     - Reason
   * - ``mdl_snp`` owns the snoop and snoop-response channels and the snoop
       credits, and ``mdl_link`` keeps the request and response channels.
     - Snoops share nothing with the request and response channels, and
       the credit return is local to the snoop queue.
   * - The pending store is held in ``mdl_mshr`` and merged into its fill by
       ``mdl_ufill``, not by ``mdl_wb``.
     - The fill unit owns the data write, so merging in the fill buffer
       needs no second pass.
   * - The CompAck leaves after the fill's pass and after every merged load
       was answered. A load fill that is not installed answers its loads,
       gives a release, then sends its CompAck.
     - A snoop must not overtake the loads of a fill, or the core sees the
       release before the old data and breaks TSO load order. A load fill
       that is not installed would otherwise give no release at all.
   * - WRITE_BACK gives up the line, and WRITE_CLEAN (for CBO.CLEAN) keeps it.
     - A home node naturally clears the owner on a WriteBack, so a
       CBO.CLEAN that kept a writable copy after one would let two caches
       write.
   * - Data responses carry per-word poison, installed with the poison code.
       A load of a poisoned word is answered ERROR and nothing is refetched.
     - With one error flag a poisoned line either installs as good data or
       cannot be installed at all, and neither a full store nor CBO.ZERO
       could ever clear it.
   * - The store port has a restart bit and the cache a retry state
       (interface specification).
     - Rejecting only the stores accepted until the pending store
       completes lets a younger store be performed before an older one
       that was answered RETRY.
   * - A store that cannot be performed in its pass is answered RETRY
       instead of replaying. Only the pending store miss back from the retry
       queue repasses from a register in its lane.
     - With the retry state the core resends it in order, which keeps the
       store lanes free of reordering logic. The pending store miss is older
       than every store in the lanes, so its repass needs no ordering.
   * - Prefetch-class and untracked requests stay within
       ``56 - MSHR_ENTRIES`` IDs, and untracked and L2-only within 32.
     - Otherwise prefetches can hold every read ID, a demand that reclaimed
       an entry waits behind them, and the untracked count passes its limit.
   * - A lane miss on a fill's line replays from the S1 of the fill's pass
       until its CompAck is queued.
     - Otherwise a load can adopt an untracked request whose fill has
       already passed its MSHR check, and hang. The pipeline model fixed the
       window (findings 3 to 5 above).
   * - A tag write replays hit loads up to S4 and a load held for
       correction, not only those in S2 and S3.
     - Found by the pipeline model (finding 2 above).
   * - The home node takes snoop data only from the recorded owner.
     - Found by the protocol model (finding 1 above).
   * - ``fill_busy`` is raised for a slot's line at the end of the S0 cycle
       of its pass, so lanes see it from the pass's S1, until its CompAck is
       queued, and dropped again if the pass replays.
     - A registered line compare per slot is easier to time than a compare
       against the install decision in S3. A replayed pass searches for its
       entry again, so lane ops need not wait for it.
   * - The release of a load fill that was not installed goes out in a
       second M-lane pass that only releases. It is requested only after
       the last of the fill's loads was answered.
     - The first pass decides before the loads are returned, so a release
       given there would reach the core ahead of them.
   * - The pending store is answered in the same step that retires its
       entry, once the pass is done and not at the CompAck.
     - A store miss that follows then never finds the old store still
       pending in the MSHR file, and an AMO's lock does not wait on the
       request channel.
   * - A WRITE_BACK header always carries beat 0 in its own flit, and beat 1
       follows in the next flit.
     - The header and beat 0 need one arbitration, and only beat 1 has to be
       tracked between flits.
   * - A header never overtakes a queued CompAck. It shares a flit with the
       last queued CompAck only when the two are for different lines.
     - The home node may take the parts of a flit in any order, and a read
       must not reach it before the CompAck that closes the line's previous
       transaction.
   * - A read ID is freed in the cycle its CompAck leaves, not when the
       CompAck is queued.
     - Until then the home node still counts the transaction as open, and a
       new request with that ID could reach it first.
   * - The MSHR file makes up to three ID owner updates a cycle, one per miss
       port.
     - Three misses are decided in a cycle, and each may adopt an untracked
       ID or reclaim an entry.
   * - A ninth load to an entry that already holds eight waits in the retry
       queue on the entry's ID.
     - When the ID is freed the line is installed or dropped, so the retried
       load hits or sends a fresh miss.
   * - A freed entry is held for the oldest demand waiting in the retry
       queue. The hold ends when a retried op hits or after 64 cycles.
     - Without it, new misses take every freed entry ahead of the queue. The
       timeout gives the entry back when the waiter no longer needs it.
   * - A demand that finds an untracked read for its line but no free entry
       waits in the retry queue for that read's fill or ID and sends nothing.
     - A second read for the line would break the one-read-per-line rule,
       and the fill of the untracked read usually serves the retry as a hit.
   * - CBO.INVAL writes a dirty line back before it invalidates, as
       CBO.FLUSH does, and sends MAKE_INV.
     - The block is coherent, so discarding dirty data gains nothing, and a
       discard would leave memory with a value no reference model can
       predict. The RISC-V CMO extension allows CBO.INVAL to act as a flush.
   * - An AMO, LR or CBO.ZERO asks for its line as a STORE miss with no byte
       enabled and becomes the pending store miss.
     - The store miss already works in every miss mode, with reclaim,
       adoption, the S-grant upgrade and the retry queue, so no new miss
       type is needed.
   * - A CBO.CLEAN, CBO.FLUSH or CBO.INVAL keeps reads of its line from
       being sent until its CmoAck, though misses to the line are decided as
       usual, and acts only once no read of the line is outstanding.
     - A read that crossed the CMO would install a line that the home node
       records as gone. For a read sent before the CBO was taken, the CBO
       waits for its CompAck, or its L2Ack for a READ_L2. The
       issue unit skips reads of the held line, so reads of other lines go
       on. Its compares are registered, so a read of the
       line chosen in the first cycle of the hold is taken back out of the
       issue register a cycle later.
   * - AMO passes enter the M lane ahead of snoops.
     - Snoops to the locked line wait for those passes, so the lock's length
       must not depend on snoop traffic.
   * - An AMO or LR that finds its line in E works on it in E, and an LR
       leaves it there. Only the write pass makes the line M.
     - Asking for M first would cost a pass or a request for nothing.
   * - A parity error or lost way that the sequencer's own pass finds is
       answered RETRY.
     - The resend meets the error in the store lane, which reports it to the
       error unit and answers RETRY or ERROR as for a store.
   * - In the standard mode the prefetch queue does not stall when the MSHR
       file is full. Its lines still take free lane slots and are dropped at
       the miss decision.
     - A prefetch in a free slot costs the core nothing, and the forced
       slots, which do cost a port's ready, already wait for room.
   * - An entry whose header is in the issue register is not reclaimed.
     - Its ID is known only at the handshake, so a reclaim in that cycle
       could lose the request that is being sent.
   * - The delta table is read in the cycle before its load leaves the
       training queue, from the queue's next load, not in the cycle after.
     - The update then starts from flops, as the stride table's does, and
       the lines still reach the prefetch queue in the same cycle as a
       stride trigger's.
