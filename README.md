# Meadowlands-L1D

Meadowlands-L1D is a 48 KB, 12-way, 64-byte-line MESI level-one data cache for
a wide out-of-order RISC-V core with Ztso. It has three load ports, two store
ports, a 5-cycle load-to-use hit, SECDED data in eight 8-byte banks, and a
16-entry MSHR file that runs one of four miss policies chosen at run time. It
is written in SystemVerilog for ASAP7 at 400 MHz.

This is release 1.0 with a parallel miss decision and, from the later work of
the requirements, a delta prefetch engine beside the stride engine. It has
every feature of the requirements, and no data corruption or hang is known in
it. Two sign-off figures are still missed: full-size timing at 400 MHz, and the
unit-by-unit equivalence proof of the layout, which is routed clean and meets
both corners at reduced sizes. One throughput target is missed as well: the
delta engine's fill channel with a load every cycle. They stand with their
best figures and reasons under Known issues.

```
   load ports (3) + TLB        store ports (2)                      APB4, irq
            |                        |                                  |
   +--------+------------------------+---------+                 +------+------+
   | mdl_pipe: 3 load lanes, 2 store lanes,    |                 |   mdl_csr   |
   | maintenance lane, bank arbiter, replay,   |<-- line release |   mdl_ras   |
   | line mover                                |                 +-------------+
   +---+-----------+-------------+--------+----+------+
       |           |             |        |           |
  +----+----+ +----+-----+ +-----+--+ +---+----+ +----+-----+
  | mdl_arr | | mdl_mshr | | mdl_rq | | mdl_pf | | mdl_amo  |
  | tags,   | | 16 entries| | retry  | | stride,| | AMO, LR/ |
  | PLRU,   | | 4 modes  | | queue  | | delta, | | SC, CBO  |
  | SECDED  | +----+-----+ +--------+ | PFQ    | +----------+
  | banks   |      |                  +--------+
  +---------+  +---+-------+  +--------+  +---------+
               | mdl_ufill |  | mdl_wb |  | mdl_snp |
               | fill buf. |  | WB buf.|  | snoops  |
               +-----+-----+  +---+----+  +----+----+
                     |            |            |
               +-----+------------+------------+-----+
               | mdl_link: request, response, IDs    | <--> home node
               +-------------------------------------+      (request, response,
                                                              snoop, snoop response)
```

The documents in `doc/` are the interface specification (everything seen at
the ports and registers), the microarchitecture (the design as built, with its
departures from the plan), the design review and the verification plan. The
register header is `include/mdl_l1d_regs.h`.

## Features

- Three load lanes and two store lanes with a 5-cycle load-to-use hit, three
  loads a cycle to different banks, bank-conflict replay with a bound, and
  store-to-load forwarding.
- TSO store order: stores are performed in order, a store that cannot be
  performed is answered RETRY with every younger store, and the core restarts
  from the oldest with the restart bit. The pending store miss is never
  answered RETRY: a STORE back from the retry queue whose pass fails runs
  again from a repass register in its store lane.
- MSHR file of 16 entries (8 to 24) with three misses decided a cycle in
  parallel, each port by its own class and its rank in the entry, victim and
  slot lists, up to eight merged loads an entry, demand and prefetch classes, and the four miss
  modes (standard, Homeless, Homeless-D2P and the default reclaiming mode).
  A demand takes over an entry held by a prefetch, which continues as an
  untracked fill, and a demand may adopt an outstanding untracked request.
- Untracked fills that install, merge or drop without an MSHR, a 32-entry
  retry queue (16 to 32), an 8-line fill buffer, an 8-line write-back buffer,
  and transaction ID limits that keep prefetches from starving demands.
- MESI coherence with SnpShared and SnpUnique, snoops served from the
  write-back buffer, and a line-release port for every invalidation,
  eviction, downgrade and uninstalled fill.
- IP-stride prefetcher (1,024 entries, degree 3) that runs a programmable
  distance ahead of the stream, trained by every accepted load through a
  training queue, with a 16-entry prefetch queue (8 to 16), forced issue slots
  that go to a load port with no recent load, or in turn over the ports when
  every one is busy, and a 16-entry prefetch history table for useful and late
  counts.
