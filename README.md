# Meadowlands-L1D

Meadowlands-L1D is a 48 KB, 12-way, 64-byte-line MESI level-one data cache for
a wide out-of-order RISC-V core with Ztso. It has three load ports, two store
ports, a 5-cycle load-to-use hit, SECDED data in eight 8-byte banks, and a
16-entry MSHR file that runs one of four miss policies chosen at run time. It
is written in SystemVerilog for ASAP7 at 400 MHz.

This is release 1.0 with a parallel miss decision. It has every feature of
the requirements, and no data corruption or hang is known in it. Two sign-off
figures are still missed: full-size timing at 400 MHz, and a clean layout with its
equivalence proof. They stand with their best figures and reasons under Known
issues.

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
  | tags,   | | 16 entries| | retry  | | stride | | AMO, LR/ |
  | PLRU,   | | 4 modes  | | queue  | | + PFQ  | | SC, CBO  |
  | SECDED  | +----+-----+ +--------+ +--------+ +----------+
  | banks   |      |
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
  from the oldest with the restart bit.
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
  that rotate across the load ports, and a 16-entry prefetch history table for
  useful and late counts.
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
`make synth` figures come from the design before the last change to the
error unit's repair, which adds a line compare to the repair's decision. The others come from the last run of their
target, and the layout and gate-level runs predate some later changes to the
RTL.

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| Load-to-use latency on a hit | 5 cycles | 5 cycles (`hit_latency`) | `make test` |
| Loads per cycle to different banks | 3 | 3.00 (`hit_bandwidth`) | `make test` |
| Load latency with a correctable error | at most 7 cycles | 6 cycles (`ecc_load_correctable`) | `make test` |
| Demand allocation with every entry held by prefetches | within 2 cycles of the tag result | 1 cycle, measured through the read header of one to three reclaiming demands (`reclaim_alloc_latency`), with every lane on a prefetch entry's line at 8 entries (`mshr8_reclaim_lanes_on_prefetches`), and checked in `unit_mshr_reclaim_burst` | `make test` |
| Fill channel busy on a strided stream, 15-cycle L2 | 90% | 93.6% at a one-line stride, 93.7% and 92.7% at two and three lines (`prefetch_stream`) | `make test` |
| TSO store stream committing as write hits | every store after warm-up | 100% (`tso_store_stream`) | `make test` |
| Request headers per cycle | 1 | 1.00 (`header_rate`) | `make test` |
| Fill-buffer residency per line | 8 lines cover one line per two cycles | 13.5 cycles (`fill_stream`) | `make test` |
| Worst setup slack at 400 MHz, slow corner, before repair | 0 ps or more | -291 ps (known issue) | `make synth` |
| Worst setup slack of the layout estimate (FLOW-040 in the synthesis report) | 0 ps or more | +72 ps | `make synth` |
| Cells and area, full size | | 559,385 cells, 104,179 um2 | `make synth` |
| Layout at the sizes of `PNR_PARAMS`: nets routed, router violations | every net, none | nets left unrouted, 1,357 router violations, no antenna violation (known issue) | `make pnr` |
| Layout: worst setup and hold slack, WC and BC | 0 ps or more | not reported, since nothing was extracted (known issue), -3.7 ps setup after global routing | `make pnr` |
| Routed netlist equal to the RTL, unit by unit | every unit proved | no routed netlist; after clock tree synthesis all twelve units were refused, and on the synthesized netlist ten units were proved and `mdl_mshr` and `mdl_pipe` gave no answer in 900 s (known issue) | `make pnr`, `make pnr-proofs` |
| Synthesized netlist at the layout's parameters | one top-level test passes, and every control output is known after a reset from x | `random_llc` and `reset_mid_traffic` pass with the RTL's counts, no unknown output in 64 cycles after reset (also at full size) | `make gate` |
| Line and branch coverage of `rtl/` | 90% each, every cover point hit | 99.7% of lines and 99.4% of branches over 215 of the 216 rows (one listed known issue), all 40 cover points hit | `make coverage` |
| Formal proofs at 2 sets and 4 MSHR entries | every proof passes | 15 of 15 pass (the three top-level proofs bounded at 16, 24 and 28 cycles), longest 1,999 s on a loaded machine | `make formal` |
| Mutants killed | 30, at most 2 waived | 113 rows: 103 killed, 5 proved equivalent, 4 waived, 1 survived (known issue) | `make mutants`, `make mutant-proofs` |

The formal proofs (`make formal`, fifteen proofs at 2 sets and 4 MSHR
entries, two of them the miss decision against its serial form at 4 and 16
entries) and the Murphi models (`make model`: the protocol model in two
scopes, one with the AMO lock, the LR hold-off and the CMOs, and the pipeline
model) run in CI. The layout (`make pnr`) is outside CI, and its results are
given in the verification plan. The properties of the proofs also run as
concurrent assertions in the `props_*` rows of the test list.

## Layout

`make pnr` synthesizes the design with the twelve units kept as modules,
lays it out under the stock OpenROAD-flow-scripts flow from `syn/config.mk`
and `syn/constraints.sdc`, checks the routed layout (`tools/pnr_check.py`) and
proves the routed netlist equal to the RTL one unit at a time (`make
pnr-proofs`). The macros are placed by `syn/macro_placement.tcl` in spines,
two columns back to back with their pins facing out and an 8 um channel in
front of every pin edge, and the data banks sit mid-core beside the lanes. The full design has about 550,000 cells, far more than the
flow can take in reasonable time, so we lay it out whole at reduced sizes,
which are set by `PNR_PARAMS` in the Makefile:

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
design grows (342,234 cells at 2 sets). Even at these sizes synthesis gives
332,913 cells, because most of the logic sits in parts that no parameter
scales: the fill, write-back and snoop buffers, the lanes and the link's ID
table.

Every port has a minimum and a maximum delay in the SDC, against a virtual
copy of the clock that layout keeps at the clock tree's insertion delay, so
that a port delay counts from the edge that the registers see. The reset (`rst_ni`)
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
under `build/test`, and ends with a line such as `179 passed, 0 failed`. A line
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
routed netlist, one a unit, on a finished layout), `make gate` (two top-level tests, one with
resets under traffic, and a reset from unknown state on the synthesized
netlist at `PNR_PARAMS`, which `make pnr` also runs),
`make equiv` (module `EQ_MODULE` synthesized alone and proved equal to the
same module at revision `EQ_REV`, for a change that must keep the behaviour,
such as a split), `make model` (the Murphi models, which need the Debian
package rumur) and `make clean`. CI runs `.ci/run`, which covers lint, test,
elab, the Murphi models, the mutants with the equivalence proofs of `make
mutant-proofs`, coverage and the formal proofs. The formal and mutant proofs
run beside the simulations on half the cores. Its last run on a clean clone
(358 checks passed) took 53 minutes on an 8-core machine that was running a
second CI run for most of that time, so it was not timed alone.

## Known issues

`dv/known_issues.list` lists the tests and make targets that fail and stay in
the suite, one a line with its reason. Listed tests are run and reported by
`make test` but do not fail it. It holds the layout and one test.