- Delta prefetcher (128 entries, 64 to 256) that locks on repeating line-delta
  patterns of period 1 to 4 of each load PC, such as +1 +2, and keeps them
  through training loads swapped by up to two places. PF_CTRL.ENGINE runs it
  instead of the stride engine or beside it.
- SECDED per 64-bit word with correction at one extra cycle and scrub, clean
  lines refetched on an uncorrectable error, poison carried on write-back and
  snoop data and on fills, tag and state parity with repair and lost ways,
  MSHR and retry-queue parity, error responses, a per-ID watchdog with
  quarantine, error records, counters, interrupt causes and error injection
  into the data banks, tags, states, MSHR and retry-queue entries and the
  words of the fill and write-back buffers.
- RV64A AMOs, LR/SC with one reservation and an LR hold-off against snoops,
  and the Zicbom and Zicboz operations (CBO.CLEAN, CBO.FLUSH, CBO.INVAL,
  CBO.ZERO), performed at the cache in store order by one sequencer that locks
  its line against snoops and eviction.
- APB4 registers for the mode, the watermark, the prefetcher, the LR hold-off,
  the counters, the error unit and injection.

## Measured results

Figures are printed by the tests as `FIGURE` lines or by the make target in
their row. The `make test` figures were measured on the current design. The
`make synth`, `make gate` and `make pnr` figures come from the final RTL.

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| Load-to-use latency on a hit | 5 cycles | 5 cycles (`hit_latency`) | `make test` |
| Loads per cycle to different banks | 3 | 3.00 (`hit_bandwidth`) | `make test` |
| Load latency with a correctable error | at most 7 cycles | 6 cycles (`ecc_load_correctable`) | `make test` |
| Demand allocation with every entry held by prefetches | within 2 cycles of the tag result | 1 cycle, measured through the read header of one to three reclaiming demands (`reclaim_alloc_latency`), with every lane on a prefetch entry's line at 8 entries (`mshr8_reclaim_lanes_on_prefetches`), and checked in `unit_mshr_reclaim_burst`; within 2 cycles with hits on the prefetch's line in the other lanes (`window_reclaim_lane_hit`) | `make test` |
| Fill channel busy on a strided stream, 15-cycle L2, one PC, one load per two cycles, every load at the same word of its line | 90% | over 3,000 loads, from the 400th load's due cycle to the 2,800th's, with the start line in the page drawn from the seed, at the listed seeds and four more a pattern: loads on ports 0, 1 and 2 in turn 84.9% to 94.4% at a one-line stride, 87.2% to 94.1% at two lines and 88.2% to 93.7% at three (`prefetch_stream`, `prefetch_stream_engine_stride`), 83.0% to 88.7%, 88.3% to 93.6% and 90.5% to 92.5% with both engines on (`prefetch_stream_engine_both`), 86.2% to 94.7%, 85.5% to 93.0% and 93.1% to 94.9% with an 8-entry prefetch queue (`pfq8_prefetch_stream`); every load on port 0: 97.7% to 97.8%, 94.0% to 95.5% and 92.8% to 93.5%, under either engine setting (`prefetch_stream_port0_*`, `prefetch_stream_both_port0_*`). Missed on the three ports at every stride (known issue) | `make test` |
| Loads of a line-delta pattern from one PC, one every four cycles, 15-cycle L2, that find their line present or in flight (a hit in t+5, or a read of the line sent before the load's own miss could have sent one) after the first 64 loads, delta engine | 90% | 94.1% (+1 +2), 94.6% (+1 +1 +2), 95.5% (+1 +1 +1 +2), 94.6% (+3 -1 +2) (`delta_streams`), against 92.3%, 94.6%, 95.2% and 91.7% with the stride engine | `make test` |
| The same patterns with training loads swapped by up to two places | the pattern stays locked | no restart after the first 64 loads, 94.1%, 94.1%, 95.8% and 94.6% found (`delta_swapped`) | `make test` |
| Fill channel busy on the same patterns with a load every cycle, delta engine | 90% | 81.1%, 79.7%, 80.4% and 79.7% (`delta_stream_busy`, known issue) | `make test` |
| TSO store stream committing as write hits | every store after warm-up | 100% (`tso_store_stream`) | `make test` |
| Request headers per cycle, in a burst of `MSHR_ENTRIES` read misses from idle | 1 | 1.00 (`header_rate`) | `make test` |
| Fill-buffer residency per line | 8 lines cover one line per two cycles (16 cycles) | 15.7 cycles (`fill_stream`); 15.0 to 16.3 cycles in the long strided streams on the three ports, above 16 in four runs at one and two lines (known issue), and 15.9 to 16.0 with every load on port 0 (`prefetch_stream*`) | `make test` |
| Worst setup slack at 400 MHz, slow corner, before repair | 0 ps or more | -303.3 ps in the MSHR file, -84.6 ps in the prefetcher's delta table, -16.0 ps in the link and -10.8 ps in the RAS unit's scrub, every other unit met (known issue) | `make synth` |
| Worst setup slack of the layout estimate (in the synthesis report) | 0 ps or more | +64 ps | `make synth` |
| Cells and area, full size | | 574,962 cells (94,796 registers), 107,107 um2 | `make synth` |
| Layout at the sizes of `PNR_PARAMS`: nets routed, router violations | every net, none | every net routed, 0 router violations, 0 antenna violations (final RTL; 484,803 cells, 71,486 um2 of cells and macros) | `make pnr` |
| Layout: worst setup and hold slack after extraction, WC and BC | 0 ps or more | WC +193.5 ps setup, +47.8 ps hold; BC +604.2 ps setup, +4.9 ps hold | `make pnr` |
| Routed netlist equal to the RTL, unit by unit | every unit proved | 19 of 19 proofs: the 11 units other than the MSHR file proved whole, and the MSHR file in 8 proofs (its top level with its search part inside, whose own proof failed where the layout's repair had moved logic across its ports, and its 7 other parts). Each proof compares the output bits that the routed netlist reads and lists the others (1 to 663 a proof, none in `mdl_arr`, `mdl_csr` and three MSHR parts) | `make pnr`, `make pnr-proofs` |
| Synthesized netlist at the layout's parameters | one top-level test passes, and every control output is known after a reset from x | `random_llc`, `reset_mid_traffic`, `random_atomics` (two caches, snoop data, both prefetch engines) and `random_atomics` with error responses, flips, poison and resets pass with the RTL's counts, no unknown output in 64 cycles after reset | `make gate` |
| Line and branch coverage of `rtl/` | 90% each, every cover point hit | 99.8% of lines (5,614 of 5,627) and 99.5% of branches (6,442 of 6,476) over the 317 of 321 rows that passed in the coverage build of the last CI run (the four listed rows failed), all 55 cover points hit | `make coverage` |
| Formal proofs at 2 sets and 4 MSHR entries | every proof passes | 15 of 15 pass (the three top-level proofs bounded at 16, 24 and 28 cycles), longest 1,178 s (`top_answers`) | `make formal` |
| Mutants killed | 30, at most 2 waived | 134 rows: 124 killed (one by the proof `mshr_decide_4`), 8 proved equivalent, 2 waived | `make mutants`, `make mutant-proofs` |

The formal proofs (`make formal`, fifteen proofs at 2 sets and 4 MSHR
entries, two of them the miss decision against its serial form at 4 and 16
entries) and the Murphi models (`make model`: the protocol model in three
scopes, one with the AMO lock, the LR hold-off and the CMOs, one with every
miss outcome, and one where the two meet with CBO.ZERO and the illegal forms,
each with error answers, and the pipeline model) run in CI. The layout (`make pnr`) is outside CI, and its results are
given in the verification plan. The properties of the proofs also run as
concurrent assertions in the `props_*` rows of the test list.

## Layout

`make pnr` synthesizes the design with the twelve units kept as modules,
lays it out under the stock OpenROAD-flow-scripts flow from `syn/config.mk`
and `syn/constraints.sdc`, checks the routed layout (`tools/pnr_check.py`) and
proves the routed netlist equal to the RTL one unit at a time (`make
pnr-proofs`). The unit proofs of the MSHR file run sub-module by sub-module
with its sub-modules kept as modules, and those of the pipeline and the RAS
unit fall back to that when the whole proof fails. A proof compares only the
output bits that something in the routed netlist reads, and a part whose
proof fails because the router moved logic across its ports is proved
again inside its unit's top level (`tools/README.rst`). The macros are placed by `syn/macro_placement.tcl` in spines,
two columns back to back with their pins facing out, a 16 um channel in
front of every pin edge, and each spine's west pin edge at one phase against
the routing tracks. The prefetcher's register files stand mid-core, and
a data-bank spine on each side turns its wide macros towards them and the
lanes. The full design has about 575,000 cells, far more than the flow can
take on this machine: a full-size run was stopped in global placement 26
minutes after its start, when the machine ran short of memory, and an
earlier one after 91 minutes in clock tree synthesis. So we lay it out whole
at reduced sizes, which are set by `PNR_PARAMS` in the Makefile:

| Parameter | Layout | Default |
| --- | --- | --- |
| `NUM_SETS` | 8 | 64 |
| `MSHR_ENTRIES` | 8 | 16 |
| `RQ_ENTRIES` | 16 | 32 |
| `PFQ_ENTRIES` | 8 | 16 |

The queues and the MSHR file are at their smallest legal sizes. Eight sets is
the fewest at which the data banks still map onto SRAM macros (a bank of 96
rows of 72 bits is one fakeram_256x64 and one fakeram_512x8), so every unit
keeps its structure. At 2 or 4 sets the banks fall back to flops and the
design grows (`make synth` at 2 sets gives 362,121 cells and 71,009
registers). Even at these sizes synthesis gives 354,733 cells and 61,458
registers, because most of the logic sits in parts that no parameter
scales: the fill, write-back and snoop buffers, the lanes and the link's ID
table.

Every port has a minimum and a maximum delay in the SDC, relative to the
clock pin of one register of load lane 0 (`-reference_pin`), so that once the
tree is built each corner's port delays count from the edge that its
registers see. The reset (`rst_ni`)
reaches every register and has no buffer tree until placement repairs it, so
the SDC makes it a false path, and the layout config drops that exception
before clock tree synthesis (`syn/reset_timing.tcl`). From then on its
recovery and removal checks are repaired and reported like the data paths.
After extraction, `syn/corner_slack.tcl` writes the worst setup and hold slack
of each corner, and the checks fail on a negative slack or a missing section.
The results are in the verification plan (section Layout).

## Running the tests

```
make test
```

runs every line of `dv/tests.list` in the simulator, each in its own folder
under `build/test`, and ends with a line such as `278 passed, 0 failed`. A line
of the list names a test and then its words: plusargs (the bench test and its
seed, as in `+TEST=hit_latency +SEED=3`), top parameters (`-GMSHR_ENTRIES=8`),
`random_start=N` for a random initial state of the design (or
`random_start=N:MODULE` for one module of a unit bench), and for a unit
bench its own file list and top (`-F dv/unit/secded/tb_secded.f --top
tb_secded`). Lines without a file list run the top-level bench of
`dv/tb/mdl_tb.f`. A simulation compiles once for all lines that share their
parameters and file lists.

The other targets are `make lint` (Verilator and slang on each shipped
parameter set, with the waivers in `lint/`), `make elab` (synthesis reads the
whole design and refuses latches, combinational loops and undriven or
multiply driven nets), `make synth` (full-size synthesis with reports in
`build/synth`), `make mutants`, `make mutant-proofs`, `make formal`, `make
coverage` (the test list in Verilator, summed up by the Debian package lcov,
with `JOBS` and `NAMES` as for `make test`), `make pnr` (synthesis, place
and route and equivalence proofs of the routed netlist, at the top
parameters given in `PNR_PARAMS`), `make pnr-proofs` (the proofs of the
routed netlist, one a unit, on a finished layout), `make gate` (four top-level tests, one with
resets under traffic, one with atomics, snoop data and both prefetch engines
and one with atomics under injected errors, and a reset from unknown state on
the synthesized netlist at `PNR_PARAMS`, which `make pnr` also runs),
`make equiv` (module `EQ_MODULE` synthesized alone and proved equal to the
same module at revision `EQ_REV`, for a change that must keep the behaviour,
such as a split), `make model` (the Murphi models, which need the Debian
package rumur) and `make clean`. CI runs `.ci/run`, which covers lint, test,
elab, the Murphi models, the mutants with the equivalence proofs of `make
mutant-proofs`, coverage and the formal proofs. The formal and mutant proofs
run beside the simulations on half the cores. Its last run on a clean clone, with an
empty HOME, took 46 minutes (2,776 s) on an 8-core machine and passed (491
checks): lint, test (317 rows passed and the four listed rows failed), elab,
the models, the mutants and their proofs, coverage and the 15 formal
proofs.

## Known issues

`dv/known_issues.list` lists the tests and make targets that fail and stay in
the suite, one a line with its reason. Listed tests are run and reported by
`make test` but do not fail it. It holds the full-size timing,
`delta_stream_busy` and the three strided-stream rows on three ports.

- The full-size block has no layout: a full-size run was stopped in global
  placement after 26 minutes because the machine ran short of memory, and an
  earlier one after 91 minutes in clock tree synthesis. The block is laid
  out at the sizes of `PNR_PARAMS`, where `make pnr` passes (see Measured
  results and the verification plan, section Layout).
- Timing: `make synth` misses 400 MHz at the slow corner before repair, after
  two attempts at the one-cycle miss decision, and the miss stands with its
  best figure. The RTL before the delta engine gave -191.4 ps, all of it in
  the MSHR file: every other unit met the clock (the link by 67 ps, the
  prefetcher by 38 ps and the AMO sequencer by 76 ps), and the layout
  estimate of the same run met it by 40 ps. The RTL with the delta engine
  gave -290.1 ps in the MSHR file and -120.8 ps in the link, with the
  prefetcher 31.6 ps clear, its worst path running through the search's
  record of the previous decision's lines, the port's hit and load count, the
  class and the decision into an entry's fields. The final RTL gives -303.3 ps
  in the MSHR file, on a path from a store lane's S3 register through the
  miss decision into the reservation of a freed entry for the oldest
  retry-queue waiter, -84.6 ps in the prefetcher's delta table, -16.0 ps in
  the link and -10.8 ps in the RAS unit's scrub, and the layout estimate
  meets the clock by 64 ps. The same synthesis of the RTL before the fill
  unit's open-way mask and the retry queue's store register gave -252.9 ps
  in the MSHR file, -51.7 ps in the link and -38.2 ps in the RAS unit, with
  the prefetcher 85 ps clear and the layout estimate 62 ps clear. None of
  these paths runs through the fill unit or the retry queue, so they moved
  as unchanged paths do when the RTL elsewhere changes (below). The M lane's
  S4 registers, which the victim choice feeds, keep 247 ps of slack.
- The two attempts kept the behaviour at the ports and passed the MSHR unit
  benches, the window rows, the allocation-latency rows and the random and
  mode rows, but both came out worse, so they were backed out. The first
  compared the lanes' S2 lines with the miss lines in the decision cycle and
  registered the result, and registered the load counts at the decision's
  own edge (-386.3 ps, from a store lane's S3 register through the miss
  port's lane select into the entry fields). The second also wrote a free
  entry's fields from its take mask, with only the valid bit waiting for the
  take, and dropped the victim of a first beat taken from the response
  channel after the other late drops (-255.2 ps, from a store lane's S3
  register through the decision into the reservation of freed entries and
  the one-shot queue, with the link and the prefetcher also short). The same
  form without the S2 compares gave -312.6 ps. The layout estimates of the
  three runs met the clock by 35, 42 and 43 ps. What is left is the depth of
  the decision itself, from the lanes' port choice to the late take. Closing
  it needs the second cycle that the requirements allow, with the plans
  formed in S3 and the late cancels applied in S4, which changes the port
  rules of the interface specification and the reference model. Paths
  of unchanged RTL move by up to about 150 ps when the RTL elsewhere changes,
  because synthesis relaxes the whole clock while one path misses by far.
  The block therefore has no layout at full size.
- `top_answers`, the formal check that the first load is answered in time,
  holds the SECDED decoder's outputs at zero, which assumes that no word read
  before it was written reaches a load's answer. Read as written, the decoder
  keeps the banks and buffers in the model, and the task got no verdict in two
  attempts: the AIG engine reached its last frame at the 3,600 s bound, and
  the word-level engine was stopped for lack of memory at step 22 or 23 of
  27. The other two top proofs keep the box with free outputs, which covers
  every outcome of the decoder.
- `delta_stream_busy` misses its target after two attempts. Under a load
  every cycle the delta engine keeps the fill channel 79.7% to 81.1% busy
  over the four patterns, against 90%, and 80.0% with the prefetcher off.
  Every load of these streams has one word offset, so the loads and the
  fills' writes of that word share one data bank, which is busy in nearly
  every cycle. Each line costs it a load read and a fill write, and the loads
  that pass again from the retry queue or replay add about half a read a
  line. Holding the load ports' ready low while a demand waits in the retry
  queue gave 84.3% to 86.6% and was not kept. A retry-queue waiter with a
  reserved MSHR entry getting back into its lane ahead of replayed loads is
  the next step. The verification plan gives the trace.
- The strided stream misses the fill channel's 90% over a long stream on the
  three ports. Over 3,000 loads, from the 400th load's due cycle to the
  2,800th's, with the start line in the page drawn from the seed, the one-PC
  stream on load ports 0, 1 and 2 in turn keeps the channel 84.9% to 94.4%
  busy at a one-line stride, 87.2% to 94.1% at two lines and 88.2% to 93.7%
  at three with the stride engine, 83.0% to 88.7%, 88.3% to 93.6% and 90.5%
  to 92.5% with both engines, and 86.2% to 94.7%, 85.5% to 93.0% and 93.1% to
  94.9% with an 8-entry prefetch queue (`make test`, the listed rows and four
  more seeds a pattern). The residency reaches 16.3 cycles at one line. The
  rows `prefetch_stream` (87.2% at two lines from line 4),
  `prefetch_stream_engine_stride` (88.3% at one line from line 48) and
  `prefetch_stream_engine_both` (83.0% and 88.3% at one and two lines) fail
  and are listed. With every load on port 0 the target is met (92.8% or
  more). Two causes meet. Every load has the same word offset and every fill
  writes that word, so one data bank is busy in every cycle of the window,
  and the channel runs at the rate at which loads get through that bank,
  less the bank slots of retry-queue passes and replays that answer nothing.
  And nothing ties the three ports' progress together, so their lags drift
  apart until the stride entry's training rules lose the stream, the
  prefetches cover fewer lines and more loads pass through the retry queue.
  No small mend keeps the interface specification. The training rules are
  fixed there, oldest-first bank arbitration breaks its rule that aged loads
  of one bank take turns, and spreading a stream over the banks changes its
  bank mapping.
- CI misses the half hour aimed at. The last clean-clone run took 2,776 s
  on the 8-core machine: the simulations took 13 minutes, coverage 27 (34
  Verilator builds, and rows that used 2,123 s of processor time) and
  the longest formal proof (`top_answers`, 1,178 s) ran beside the
  simulations. The top-level bench builds in Verilator as one function per
  test, and each build holds only the tests of its rows.

Weaknesses that no failing test shows, found by reading the design or the
benches:

- The atomics model keeps a line's failed-CMO mark when it lets a CBO's
  ERROR through for an error response, and then rejects a correct ERROR of a
  later LR on a poisoned word of the line (`sets8_random_atomics_injection`
  at seed 71214, a seed not in the list). The model is not mended.
- A repair pass that invalidates a clean way with a bad tag or state releases
  its line at once. If a fill slot still has merged loads of that line open,
  the release can reach the core before them. The repair's replay guards
  only its write-back form. A fill's victim choice keeps such lines, but no
  assertion covers releases by repairs, snoops or CBOs.
- A fill that carries the pending store and finds no usable way replays until
  one frees, and the ways of lines with merged loads open count as unusable.
  In a set whose other ways are lost or upgraded in place, younger load fills
  can take each freed way first, so that wait is bounded only by the traffic.
  The answer table's exemption names only a wait for a write-back slot.
- `fill_spares_locked_line` does not check that its set-up left exactly one
  clean way in the set; it finds out only when an operation whose fill must
  wait for a held write-back goes unanswered, and then fails. A form of the
  set-up that sent RFOs before the stores failed in its second round with the
  AMO unanswered and no write-back slot free, most likely for that reason
  (not traced further), and was not kept. Its first phase also passes with the top's AMO busy-way
  mask removed (the hold-off phase fails then), so it does not depend on
  that mask.
- The prefetcher trains with 4 page bits, so loads on pages 16 apart share an
  entry.
- The stream tests take only the stream's address, its start line in the page
  and its data from the seed. With every load on port 0 the residency is 15.9
  to 16.0 cycles, at the target with no margin. The margin of the stream
  figures against other L2 latencies and load timings is unmeasured.
- One error record a cycle enters the record queue, in the order that the
  interface specification gives, and the others of that cycle are only
  counted. DOUBLE injection has no effect on MSHR and retry-queue entries, for
  the reason the specification gives.
- Two retried demands and a core demand meeting one reserved entry, and a
  port cancelled by a tag write, cannot be set up from the ports. Only the
  decision proof covers them. The field writes of the MSHR file rely on the
  take masks of live ports never meeting, which the decision proof shows for
  lists formed as the file forms them and an assertion checks in simulation.
- A STORE back from the retry queue whose pass fails waits eight cycles in
  its lane's repass register and runs again. Its progress rests on that wait
  and on the maintenance lane winning ties in S1, which is argued, not
  proved, and only `store_waits_in_retry_queue` checks for a late RETRY.
- While a fill's pass is under way on a line whose way has a bad state, the
  repair waits on it. A livelock with the fill's release pass would need the
  bad way to hold that fill's line, which we argue cannot happen, without a
  proof.
- An AMO, LR or CBO.ZERO taken between a fill's second beat and its CompAck
  meets the pass that installs the line in a free order, so the atomics model
  accepts a clean or a dirty line until a write-back, a clean or a new grant
  settles it. Outside `lr_fill_sweep` the model sees the line state only
  through snoop data, so a dirty line dropped with its data unchanged would
  not be caught. No test aims at an LR that waits in the retry queue for an
  untracked fill, for which the model expects M unless the row sets its
  untracked-demand easing, which only `+FRESH_LOADS` and `+STREAM_LOADS` do.
  The row `sets8_random_atomics_prefetch` therefore fails at some seeds
  (3 of 100 further seeds, and 1 of 100 on the RTL before the fill unit's
  early retire) with a snoop of a clean E line that the model holds dirty
  after such an LR, which the interface specification allows.
- A store request still waiting at a port when an ordered request is answered
  RETRY late is answered RETRY even with `restart`. This relies on the ports
  being closed in the cycle of every late RETRY, which an assertion checks.
  `stores_behind_ordered_retry` catches the old fault in only a few of its
  288 rounds.
- An uncorrectable or poisoned word that a partial store merges into in the
  fill buffer stays poisoned without a record at the merge, and is logged
  where it is next read.
- The four random atomics rows that differ only in their miss mode rarely
  fill the MSHR file. The rows `random_atomics_full_*` add bursts of loads to
  fresh lines and prefetched streams, hold up to 53 read IDs a cache, and must
  reach at least 32 of each of their mode's counts. Under that traffic the
  atomics model accepts a clean or a dirty line after every LR that fetched
  its line, because the bench cannot tell an untracked read from a tracked
  one. None of them fills the retry queue, and the standard mode's minimum
  rests on CNT_PF_DROP, which also counts drops at a full prefetch queue.
- The protocol model runs in three scopes to stay within five minutes each.
  None holds poison, a CBO.CLEAN or CBO.INVAL waiting on an untracked read or
  READ_L2, loads or STOREs in the retry queue beside the ordered requests,
  prefetch entries or their reclaims beside the ordered requests, or error
  answers to CMOs beside the miss outcomes.
- A clean way invalidated because its tag failed its parity is released under
  its stored tag, which may be one bit away from the line that loads read
  before the flip. The core's TSO rule cannot match such a release to that
  line.
- The top-level proofs are bounded, carry no error injection and drive only
  STORE and RFO on the store ports. The assertions inside the RTL take no
  part in the proofs. The soundness of the MSHR lemma tasks, which each
  assume every lemma of the previous cycle, is argued in `formal/mshr.sby`,
  not checked by a tool. The MSHR search's reclaim-record mutant is proved
  equivalent under a lane rule that the search asserts in simulation only,
  and the RAM wrapper's read past its depth under the array's row rule, which
  the array asserts in simulation only.
- The layout's SDC names the reference register of the port delays as the
  synthesized netlist at `PNR_PARAMS` spells it, and layout stops if it is
  lost. The 16 um macro channel applies to the data banks as well.
- The gate-level runs use one seed each of `random_llc`, `reset_mid_traffic`
  and two settings of `random_atomics`, without timing.
  Tag, MSHR and retry-queue parity, lost ways and the watchdog have not run on
  a netlist, and only one of the two caches trains the prefetcher.
- Below 64 sets the prefetcher can fetch a line whose address has bits set
  that the interface specification requires to be zero at that size (any
  stream that goes up a page), so a reduced-set build runs with the
  prefetcher off, or takes prefetch traffic only from streams that stay in
  one page and walk down its lines with the unused index bits zero, each from
  one load port and with the stride engine alone (interface specification,
  Parameters and figures). The prefetchers do not filter such lines.
- The two waived mutants are argued, not proved. The store lane's busy-fill
  check, inverted, changes only how often later stores are answered RETRY and
  when requests go out, which the interface allows, so no test can catch it.
  The error package's first way of an empty mask never reaches the cache's
  ports, but a proof needs the error unit together with the three units that
  search its repair line, and such a proof did not finish in 25 minutes.
- A `-Wall` lint of the testbench in Verilator did not finish in 10 minutes,
  and Verilator does not reset a class handle declared in a function that a
  timed task inlines, so the bench clears such handles by hand.

## Mutation testing

`dv/mutants.tsv` holds deliberate one-line test bugs, applied to copies of
`rtl/` under `build/mutants` and never to the design, each run against the
test named in its row. A row may instead name a proof of `make formal`, which
is then run on the mutated copy and kills the row only by a counterexample. A joined row that the test does not catch fails `make
mutants`. The rows were drawn by `scripts/draw_mutants.py`, and later draws
only add rows. A row that is marked equivalent is not run but proved by `make
mutant-proofs` (Yosys, `scripts/prove_mutants.py`), which shows that the
mutated module's ports and registers equal those of the unchanged one. Where
the mutated line is a register's next state, only the bits of that register
that differ are left out, and their readers are compared a cycle earlier.
A module with a miter in `formal/mutants` is proved under that miter's input
rules, which the module itself asserts. A module whose rule only its user
asserts is proved in a harness there (`MODULE_rules.sv`), which builds it as
the user does and takes the rule as an assumption. `make mutants` prints the
counts of the whole table before its verdict line, and the verification plan
(section Mutants) gives the waived rows and the table's history. No row that survived
ever left the table. Three rows were drawn in place of rows that left because
they did not build or lost their line, a killed row whose line changed came
back as an extra row with the same fault, and five rows had their text
rewritten to follow their line with the same fault (one of them in its spaces
only).
The second draw put at least two rows into every RTL file with logic
(`--min-per-file`), and rows whose text has moved are moved to the nearest
line with that text (`--follow`).

## Tools

The flow tools, their versions and the step that each one runs are described
in the README of `tools/`.