- `make pnr` fails at the sizes of `PNR_PARAMS`. In the last run (macro
  spines with pin channels, ports on the virtual clock, units kept as
  modules) detailed routing stopped with nets unrouted and 1,357 violations,
  1,289 of them at the west pin edge of the prefetcher's register-file spine,
  so nothing was extracted and no corner slack was reported. The worst setup
  slack was -3.7 ps after global routing. Clock tree synthesis inserted 69,979
  hold buffers, more than the 54,119 of the earlier flat layout, because one
  latency of the virtual clock (252 ps from BC, 463 ps from WC) spans both
  corners. The router moved logic across the units' ports, so the
  equivalence checker refused every unit of the netlist after clock tree
  synthesis. On the synthesized netlist ten units were proved equal and
  `mdl_mshr` and `mdl_pipe` gave no answer in 900 s. The best earlier figure
  was 1,205 router violations with every net routed. That run had a 10 um
  macro halo and the flat flow. A full-size layout under the stock config was
  stopped after 91 minutes in clock tree synthesis, so the reduced sizes stand.
  The layout figures come from a run that was resumed from detailed
  placement, and the hook that keeps the units' ports has not yet been
  through a layout run.
- The prefetched stream has little margin over its 90% target (92.7% at a
  three-line stride, 93.6% at one line). Its loads all use one data bank,
  which its fills also write, so that bank is nearly full at one line per
  two cycles, and each page crossing restarts the prefetcher's run. The
  figure holds only with forced prefetch slots every other cycle, which can
  lower each load port's ready in one cycle of six.
- Timing: `make synth` misses 400 MHz by 291 ps at the slow corner before
  repair, and the layout estimate of the same run meets it by 72 ps. The
  three-port miss decision is now parallel: each port is classified alone
  from registered S2 results, ports that meet on a line are settled by a
  registered same-line matrix, and each port takes the candidate or slot at
  its rank in lists formed from registered state. That removed the serial
  port-to-port counts, but the late qualifiers (a lane's cancel, the store
  lanes' hold, a victim lost to a first beat or the issue's choice) still gate
  the take, and the take still selects the fields written into the entries.
  The worst path runs from a store lane's S3 register through the take into
  the entry fields written on a take (about 60 levels). The first parallel
  version measured -261 ps. The fixes for the verifier's cases (a first beat
  keeping its entry from the cycle the link takes it) moved the late signals
  deeper, and the same RTL measured -392 ps before the ports were timed on a
  virtual clock and -291 ps after. The main branch before the
  change measured -239 ps with the serial decision, which exceeded the
  untracked-ID limit and reclaimed an entry whose first beat arrived in the
  decision cycle. In the same run the link's ID update (-30 ps), the
  prefetcher's training write (-28 ps) and the AMO sequencer (-24 ps) also
  miss. Paths of unchanged RTL move by up to about
  150 ps when the RTL elsewhere changes, because synthesis relaxes the whole
  clock while one path misses by far. The block therefore has no layout at
  full size.
- `window_reclaim_victim_lost` fails in one setup: when a demand's S3 is one
  cycle before the first prefetch's header leaves, the demand sends an
  untracked read instead of reclaiming the other, unsent prefetch entry,
  which the specification's example reclaims while the header waits for its
  credit. The specification does not say whether that cycle still counts as
  waiting.
- Mutants: four rows of `dv/mutants.tsv` are waived, against the two that the
  requirements allow. The store lane's check for a line whose fill is in
  progress, inverted, misses a lone busy fill slot of odd index, and no test
  has shown a change at the ports. A read past the depth of the RAM wrapper's
  flop build and the default way of an empty mask are never reached by the
  design. The miss decision's default wait ID is caught by the decision proof
  (`mshr_decide_4`), which the mutant runner does not run, and no simulation
  shows it. One row survives and stays out of CI: the MSHR search's reclaim
  record of miss port 0 forced on, which would need a lane whose entry is
  freed between its S2 search and S3 decision. Each row gives its reason in
  full.
- CI misses the half hour aimed at. A clean-clone run took 53 minutes on a
  loaded 8-core machine, and it has not been timed alone. Earlier, alone, coverage took about 17 minutes and the
  whole run 44, before the model runs and 77 more mutant rows joined. The
  top-level bench builds in Verilator as one function per test, and each
  build holds only the tests of its rows.

Weaknesses that no failing test shows, found by reading the design or the
benches:

- The prefetcher trains with 4 page bits, so loads on pages 16 apart share an
  entry, and the stream figures come from one seed with about 3% margin.
- One error record a cycle enters the record queue, in the order that the
  interface specification gives, and the others of that cycle are only
  counted. DOUBLE injection has no effect on MSHR and retry-queue entries, for
  the reason the specification gives.
- A lane cancelled in S3 by a tag write still holds its miss port for that
  cycle, and an RFO that loses its port to it is dropped and counted in
  CNT_PF_DROP. The interface specification does not cover that case.
- The MSHR unit bench and the MSHR proof tie the inputs that carry a first
  response beat to zero, so only the top-level tests exercise the beat's
  exclusion from reclaim.
- Two retried demands and a core demand meeting one reserved entry, and a
  port cancelled by a tag write, cannot be set up from the ports. Only the
  decision proof covers them.
- The atomics model accepts either a clean or a dirty line after an LR that
  may have used an RFO's read.
- A partial store merged in the fill buffer corrects the old word without an
  error record. The installed word is logged when it is next read.
- The protocol model runs in two scopes to stay within five minutes each, and
  neither holds a CBO waiting on an untracked read or READ_L2, an AMO whose
  line request waits in the retry queue, error answers to untracked reads,
  CBO.ZERO, illegal AMO forms or poison.
- A clean way invalidated because its tag failed its parity is released under
  its stored tag, which may be one bit away from the line that loads read
  before the flip. The core's TSO rule cannot match such a release to that
  line.
- The top-level proofs are bounded, carry no error injection and drive only
  STORE and RFO on the store ports. The SECDED decoder is a black box with
  free outputs in `top_copies` and `top_loads`, and with outputs held at zero
  in `top_answers`. With the decoder read as written, the answer check ran
  past its bound on a loaded machine. The soundness of the MSHR lemma tasks,
  which each assume every lemma of the previous cycle, is argued in `formal/mshr.sby`, not checked by a tool.
- The gate-level runs use one seed of two tests, without timing, snoop data,
  errors, atomics or prefetches.
- The waiver of the store lane's busy-fill mutant is argued from tests, not
  proved.
- Synthesis results moved by up to about 150 ps between runs on the same RTL
  while the machine was loaded, so the timing figures carry that spread.
- After the AMO sequencer and the store lane were split into modules,
  full-size synthesis gives `u_amo` a worst slack of -132 ps and `u_pipe` one
  of +72 ps, against -37 ps and +95 ps for the same run of the design before
  the split, and 557,782 cells against 552,776. The split modules are proved
  equal to the old ones (`make equiv`), each synthesizes alone to the same
  cells, area and slack as before, and a rerun of the old design gave the
  same figures again, which points to the order in which synthesis meets the
  gates of the changed text rather than to the logic. The link gains 6
  registers in the same run without any change to its RTL.
- A `-Wall` lint of the testbench in Verilator did not finish in 10 minutes,
  and Verilator does not reset a class handle declared in a function that a
  timed task inlines, so the bench clears such handles by hand.

## Mutation testing

`dv/mutants.tsv` holds deliberate one-line test bugs, applied to copies of
`rtl/` under `build/mutants` and never to the design, each run against the
test named in its row. A joined row that the test does not catch fails `make
mutants`. The rows were drawn by `scripts/draw_mutants.py`, and later draws
only add rows. A row that is marked equivalent is not run but proved by `make
mutant-proofs` (Yosys, `scripts/prove_mutants.py`), which shows that the
mutated module's ports and registers equal those of the unchanged one. Where
the mutated line is a register's next state, only the bits of that register
that differ are left out, and their readers are compared a cycle earlier.
The second draw put at least two rows into every RTL file with logic
(`--min-per-file`), and rows whose text has moved are moved to the nearest
line with that text (`--follow`).

## Tools

The flow tools, their versions and the step that each one runs are described
in the README of `tools/`.
