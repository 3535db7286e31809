====================================
Meadowlands-L1D verification plan
====================================

The cache is verified against one transaction-level reference model, written
from the interface specification (Meadowlands-L1D interface specification)
without reading the RTL. It is a SystemVerilog golden memory of 8-byte words
with TSO store order per core and MESI state per cache and line. The top-level
testbench (``dv/tb``) is module-based SystemVerilog. It has bus-functional
models for the load and store ports, a TLB, a home node with memory that keeps
every home node obligation of the specification, and APB. It runs one or two
cache instances on one home node. The hardest units also have testbenches of
their own under ``dv/unit``. Expected values always come from the reference
model or from an independent model in the testbench, never from the design.

The prefetcher has a model of its own in the testbench (``dv/tb/mdl_tb_pf.sv``),
written from the interface specification (section Prefetcher). It is fed with
every load accepted at the ports and the cycle of its acceptance, so it
predicts every line that reaches the prefetch queue, and every training-queue
drop. Where the lanes have no source other than the ports (idle lanes, or ports
busy with hits), it also predicts the cycle in which each line is taken, every
forced slot and its port, and the queue's full and stale drops. The miss-mode
trace feeds the lines it takes into its model of the mode table in the order of
their tag results.

The model has both engines and follows PF_CTRL.ENGINE, so it predicts the
lines of each engine, which engine sends them, and CNT_PF_STRIDE_LINES and
CNT_PF_DELTA_LINES. A training load's entries are updated in the cycle after it
leaves the training queue, under the PF_CTRL of that cycle. The top parameter
PF_DELTA_ENTRIES is a parameter of the bench (default 128). With
``+PF_ENGINE=N`` the bench writes ENGINE N to PF_CTRL after every reset, and
every PF_CTRL write of a test keeps that engine unless the test names another,
so any prefetcher test can run under either engine or both. Every check of the
prefetcher's counters also compares the two line counters with the model's.

Every test runs with the design's assertions on, and with these checkers on the
ports in every test:

- exactly one response per accepted load and store request, on its own port;
- every load value legal under the rule of Where requests meet, and every
  load answered after a release of its line not older than the release;
- at most one outstanding read per line and cache on the link, and no ID used
  twice;
- every Data response acknowledged once, after its loads were answered;
- handshake rules (valid held with a stable payload until ready) and credit
  counts on all four link channels;
- at most one writable copy of a line across the caches;
- the store order seen by the other cache equal to the issuing core's order.

Make targets
============

.. list-table::
   :header-rows: 1
   :widths: 20 55 25

   * - Target
     - What it runs
     - In CI
   * - ``make lint``
     - Verilator ``-Wall`` and slang on every shipped configuration
     - yes
   * - ``make test``
     - unit tests and every row of ``dv/tests.list`` on fixed seeds
     - yes
   * - ``make elab``
     - synthesis reads the design and finds no latch, loop, undriven or
       multiply driven net
     - yes
   * - ``make formal``
     - SymbiYosys proofs at 2 sets and 4 MSHR entries
     - yes
   * - ``make coverage``
     - line and branch coverage in Verilator with the cover points below,
       90% target
     - yes
   * - ``make mutants``
     - the 130 one-line RTL faults of ``dv/mutants.tsv``
     - yes, the rows marked joined
   * - ``make mutant-proofs``
     - equivalence proofs of the mutant rows marked equivalent, in Yosys (in
       a harness of ``formal/mutants`` where the module's user asserts its
       input rule) or, for a module with a miter there, in SymbiYosys
     - yes
   * - ``make model``
     - the two Murphi models in ``dv/model``, the protocol model in three
       scopes
     - yes
   * - ``make synth``
     - full-size synthesis and timing at 400 MHz
     - no
   * - ``make pnr``
     - layout, routing and equivalence
     - no
   * - ``make gate``
     - four top-level tests on the synthesized netlist, one with resets
       under traffic, one with atomics, snoops and both prefetch engines and
       one with atomics under injected errors, and a reset from unknown
       state, at the layout's parameters (also run by ``make pnr``)
     - no
   * - ``make equiv``
     - one module synthesized alone and proved equal to the same module at
       another revision (``EQ_MODULE``, ``EQ_REV``)
     - no

``make test`` prints one line ``FIGURE <name> <value> <unit>`` per measured
figure.

Targets
=======

A target is never rewritten from a result. A missed target goes into the
known-issues list (``dv/known_issues.list``) with its reason.

.. list-table::
   :header-rows: 1
   :widths: 32 28 28 12

   * - Target (from the requirements)
     - Figure
     - Test
     - Make target
   * - Load-to-use on a hit, 5 cycles
     - ``hit_latency`` = 5 cycles
     - ``hit_latency``
     - test
   * - Three loads a cycle to three banks
     - ``loads_per_cycle`` = 3
     - ``hit_bandwidth``
     - test
   * - A correctable error costs at most 2 cycles
     - ``ecc_correctable_latency`` <= 7 cycles
     - ``ecc_load_correctable``
     - test
   * - Bank conflicts replay in bounded time
     - ``bank_conflict_worst_latency``
     - ``bank_conflict``
     - test
   * - A demand allocates within 2 cycles of its tag result
       with every entry held by a prefetch
     - ``demand_alloc_latency_all_prefetch`` <= 2 cycles,
       ``reclaim_extra_latency``
     - ``reclaim_alloc_latency``, ``mshr8_reclaim_alloc_latency``,
       ``reclaim_three``, ``mshr8_reclaim_three``, ``window_reclaim_lane_hit``,
       ``mshr8_reclaim_lanes_on_prefetches``, ``window_reclaim_victim_beat``,
       ``mshr8_window_reclaim_victim_beat``, ``reclaim_alloc_beat_sweep``,
       ``mshr8_reclaim_alloc_beat_sweep``, ``mshr24_reclaim_alloc_beat_sweep``
     - test
   * - Fill channel at least 90% busy at one line per two
       cycles against a 15-cycle L2, with the fill-buffer residency within
       16 cycles. A prefetched stream has 3,000 loads, starts at a line of
       its page drawn from the seed, and is measured over the 4,800 cycles
       that follow its first 400 loads.
     - ``fill_channel_busy``, ``fill_channel_busy_stride_128``,
       ``fill_channel_busy_stride_192`` and
       ``fill_channel_busy_port0_stride_<stride>`` >= 90 %,
       ``prefetch_stream_<stride>_residency`` and ``fill_buffer_residency``
       <= 16 cycles
     - ``prefetch_stream``, ``pfq8_prefetch_stream``,
       ``prefetch_stream_engine_stride``, ``prefetch_stream_engine_both``,
       ``prefetch_stream_port0_<stride>``,
       ``prefetch_stream_both_port0_<stride>``, ``fill_stream``
     - test
   * - Delta streams from one PC, one load every four cycles against a
       15-cycle L2: at least 90% of the loads after the first 64 find their
       line present or in flight for a prefetch, page crossings included
     - ``delta_stream_<pattern>_covered`` >= 90 %
     - ``delta_streams``
     - test
   * - The same streams with a load offered every cycle keep the fill
       channel at least 90% busy
     - ``delta_stream_busy_<pattern>`` >= 90 %
     - ``delta_stream_busy``
     - test
   * - One request header a cycle
     - ``headers_per_cycle_three_loads`` = 1
     - ``header_rate``
     - test
   * - A TSO store stream commits as write hits after
       warm-up
     - ``store_stream_hit_rate`` = 100 %
     - ``tso_store_stream``
     - test
   * - Random traffic against a 60-cycle LLC: never two
       requests for one line, every load the model's value
     - checkers above, no error
     - ``random_llc``, ``random_start_llc``, ``random_llc_delta``,
       ``random_llc_both``
     - test
   * - Two caches on one home node pass random shared-line
       traffic
     - checkers above, no error
     - ``two_cache_hot``, ``two_cache_llc``,
       ``two_cache_backpressure``
     - test
   * - Each mode's request stream and counters equal the
       model's on a shared trace, prefetches included
     - request log and counters against the
       model
     - ``mode_trace_counters``,
       ``mshr8_mode_trace_counters``,
       ``mshr24_mode_trace_counters``,
       ``mode_trace_counters_delta``, ``mode_trace_counters_both``,
       ``random_modes``, ``two_cache_modes``
     - test
   * - Atomics and maintenance: directed and random tests,
       including a snoop between LR and SC
     - checkers above, the sequencer's model, shared AMO
       counters equal to their increments
     - ``amo_ops``, ``lr_sc``, ``lr_holdoff``,
       ``cbo_states``, ``random_atomics_*``
     - test
   * - Injection campaign: no silent corruption, no hang,
       records equal the model's
     - checkers above, error records
     - ``injection_campaign``, ``injection_campaign_queues``,
       ``random_errors``, ``two_cache_errors``
     - test
   * - Single writer and no deadlock for two caches,
       transient states, AMO locks, LR hold-offs and CMOs included
     - model verdicts
     - ``protocol.m``, ``pipeline.m``
     - model
   * - Invariants proved at 4 MSHRs and 2 sets
     - proof verdicts
     - ``formal/``
     - formal
   * - 400 MHz at the slow corner
     - worst setup and hold slack >= 0
     - full-size design
     - synth, pnr
   * - Layout at the reduced sizes of ``PNR_PARAMS``: every net
       routed, no router DRC violation
     - wiring check, router violation count
     - layout
     - pnr
   * - No negative setup or hold slack at WC and BC, with
       separate minimum and maximum delays on every port
     - worst slack of each corner after extraction
     - layout
     - pnr
   * - Routed netlist equal to the RTL
     - equivalence verdict
     - layout
     - pnr
   * - 90% of lines and branches, every cover point
     - coverage report
     - all tests
     - coverage
   * - 30 mutants, at most two waived
     - mutant table
     - the test named in each row
     - mutants
   * - A load waits at most one cycle for a forced prefetch
       slot, and a port's ready falls in at most one cycle
       of any 6 (interface specification, section
       Prefetcher)
     - ``prefetch_port_<port>_longest_wait`` <= 1 cycle
     - ``prefetch_port_wait``,
       ``pfq8_prefetch_port_wait``, ``delta_prefetch_port_wait``,
       ``both_prefetch_port_wait``
     - test

A load of a delta stream counts as covered when it hit in t+5, or when a read
of its line was sent before the load could have sent its own. The earliest
cycle of a demand's own read is taken from the stream's first load, which
misses on a fresh line. A prefetch whose entry was allocated before the load
but whose header left later is therefore not counted, so the figure errs low.

The other figures are printed for diagnosis and carry no target. A figure
name with ``<stride>`` is printed once per stride of the stream (64, 128 and
192 bytes) and once more, as ``three_ports``, for the stream unrolled over the
three load ports. ``<port>`` is a load port, 0 to 2. ``<pattern>`` names a
delta pattern by its steps in lines: ``1_2``, ``1_1_2``, ``1_1_1_2`` and
``3_m1_2`` (for +3 -1 +2).

.. list-table::
   :header-rows: 1
   :widths: 38 20 42

   * - Figure
     - Test
     - Measures
   * - ``response_channel_data_busy``
     - ``fill_stream``
     - Data beats per cycle of a dense load stream, in percent
   * - ``fill_buffer_residency``
     - ``fill_stream``
     - cycles a line stays in the fill buffer
   * - ``fill_channel_busy_stride_128``,
       ``fill_channel_busy_stride_192``
     - ``prefetch_stream``
     - ``fill_channel_busy`` at strides of two and three lines
   * - ``fill_channel_busy_port0_stride_<stride>``
     - ``prefetch_stream_port0_<stride>``
     - ``fill_channel_busy`` with every load of the stream on load port 0
   * - ``fill_channel_busy_three_ports``
     - ``prefetch_stream``
     - ``fill_channel_busy`` for a loop unrolled three times, three loads in
       one cycle every six cycles, one PC and one word per port
   * - ``prefetch_port_<port>_loads_per_cycle``
     - ``prefetch_port_wait``
     - loads accepted per cycle with every port busy with hits
   * - ``prefetch_port_miss_<port>_loads_per_cycle``,
       ``prefetch_port_miss_<port>_longest_wait``
     - ``prefetch_port_wait``
     - the same core over lines that miss, where the lanes' other sources
       also hold the ports
   * - ``prefetch_port_forced_cycles``
     - ``prefetch_port_wait``
     - forced prefetch cycles of the busy-port phase
   * - ``prefetch_reset_<round>_first_accept``
     - ``prefetch_reset``
     - cycles from the end of reset to the acceptance of the load waiting
       for it
   * - ``random_prefetch_lines_offered``
     - ``random_prefetch``
     - lines the model offered to the prefetch queue
   * - ``delta_stream_<pattern>_covered_stride``
     - ``delta_streams``
     - ``delta_stream_<pattern>_covered`` for the same stream under the
       stride engine
   * - ``delta_stream_busy_<pattern>_stride``,
       ``delta_stream_busy_<pattern>_off``
     - ``delta_stream_busy``
     - ``delta_stream_busy_<pattern>`` under the stride engine, and with
       ENABLE clear
   * - ``delta_swapped_<pattern>_covered``,
       ``delta_swapped_<pattern>_moved``
     - ``delta_swapped``
     - the covered share of the stream with swapped training loads, and the
       loads that were moved
   * - ``delta_reset_<round>_first_accept``
     - ``delta_reset``, ``both_delta_reset``
     - cycles from the end of reset to the acceptance of the load waiting
       for it
   * - ``mode_trace_<mode>_useful``,
       ``mode_trace_<mode>_late``
     - ``mode_trace_counters``
     - CNT_PF_USEFUL and CNT_PF_LATE of the trace in each mode, equal to the
       model's. The test fails if either is 0.
   * - ``prefetch_stream_<stride>_start_line``
     - ``prefetch_stream``
     - the line of the page at which the stream starts, 0 to 63
   * - ``prefetch_stream_<stride>_useful``,
       ``prefetch_stream_<stride>_late``
     - ``prefetch_stream``
     - CNT_PF_USEFUL and CNT_PF_LATE after the stream
   * - ``prefetch_stream_<stride>_untracked``,
       ``prefetch_stream_<stride>_dropped``
     - ``prefetch_stream``
     - CNT_UNTRACKED and CNT_PF_DROP after the stream
   * - ``headers_per_cycle_one_load``
     - ``header_rate``
     - read headers a cycle with one miss a cycle
   * - ``store_stream_retried``
     - ``tso_store_stream``
     - stores answered RETRY at least once, in percent
   * - ``store_stream_writebacks``
     - ``tso_store_stream``
     - WRITE_BACK headers sent under the stream
   * - ``miss_read_latency``,
       ``three_miss_last_read_latency``
     - ``reclaim_three``
     - cycles from acceptance to the read header of the first and the third
       of three misses with free entries, the baseline of
       ``reclaim_extra_latency``
   * - ``release_sweep_snoop_rounds_straddled``
     - ``release_after_old_loads``
     - SnpUnique rounds with loads answered on both sides of the release
   * - ``release_sweep_eviction_rounds``,
       ``release_sweep_eviction_rounds_straddled``
     - ``release_after_old_loads``
     - eviction rounds, and those with loads on both sides of the release
   * - ``untracked_rfo_data_latency``
     - ``adopt_in_decision_cycle``
     - cycles from an RFO's acceptance to its first Data beat
   * - ``amo_snoop_rounds_snoop_first``,
       ``amo_snoop_rounds_amo_first``
     - ``amo_lock_snoop``
     - rounds of the sweep in which the snoop took the line before the AMO
       or CBO.ZERO held it, and rounds in which it waited for the lock
   * - ``amo_reset_rounds_in_flight``,
       ``cbo_reset_rounds_in_flight``
     - ``amo_reset``, ``cbo_reset``
     - rounds in which reset fell before the request was answered
   * - ``cbo_behind_read_rounds``
     - ``cbo_races``
     - CBO.FLUSH and CBO.INVAL rounds whose line's read was sent before the
       CMO, so the fill was installed and then invalidated
   * - ``lr_snoop_sweep_sc_failed``
     - ``lr_snoop_sweep``
     - rounds without the hold-off in which the snoop broke the reservation
   * - ``lr_fill_sweep_before_first_beat``,
       ``lr_fill_sweep_between_beats``,
       ``lr_fill_sweep_before_compack``,
       ``lr_fill_sweep_after_compack``
     - ``lr_fill_sweep``
     - rounds whose LR was taken before the fill's first beat, between its
       beats, from its second beat to its CompAck, and after the CompAck
   * - ``lr_fill_sweep_before_compack_dirty``,
       ``lr_fill_sweep_retried``
     - ``lr_fill_sweep``
     - rounds taken between the second beat and the CompAck that left the
       line dirty, and rounds whose LR was answered RETRY first
   * - ``random_atomics_sc_passed``,
       ``random_atomics_sc_failed``
     - ``random_atomics_*``
     - SCs that succeeded and failed under random traffic
   * - ``random_atomics_stride_lines``,
       ``random_atomics_delta_lines``,
       ``random_atomics_data_snoops``
     - ``random_atomics_prefetch``, ``sets8_random_atomics_prefetch``
     - lines that each engine of cache 0 sent, by the model, and snoop
       responses with data from either cache
   * - ``random_atomics_reclaims``,
       ``random_atomics_untracked_reads``
     - ``random_atomics_prefetch``, ``sets8_random_atomics_prefetch``
     - CNT_RECLAIM and CNT_UNTRACKED of cache 0 at the end of the run, to
       show how much of the Reclaim path the run reached
   * - ``random_atomics_events_<class>``
     - ``random_atomics_injection*``, ``sets8_random_atomics_injection``
     - the error counter of each record class (``correctable`` to
       ``poison_out``), summed over both caches at the end of the run. The
       counters restart at each reset, so they count the events after the
       last one.
   * - ``load_miss_data_latency``
     - ``store_meets_install``, ``window_miss_meets_retire``
     - cycles from a load miss's acceptance to its first Data beat, the
       centre of the swept offsets
   * - ``free_entry_read_latency``
     - ``reclaim_alloc_latency``, ``window_reclaim_lane_hit``
     - cycles from acceptance to the read header of a miss with a free entry
   * - ``demand_alloc_latency_lane_hit``
     - ``window_reclaim_lane_hit``
     - worst allocation of a reclaiming demand after its tag result, with
       other lanes hitting the reclaimed entry's line
   * - ``demand_alloc_latency_lanes_on_prefetches``
     - ``mshr8_reclaim_lanes_on_prefetches``
     - worst allocation of a reclaiming demand after its tag result, with the
       other four lanes on lines of the prefetch entries
   * - ``demand_alloc_latency_victim_beat``
     - ``window_reclaim_victim_beat``, ``mshr8_window_reclaim_victim_beat``
     - the same, with the first victim's first Data beat swept across the
       decision
   * - ``victim_beat_sweep_first``, ``_last``
     - ``window_reclaim_victim_beat``, ``mshr8_window_reclaim_victim_beat``
     - the earliest and latest demand S3 of that sweep, from the first beat.
       The sweep must put the S3 on the beat with and without merges.
   * - ``demand_alloc_latency_beat_sweep``
     - ``reclaim_alloc_beat_sweep``, ``mshr8_reclaim_alloc_beat_sweep``,
       ``mshr24_reclaim_alloc_beat_sweep``
     - worst allocation of three reclaiming demands of one cycle after their
       tag result, with the lowest reclaimable entry's first beat swept across
       the decision
   * - ``beat_sweep_timed_rounds``
     - ``reclaim_alloc_beat_sweep`` and its 8- and 24-entry rows
     - rounds of that sweep in which the latency is checked
   * - ``plan_follower_sweep_first``, ``_last``
     - ``window_cancelled_plan_follower`` and its 8- and 24-entry rows
     - the earliest and latest S3 of the cancelled demand, from the tag write
       or the victim's first beat
   * - ``window_rfo_misses_dropped``
     - ``window_rfo_misses``
     - RFOs that sent nothing, each allowed and counted
   * - ``store_meets_uninstalled_fill_rounds``
     - ``store_meets_uninstalled_fill``
     - rounds in which the probed fill was released without an install
   * - ``cmo_ids_reused``
     - ``cmo_ids_reused``
     - CMOs sent on an ID that an earlier CMO had used
   * - ``cbo_read_passes_worst_cycles``
     - ``cbo_read_passes``
     - worst cycles from a load of another line to its read header while a
       read of the CBO's line is held
   * - ``reset_first_load_accept_round_<n>``
     - ``reset_with_misses_in_flight``
     - cycles from the end of reset to the acceptance of the load presented
       in the first cycle
   * - ``partial_store_bank_loss_rounds``
     - ``partial_store_bank_loss``
     - rounds in which the partial store on port 1 lost its bank
   * - ``reclaim_sweep_header_first``, ``_last``,
       ``reclaim_sweep_beat_first``, ``_last``
     - ``window_reclaim_sweep``
     - the earliest and latest demand S3 of the sweep, from the prefetch's
       header or first beat. Each sweep must span its event.
   * - ``wb_ack_sweep_first``, ``_last``
     - ``window_wb_ack_release``
     - the same from the WbAck to the load's S3
   * - ``adopt_sweep_first``, ``_last``,
       ``adopt_sweep_credits_held_first``, ``_last``
     - ``window_adopt_untracked``
     - the same from the untracked read's header to the load's S3
   * - ``window_eviction_rounds_written_back``
     - ``window_miss_meets_eviction``
     - rounds in which the swept line was the victim and was written back
   * - ``repair_delay_under_fill_stream``
     - ``repair_under_fill_stream``
     - cycles a fill stream adds to a repair, over a single fill

The allocation of an MSHR entry is not seen at the ports, so
``demand_alloc_latency_all_prefetch`` is measured through the read it sends.
A miss with a free entry is written at the S3/S4 edge, one cycle after its S2
tag result (Meadowlands-L1D microarchitecture, section Pipeline). A demand
that reclaims is counted as that one cycle plus the delay of its read header
over the free-entry read header, both from acceptance, for one, two and three
demands in a cycle. The worst round is printed.

Features and rules
==================

Each row names a feature or rule of the interface specification and the tests
that cover it. A test that exists but fails on the current design is marked
known issue and stands in ``dv/known_issues.list``.

Load path
---------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Hit in t+5 on every port and bank, every size, offset and sign
     - ``hit_latency``
   * - Three loads a cycle, bank conflicts replay, a load replays at most four
       times
     - ``hit_bandwidth``, ``bank_conflict``
   * - Correctable word answered corrected in t+6, next lane op replays
     - ``ecc_load_correctable``
   * - TLB request in the acceptance cycle and in no other (the TLB model
       checks it in every top-level test), answer next cycle, TLB_MISS and
       TLB_FAULT (fault first), remapped pages
     - ``tlb_miss_fault``, ``random_tlb``
   * - A TLB_FAULT or TLB_MISS load beside a corrected load on its port is
       answered so and sends no read, on every port
     - ``corrected_load_tlb``, ``sets8_corrected_load_tlb``
   * - A TLB_FAULT, TLB_MISS or lost-way ERROR load replayed behind a
       corrected load on its port keeps its answer, at spacings of one
       cycle before to one after
     - ``tlb_after_corrected_load``, ``sets8_tlb_after_corrected_load``
   * - Secondary misses merge (up to eight), the ninth waits
     - ``miss_secondary``, ``random_merge``, ``random_merge_standard``
   * - RETRY when the retry queue is full, reissue hits later
     - ``rq_full``, ``rq16_rq_full``, ``rq32_rq_full``
   * - Load response order free, matched by tag
     - every random test

``miss_secondary`` sends one primary miss and seven to twelve loads of its
line in a fixed pattern, one line at a time. ``random_merge`` and
``random_merge_standard`` (the reclaim and standard modes) send 300 bursts of
8 to 24 operations on one or two new lines each, with the 60-cycle LLC
latency. In a burst 88% of the operations are loads of random size, offset,
sign and port, 8% STOREs with random masks and 4% RFOs, and the bursts
overlap. The cache has four header credits, and the home node holds back the
credits it owes for 150 to 450 cycles at a time, so that loads also meet
entries whose read is still waiting. The reference model checks every load. A
line that was never released may have been read with READ_SHARED only once,
so a ninth load that sent a second read would fail the test. A load meets a
read when it is accepted from eight cycles before the read's header (but
after the line's previous read was acknowledged) and answered after its first
beat. The test fails unless at least 100 reads were met by two or more loads
and 20 by nine or more. At the list seeds these counts were 367 and 182 in
the reclaim mode and 356 and 191 in the standard mode. Both rows also pass in
a Verilator build of the coverage target (``make coverage NAMES=...``), and
together they hit ``cp_merge_eight`` (a ninth load on a full entry whose read
is not out yet) 7,172 times.

``random_merge`` was run on two copies of the RTL under ``build/``. On the
first a ninth load merges into its entry, and the test failed on the hang
check with 49 loads never answered. On the second a ninth load on a sent
entry allocates an entry of its own, and the test failed on the home model's
check of a second read for an outstanding line, with design assertions of
the MSHR file, the link and the fill unit. ``miss_secondary`` fails on both
copies too, so neither fault is one that only the new rows find. The design's
assertions did not fire on the first copy.

Store path
----------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Store hit in E or M answered DONE in t+5, byte masks, forwarding to
       loads
     - ``store_forward``
   * - Pending store miss, upgrade from S, later stores answered RETRY
     - ``store_miss``
   * - Store order across the ports, older store replays so younger must
       RETRY
     - ``store_order_replay``
   * - Retry state and restart bit
     - ``store_restart``
   * - STOREs behind a CBO.ZERO, AMO or LR that waits in the retry queue,
       with valid held until taken, are answered DONE after it and leave the
       line in store order
     - ``stores_behind_ordered_retry``, ``sets8_stores_behind_ordered_retry``
   * - A pending STORE on port 1 behind its line's write-back, with younger
       STOREs resent on port 0, reads after the WbAck and is answered DONE
       within 400 cycles
     - ``pending_store_behind_writeback``,
       ``sets8_pending_store_behind_writeback``
   * - RFO answered DONE in t+5 in every case, no memory effect
     - ``random_modes``, ``id_limit``
   * - Partial store over a correctable word RETRY until scrubbed, full store
       writes fresh check bits
     - ``ecc_partial_store_correctable``, ``ecc_full_store_correctable``
   * - Partial store whose read loses its bank to the other port: RETRY,
       younger stores resent in order
     - ``partial_store_bank_loss``
   * - Store meeting the install of its own line, with an E and an S grant
     - ``store_meets_install``
   * - A store, a load and the fill of one line in one cycle, for every pair
       of load and store port, with the store on port 1 behind an older store
       to another line or to the same line
     - ``store_load_fill_ports``
   * - Store meeting a load fill that answers its loads without installing,
       from six fill buffer positions
     - ``store_meets_uninstalled_fill``
   * - Store meeting an untracked RFO fill in each of the first six fill
       buffer slots
     - ``store_meets_untracked_fill``

Miss handling and modes
-----------------------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Standard mode: demands queue, RFOs dropped
     - ``mshr_full_standard``, ``miss_modes``
   * - Reclaim mode: reclaim of the lowest prefetch entry, untracked reads
     - ``mshr_full_reclaim``, ``mshr8_mshr_full``, ``mshr24_mshr_full``
   * - Homeless and Homeless-D2P: READ_L2, one per demand, none on retries
     - ``miss_modes``, ``random_modes``, ``mode_trace_counters``,
       ``random_prefetch_homeless``, ``homeless_d2p_once``,
       ``full_file_retries`` (five demands wait while every entry holds a
       demand, and retry on each other's L2Acks and fills, in every mode)
   * - Mode change applies to later decisions only
     - ``random_modes``, ``two_cache_modes``, ``random_llc_mode_churn`` (a
       new mode and watermark every few cycles)
   * - Watermark: prefetch-class allocation only up to the watermark
     - ``id_limit``, ``miss_modes``, ``mshr8_miss_modes``,
       ``mshr24_miss_modes``, ``watermark_sweep``, ``mshr8_watermark_sweep``,
       ``mshr24_watermark_sweep``
   * - ID limits ``56 - MSHR_ENTRIES`` and 32
     - ``id_limit``, ``mshr24_id_limit``, ``random_llc_id_pressure`` (RFOs
       against the 60-cycle LLC, up to 44 read IDs outstanding)
   * - Reclaim unreclaimable from the first beat, unsent prefetch dropped
     - ``reclaim_beat``, ``reclaim_unsent``, ``unit_mshr_reclaim_beat``
   * - Three misses decided a cycle, each may reclaim
     - ``reclaim_three``, ``mshr8_reclaim_three``
   * - Adoption of an untracked read, store adopting READ_SHARED upgrades
       after the CompAck
     - ``adopt_untracked``, ``adopt_untracked_2``, ``adopt_shared_upgrade``,
       ``adopt_in_decision_cycle``
   * - No read while the line's write-back is waiting or unacknowledged
     - ``dirty_evict``, ``snoop_wb_buffer``, ``window_wb_ack_release``
   * - RFOs deciding in the cycle of other misses, two RFOs a cycle above the
       watermark: one read or one count in CNT_PF_DROP each, dropped only for
       a missing miss port or a full one-shot queue
     - ``window_rfo_misses``
   * - A prefetch-class miss at the untracked limit one, two and four cycles
       after an adoption, in the reclaim and Homeless modes
     - ``window_adopt_at_limit``
   * - Each mode's own decisions with the MSHR file full, under two caches of
       atomics traffic: demands beyond the file, prefetches beyond the
       watermark, reclaims, and the untracked reads and READ_L2 of demands,
       counted in each cache
     - ``random_atomics_full_standard``, ``random_atomics_full_homeless``,
       ``random_atomics_full_d2p``, ``random_atomics_full_reclaim``

The MSHR unit testbench (``dv/unit/mshr``) drives the file's first-beat
inputs from its link model, as the microarchitecture describes the link
(sections Miss decision and MSHR file and link). The link takes a first Data
beat from the response channel in one cycle (``beat_taken``), may hold it in
its register for one to three cycles, as it does while the fill buffer cannot
take it (``beat_held``), and hands it to the fill buffer in the cycle after
that (``beat_arrive`` for an entry's ID). The entry's owner is read in that last
cycle. In the random rows 30% of the beats are held (``+BEAT_HOLD=N`` sets the
percentage). The model takes a sent prefetch entry out of the reclaim
candidates in every cycle in which its first beat is taken, held or handed
over, and fails a reclaim of it.

``unit_mshr_reclaim_beat`` fills the file with sent prefetches and then, in
each of 24 rounds, lets the link take, hold or hand over the first beat of one
of the three lowest entries in the decision cycle of one to three reclaiming
demands, each timing in eight rounds. The demands must reclaim the lowest
entries without that one, in port order. It was run on two copies of the RTL
under ``build/``, one where a beat taken in the decision cycle does not keep
its entry and one where a held beat does not. It failed on each copy in all
eight rounds of that timing, and ``unit_mshr_random`` passed on both, with
one reclaim in its run that passed over an entry with a first beat. The
design's assertions did not fire on either copy. Before this change the
testbench held both inputs at zero, so neither copy could have failed it.
With the new link model the 19 joined rows of ``dv/mutants.tsv`` that name an
MSHR unit row were run again (``make mutants`` on a table of those rows) and
are all still killed. The row of the MSHR search's reclaim record still
survives ``unit_mshr_random``.

Fills, write-backs and the link
-------------------------------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Install, merge and drop of untracked fills
     - ``adopt_untracked``, ``random_l2``
   * - A load meeting the install of its line sends no second read
     - ``load_meets_install``, ``fill_stream``
   * - Uninstalled load fill: loads, then release, then CompAck
     - ``uninstalled_fill_release``, ``miss_before_compack``
   * - CompAck once per Data response, after its loads
     - checker in every test
   * - Two to eight merged loads on one or three ports are answered before
       the fill's CompAck and never return data older than a release
     - ``merged_loads_before_compack``, ``sets8_merged_loads_before_compack``
   * - Two to eight merged loads, a corrected hit taking a return's response
       slot, and fourteen lines of one set: every merged load answered before
       the CompAck and before the release pass of an uninstalled fill
     - ``merged_before_compack``, ``sets8_merged_before_compack``
   * - A set of eleven dirty lines and one clean one, with every WbAck held:
       a second fill of the set has a line whose one to eight merged loads
       are still open as its only victim, at 0 to 16 cycles behind. No load
       is answered after its line's release with older data
     - ``victim_under_merged_loads``, ``sets8_victim_under_merged_loads``
   * - The same set: an AMO, LR or CBO.ZERO fills the clean way, and a load
       or RFO of the set has its Data 0 to 12 cycles behind. Its fill leaves
       the locked line, the operation and both lines return the values of
       memory and the locked line still hits. An LR's line held off under
       sixteen fills of its set with write-backs free also still hits, and
       the SC after them succeeds
     - ``fill_spares_locked_line``, ``sets8_fill_spares_locked_line``, ``holdoff_spares_line`` (the hold-off phase alone)
   * - Dirty victims written back, two beats in order, WRITE_BACK gives up
       the line
     - ``dirty_evict``, ``writeback_ownership``
   * - Header credits from zero, one a cycle, starved and restored
     - ``random_credit_starve``, ``reclaim_unsent``
   * - Back-pressure on every channel
     - ``random_backpressure``, ``two_cache_backpressure``
   * - Header, CompAck and write-back beat in one flit
     - ``header_rate``, ``fill_stream``

Coherence
---------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Every row of the snoop response table, line used again after
     - ``snoop_states``
   * - Snoop taking a line from the write-back buffer, sent and unsent
     - ``snoop_wb_buffer``
   * - Snoop credits: eight after reset, one back per finished snoop, two
       cycles after its last response flit
     - checker in every two-cache test, ``snoop_states`` (the cycle)
   * - Line release for invalidation, eviction and downgrade
     - ``snoop_states``, ``uninstalled_fill_release``,
       ``release_after_old_loads``
   * - Single writer across two caches, store order seen by the other cache
     - ``two_cache_hot``, ``two_cache_llc``, ``two_cache_backpressure``,
       ``two_cache_stress``
   * - Random snoops against every line state and race
     - ``random_snoops``, ``random_stress``
   * - The home node takes snoop data only from the recorded owner
     - ``snoop_after_writeback_taken``

Where requests meet
-------------------

Each pair of the interface specification's section Where requests meet:

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Pair
     - Tests
   * - Load and store to one word
     - ``store_forward``, ``random_hot``, ``store_load_fill_ports``
   * - Two stores across the ports
     - ``store_order_replay``, ``random_hot``
   * - Store and snoop to one line
     - ``two_cache_hot``, ``store_meets_snoop`` (a snoop swept across a store
       hit in E)
   * - Fill and snoop to one line, snoop to a line being upgraded
     - ``two_cache_hot``, ``snoop_meets_upgrade``
   * - Load and fill to one line
     - ``load_meets_install``, ``adopt_untracked``, ``store_load_fill_ports``,
       ``random_hot_evict_shared`` (14 lines in one set, half the loads
       granted S)
   * - Reclaim and fill
     - ``reclaim_beat``, ``window_reclaim_sweep``, ``snoop_after_reclaim``,
       ``unit_mshr_reclaim_beat``
   * - Write-back and miss, write-back and snoop
     - ``snoop_wb_buffer``, ``dirty_evict``, ``window_wb_ack_release``
   * - Eviction and load hit
     - ``fill_stream``, ``release_after_old_loads``
   * - Error response and merged loads
     - ``error_response``, ``error_response_merged``
   * - AMO, LR, SC or CBO.ZERO and snoop
     - ``amo_lock_snoop``, ``random_atomics_*``
   * - LR, snoop and SC
     - ``lr_sc``, ``lr_holdoff``, ``lr_snoop_sweep``, ``lr_behind_pending``
   * - AMO and fill, AMO and load to one word
     - ``amo_ops``, ``lr_fill_sweep``, ``random_atomics_*``
   * - Ordered requests and stores, CBO and pending miss
     - ``cbo_states``, ``lr_behind_pending``, ``random_atomics_*``
   * - CBO and snoop, CBO and eviction
     - ``cbo_races``, ``random_atomics_*``

Atomics, LR/SC and cache-block operations
-----------------------------------------

The reference model of the sequencer (``dv/tb/mdl_tb_amo_pkg.sv``) follows
every AMO, LR, SC and CBO through the store ports. An AMO's answer must be the
word as the older stores left it, sign-extended for a 32-bit word, and its new
value is computed by the model and entered into the golden memory, so every
later load checks it. The model keeps the reservation of each cache and
decides whether an SC must succeed, must fail or may do either (a release of
the line while the LR or the SC is in flight). Answers are checked against the
timing of the specification: from t+6, within 160 cycles of acceptance or of
the line's fill, and within 16 cycles of a CBO's CmoAck. The home model
performs CLEAN_SHARED, CLEAN_INV and MAKE_INV as the specification's home node
obligations say and checks, when it builds each CmoAck, that every store
performed before the CMO has reached it.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Every AMO operation in both widths and both halves, sign extension of
       the old value, on lines in M, E, S, absent, and in M in the other cache,
       one READ_UNIQUE for a line not held in E or M
     - ``amo_ops``
   * - Illegal masks and AMO codes answered ERROR with no effect. An illegal
       AMO or LR still fetches a line not held in E or M, an illegal SC never.
     - ``amo_ops``
   * - The line lock: a snoop swept across an AMO or a CBO.ZERO from before
       its acceptance to past its write either goes first (and the operation
       fetches again) or returns the new value, within the lock bound
     - ``amo_lock_snoop``
   * - LR/SC success, SC without LR, SC to another line or after another LR,
       SC after a snoop between (SNP_UNIQUE and SNP_SHARED), after eviction,
       after CBO.FLUSH, a second SC, and the reservation kept by stores, AMOs,
       CBO.CLEAN and CBO.ZERO. A failing SC sends no request.
     - ``lr_sc``
   * - LR hold-off at 0, 8, 64 and 300 cycles, an SC in the hold-off ahead of
       the snoop, and the hold-off ended by the next ordered request
     - ``lr_holdoff``
   * - A snoop swept across an LR and its SC, with and without the hold-off.
       With it every SC succeeds.
     - ``lr_snoop_sweep``
   * - An LR taken while an RFO's READ_UNIQUE of its line waits for a header
       credit, in an entry or as an untracked read that the LR's entry
       cancels, leaves the line dirty, so a snoop returns its data
     - ``lr_on_rfo_read``
   * - An LR swept one cycle at a time across a load's fill granted E, with
       the beats back to back and ten cycles apart, and across one granted S.
       The line is dirty after an LR taken before the second beat and clean
       after one taken after the CompAck, the LR sends no read after E and
       one READ_UNIQUE after the CompAck of S. A snoop, an eviction or a
       CBO.CLEAN reads the state back.
     - ``lr_fill_sweep``
   * - An LR behind a STORE or AMO miss of its line is answered RETRY until
       that request is done, sends no read and finds the line dirty. An LR
       that waited for a load's fill leaves the line dirty for the snoop
       that the home node sends after the CompAck, and the SC then fails.
     - ``lr_behind_pending``
   * - An LR, AMO XOR or CBO.ZERO to an absent line with every MSHR entry
       held by a load whose Data comes 300 cycles later, its READ_UNIQUE
       untracked (Reclaim) or served by a load's E fill (Standard), also with
       that load waiting in the retry queue until one entry frees (Standard
       and Homeless-D2P). It is answered within 160 cycles of the fill's
       second beat, and a snoop sent after the CompAck within the lock bound.
     - ``lock_rq_install``, ``sets8_lock_rq_install``
   * - An LR, AMO or CBO.ZERO waiting in the retry queue for an entry or an
       ID while its own untracked read or another fill installs its line
       writable, also an illegal AMO: answered within 160 cycles of the fill,
       no lock after an ERROR answer, a snoop after it answered within the
       lock bound
     - ``rq_install_wake``, ``sets8_rq_install_wake``
   * - An AMO OR to a line in S, resent behind a pending store miss or taken
       on an RFO's untracked read, with the file full and req_ready held low
       for 250 cycles from just after the line's READ_UNIQUE. It is answered
       within 160 cycles of the fill's second beat.
     - ``sets8_lock_rq_held_ack``
   * - An AMO ADD, LR or CBO.ZERO on its own MSHR entry in the standard mode,
       six loads to other lines eight and seven cycles ahead of it, the loads'
       Data 30 cycles after their reads and the line's after 60, and
       req_ready held low for 250 cycles from the cycle after the line's
       READ_UNIQUE, so the loads' CompAcks fill the link's queue before the
       line arrives. Also an AMO OR, LR or CBO.ZERO to a line in S, resent
       with restart onto a freed entry in the reclaim mode, with the fills of
       none, five or six other loads let go five cycles into the same hold.
       Each is answered DONE within 160 cycles of the fill's second beat, and
       a snoop sent after the CompAck within the lock bound.
     - ``lock_own_entry_ack_held``, ``sets8_lock_own_entry_ack_held``,
       ``lock_own_entry_resent``, ``sets8_lock_own_entry_resent``
   * - In the reset configuration, two loads of a new line of one set (words
       0 and 1 on load ports 0 and 1, each line in its own page) every third
       cycle from 50 cycles before an LR, AMO ADD or CBO.ZERO of another new
       line of the set, and for 300 cycles after it, at a home latency of 20
       and of 30 cycles. The operation is answered within 160 cycles of its
       fill's second beat with the model's value, and every load DONE with
       the model's data. The loads ask for lines faster than one set takes
       fills, and the specification bounds no load miss, so their worst wait
       is printed only.
     - ``open_set_fill_bound``, ``sets8_open_set_fill_bound``
   * - Random loads of new and recent lines of one set, one or two a line on
       load ports 0 to 2, with LRs, AMOs and CBO.ZEROs of the set. Only the
       operations write, so the write-back buffer never fills (the run fails
       if its WRITE_BACKs use all eight IDs), and the model then holds every
       answer to its bound without the write-back exception.
     - ``random_open_set``, ``sets8_random_open_set``
   * - Random atomics of two caches in the reclaim mode with bursts of loads to
       fresh lines and prefetched streams, while the home node holds
       req_ready low for 100 to 300 cycles about every 1,000 cycles
       (``+REQ_HOLD_PERIOD``, ``+REQ_HOLD_LEN``). Up to 11 CompAcks wait ahead
       of an operation's own, and every answer keeps its bound and the lock
       assertion holds.
     - ``random_atomics_req_hold``
   * - An illegal AMO (code 15, or mask ``8'hE6``) that waits for its line's
       fill, on an RFO's untracked read or resent behind a pending store
       miss, with the file full. It is answered ERROR, a SNP_SHARED 20 cycles
       later is answered within the lock bound, and no word changes.
     - ``sets8_lock_illegal_rfo_read``, ``lock_illegal_restart``
   * - An LR or AMO ADD waits for a load's fill, and a state flip lands on the
       install, with the operation's distance, the grant, the beat gap, loads
       of the line, other fills and RFOs drawn per round. The operation is
       answered RETRY with nothing written or DONE with the model's value,
       one state parity record is logged, and at least one round is answered
       RETRY after the line's release.
     - ``lock_lr_repair``
   * - In the sequencer's unit testbench, a repair pass invalidates the locked
       way of an LR, AMO or SC 0 to 4 cycles before its own pass. It is
       answered RETRY with nothing written, the lock ends and an SC on the
       refetched line fails.
     - ``unit_amo_repair_before_pass``
   * - A STORE beside an ordered request and one behind it answered RETRY
       and performed after it, for AMO, LR, SC and each CBO
     - ``ordered_retry``
   * - Each CBO on lines in M, E, S, absent and in M in the other cache, alone,
       after older stores still in flight, and with a younger store behind it.
       WRITE_CLEAN, WRITE_BACK, CMO and release are those of the
       specification's table.
     - ``cbo_states``
   * - A snoop swept across CBO.CLEAN, CBO.FLUSH and CBO.INVAL of a dirty
       line, a CBO whose line's WRITE_BACK waits for its WbAck, and a CBO
       taken while a load or RFO read of its line is outstanding
     - ``cbo_races``
   * - A load miss of another line sent while a load miss of a CBO's line
       waits for the CmoAck, and the held read sent only after the CmoAck,
       for each of CBO.CLEAN, CBO.FLUSH and CBO.INVAL
     - ``cbo_read_passes``
   * - CBO.ZERO read back from both caches, also over a poisoned word
     - ``cbo_zero_loads``
   * - AMO, LR and SC on a poisoned word, an error response to the read of an
       AMO, LR or CBO.ZERO, a CmoAck with error
     - ``amo_errors``
   * - Reset during an AMO and during a CBO, with a load and a request of the
       same kind waiting for the first cycle after reset
     - ``amo_reset``, ``cbo_reset``
   * - Two caches with AMOs, LR/SC, CBOs, loads, stores, RFOs and snoops in
       each miss mode, with the mode changing under traffic and with
       back-pressure. AMO ADD counters end at their count of increments.
     - ``random_atomics_standard``, ``random_atomics_homeless``,
       ``random_atomics_d2p``, ``random_atomics_reclaim``,
       ``random_atomics_modes``
   * - The same traffic with loads of fresh lines in bursts and with strided
       streams that the prefetcher follows, so that each cache holds more reads
       than MSHR entries, in each miss mode. Each mode's own decisions must
       reach a minimum count.
     - ``random_atomics_full_standard``, ``random_atomics_full_homeless``,
       ``random_atomics_full_d2p``, ``random_atomics_full_reclaim``
   * - The same traffic on six lines of one set, and on 40 lines over two
       sets so that reserved, locked and CBO lines meet evictions
     - ``random_atomics_hot``, ``random_atomics_evict``
   * - The same traffic with error responses to reads and CMOs, single-bit
       flips in the data banks, the state array and the fill buffer of either
       cache, words poisoned in a dirty line that snoops, write-backs, AMOs
       and the other cache then read, and two resets in mid-traffic, each
       with a load and an LR waiting for the first cycle after it. The AMO
       counters count only the increments taken after the last reset.
     - ``random_atomics_injection``, at seed 1006
       ``random_atomics_injection_wb_alloc`` and at seed 1015
       ``random_atomics_injection_repair_fill``, and at the layout's
       parameters ``sets8_random_atomics_injection``
   * - The same traffic with a fifth of the operations turned into loads of
       cache 0 on four PC streams, both prefetch engines selected and the
       mode held, at full size in Homeless and at the layout's parameters in
       Reclaim. Every line that cache 0 reads and no load asked for is one
       that the prefetcher model offered, both line counters are the
       model's, both engines sent lines and a snoop took data.
     - ``random_atomics_prefetch``, ``sets8_random_atomics_prefetch``

The knobs of ``random_atomics`` are plusargs. ``+ERROR_PERIOD=N`` answers a
read of a random pool line with an error about every N cycles, and
``+CMO_ERROR_PERIOD=N`` does the same for a CMO. ``+FLIP_PERIOD=N`` arms a
single-bit flip as often in a random cache, into a data bank, the state array
or a fill-buffer word, and ``+FLIP_TARGETS`` is a mask of those three (bits 0
to 2, default 7). ``+POISON_PERIOD=N`` stops the traffic every N operations,
makes a pool line dirty in one cache and writes one of its words with a
double-bit flip, which the model then holds as poisoned. ``+RESETS=N`` resets
both caches and the home node N times at random points of the traffic, and
``+OPS=N`` shortens the run. ``+PF_STREAMS=N`` makes N percent of the
operations loads of cache 0 on four streams with PCs of their own. Two step
one line down and two go -3 +1 (lines 7, 4, 5, 2, 3, 0, 1), which the delta
engine locks on at period 2 and the stride engine does not. Each
stream walks down the low eight lines of a fresh page and stops after four to
eight loads, so some prefetched lines are never demanded. At 8 sets a
prefetch above line 7 would share a copy with a line of the stream, and a
stream that goes down keeps its prefetches below it only if its loads train
in their own order and each new page looks new to both tables. Each stream
therefore keeps to one port, and its next page differs from the last in
address bits 15:12 by 2 or more. A first try without these two rules read
lines 8, 9 and 11 of a stream's page at 8 sets, and the reference model
flagged the aliased loads. ``+PF_STREAMS`` needs at least 8 sets and
goes without ``+POISON_PERIOD``, whose PF_CTRL writes the prefetcher model
does not see, and the run fails otherwise. The check of prefetch reads runs
only with ``+MODE``, because under the mode changer a prefetch can leave as
READ_L2 in a Homeless mode. Write-back-buffer words take no flips, because a
word that took a bank flip and was never read would become uncorrectable there
and the model cannot know which word it was. A state flip on a clean line
makes the repair write the line back, so the home model accepts snoop data
from a copy that it holds clean when a WRITE_BACK of the line from that cache
falls within 200 cycles of the snoop, and fails the test otherwise. A reset of
one cache alone is not tested, because the specification supports reset only
with the home node reset too.

The rows of the miss modes add load traffic of their own beside the atomics,
because the atomics traffic alone holds at most 13 read IDs of a cache at once.
``+FRESH_LOADS=N`` makes each cache load lines that no cache has seen, up to N
at once, and with ``+BURST_GAP=N`` those loads come in bursts, each N/2 to
3N/2 cycles after the last load of the one before was answered. The MSHR file
then drains between bursts, and prefetches take entries again before the next
one. ``+STREAM_LOADS=N`` keeps up to N loads in flight that step one line at a
time through fresh pages from four PCs, which the stride engine follows with
prefetches up to 32 lines ahead. ``+DEPTH=N`` replaces the traffic's limit of
queued and outstanding requests (24 plus both load limits), and
``+WATERMARK=N`` sets WATERMARK in both caches. The rows run with 24 fresh
loads in bursts 200 cycles apart and 8 stream loads, at the reset watermark.
Each fresh line is first served from the LLC, so its read takes 60 cycles.

With ``+MODE_MIN=N`` the counters are cleared before the traffic starts.
While it runs, the bench reads CNT_MSHR_FULL and the mode's own counters of
each cache in turn for the cover points below, and at the end each cache must
show N cycles or more in CNT_MSHR_FULL and N or more of each of the mode's own
decisions. The counters that the mode table never moves in the mode must read
0, CNT_L2_ONLY must equal the READ_L2 headers that the home model took from
the cache, CNT_D2P must not exceed CNT_L2_ONLY (Homeless-D2P) or CNT_UNTRACKED
(reclaim), and cache 0's training drops and line counters must equal the
prefetcher model's. ``+MODE_MIN`` without ``+MODE`` fails the run. The rows use
a minimum of 32 and print every count as a FIGURE line.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Mode
     - Must reach the minimum
     - Must read 0
   * - Standard
     - CNT_MSHR_FULL, CNT_PF_DROP
     - CNT_UNTRACKED, CNT_L2_ONLY, CNT_RECLAIM, CNT_D2P
   * - Homeless
     - CNT_MSHR_FULL, CNT_L2_ONLY
     - CNT_UNTRACKED, CNT_RECLAIM, CNT_D2P
   * - Homeless-D2P
     - CNT_MSHR_FULL, CNT_L2_ONLY, CNT_D2P
     - CNT_UNTRACKED, CNT_RECLAIM
   * - Reclaim
     - CNT_MSHR_FULL, CNT_UNTRACKED, CNT_RECLAIM, CNT_D2P
     - CNT_L2_ONLY

CNT_PF_DROP also counts drops that the mode does not decide, such as lines
that find the prefetch queue full, so the standard row's minimum says less
than the others. In the reclaim mode a demand that finds no entry to take or
reclaim sends an untracked read and waits in the retry queue. When that read
is an LR's READ_UNIQUE and its fill is installed before the LR comes back, the
LR finds its line in E and leaves it clean (see *Meadowlands-L1D interface
specification*, LR and SC). The bench cannot tell such a read from the read of
an entry, so with the load knobs in a mode that may be the reclaim mode, the
model accepts a clean or a dirty line after every LR that fetched its line, as
it does after an LR served by an older fill. A first form of the reclaim row,
with 24 loads of fresh lines kept in flight, half of them in streams, failed on
four such LRs before this change (a snoop of the line in E returned no
data).

A snoop that waits for a lock or a hold-off is expected to send its last
response flit within the specification's 40 cycles of the lock's end. The
directed tests keep the conditions of that bound (no other snoop queued,
``srsp_ready_i`` high), and the random tests do not measure it.

The model takes the old value of an AMO or LR from the golden memory when the
answer is given. A write by the other cache that falls between the AMO's
write and its answer would therefore be reported as a wrong old value. The
tests have not met that case, because the snoop that moves the line takes
longer than the answer.

The model decides the line state after an AMO, LR or CBO.ZERO from the fill
that served it. For an AMO or a CBO.ZERO the line is dirty anyway, so the rule
matters for the LR, and for an AMO or LR answered ERROR on its word. The
request is a demand miss like a STORE (see *Meadowlands-L1D interface
specification*, Atomic memory operations, LR and SC, and CBO and pending miss
to one line), so an LR that is taken while a read of its line is outstanding
waits for that fill, whichever read it was, and installs the line in M. The
fill cannot be installed before its second beat, and it has been installed
when its CompAck is sent. The model therefore holds the line dirty after an
LR taken before the second beat of its fill (before the first beat or
between the beats included) and leaves the line as the fill installed it
after an LR taken after the CompAck, so an E grant stays clean. The
specification gives no link event for the pass that installs the line, so
an LR taken from the second beat up to the CompAck meets that pass in either
order, and the model then accepts a clean or a dirty line until a
WRITE_BACK, a WRITE_CLEAN, a completed CBO.CLEAN or a new grant settles it.
Of the 100 rounds of ``lr_fill_sweep`` at its list seed, 27 took the LR in
that window, and 6 of the E-grant ones among them left the line dirty.

A fill counts for such a request from the acceptance of the first attempt
that the cache took (one not answered RETRY in t+5), because an attempt that
waited in the retry queue and was then answered RETRY can leave its read or
its wait for a fill to the next attempt. An LR retried in t+5 several times
and taken just after the two beats of a READ_SHARED granted E can still wait
for that fill, which ``random_atomics_standard`` met at its seed 209 with
the model that counted only the attempt that was answered. Every READ_UNIQUE
of the line sent from the first taken attempt on serves the request, an
RFO's included, because the LR merges into the RFO's entry, adopts its
untracked read or waits for it.

With this model the 22 rows ``amo_*``, ``lr_*`` (``lr_fill_sweep`` and
``lr_behind_pending`` included) and ``random_atomics_*`` pass at their list
seeds in the simulator. The list has no ``sc_*`` row, because every SC case
runs in the ``lr_*`` rows.

``lr_on_rfo_read`` sets the case up directly in 16 rounds. The cache starts
without header credits, an RFO misses, and the LR follows while the RFO's read
waits. The RFO holds an entry (reclaim and standard modes), or its untracked
read waits in the one-shot queue behind two others (watermark 0) and the LR's
entry cancels it. The credits then come, and the test requires one read of
the line, sent after the LR was taken, and data in the answer to a snoop of
the line after the LR. When the untracked read stood alone, it waited as the
next header, and the LR was answered RETRY in t+5 until that header left, so
the rounds put two reads ahead of it. On a copy of the RTL under ``build/``
where a fill that carries a pending store with no byte enabled installs the
line clean, ``lr_on_rfo_read`` failed in every round, both on its own snoop
check and on the home model's check of a dirty line, and ``lr_sc`` failed
too.

Errors
------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Double-bit error in a dirty word: ERROR, poison kept by partial stores,
       carried by write-back and snoop, cleared by a full store
     - ``ecc_double_bit``
   * - Poisoned words in a Data response
     - ``poison_response``
   * - Poison pattern three flips from every code word, every single flip of
       a poisoned word decoded as uncorrectable and never corrected
     - SECDED unit testbench (``unit_secded``), exhaustive over the syndromes
       and over every bit of 36 data words
   * - A poisoned word that takes one more flip (at a fill of a clean line, a
       fill of a store miss, a partial store) reads as uncorrectable
     - ``poison_flip``
   * - Error response: every waiting load and the store answered ERROR
     - ``error_response``, ``error_response_merged``, ``random_errors``,
       ``two_cache_errors``
   * - Error response to the READ_UNIQUE of a store whose line is held in S
       in both caches, with the home node no longer counting the cache as a
       holder (plusarg ``+ERROR_DROPS_HOLDER``): the other cache's later
       writes are seen by every load of the first
     - ``upgrade_error_response``
   * - Clean line with an uncorrectable word refetched
     - error unit testbench (``dv/unit/ras``), ``ecc_clean_refetch``
   * - Tag and state parity repair, lost way and its release
     - error unit testbench, ``injection_campaign``, ``lost_way``,
       ``tag_parity_clean``
   * - State flip on a clean line (E from a load fill, S after a SNP_SHARED
       of a dirty line, E after a CBO.CLEAN): written back once, because
       parity cannot tell it from a dirty line, released, fetched again once,
       and absent for a later snoop
     - ``state_parity_clean``
   * - State flip on a CBO.CLEAN's own state write, found by a load while the
       WRITE_CLEAN waits for its WbAck: no WRITE_BACK while it waits or
       after, the line released before the load's answer and fetched again
       once after the CmoAck
     - ``state_parity_write_clean``
   * - State flip on a line in S whose store's READ_UNIQUE is held at the home
       node (the flip on the load hit that clears the prefetch bit left by
       the line's RFO fill, another load finding it): no WRITE_BACK of the
       line, the S copy released while the read is held, the store answered
       DONE by its own fill, and the other cache then reads the stored word
     - ``state_parity_upgrade``
   * - Six lost ways, two past the lost-way table: each marked and reported,
       LOST_COUNT at 4, and state errors on lost ways in and outside the
       table (check, lost and dirty bit) keeping them lost with no write-back
     - error unit testbench (``unit_ras``)
   * - Repair of a set ahead of a stream of fills to it
     - ``repair_under_fill_stream``
   * - MSHR entry parity: loads and store answered ERROR, nothing installed,
       the record keeps the failing entry's line when the entry is freed and
       used again
     - ``injection_campaign_queues``, ``mshr_parity_reuse``
   * - Retry-queue entry parity: a load answered ERROR without a read, a
       pending store ended with ERROR under the store-port retry rules
     - ``injection_campaign_queues``, ``rq_parity_error``
   * - Flips in fill-buffer and write-back-buffer words: corrected or
       poisoned on the way and logged by the fill buffer, the write-back
       buffer or the snoop unit, the installed word read as an array error.
       The records of the fill buffer and the corrected words sent out are
       checked field by field: the word's address, the set of its line, the
       syndrome of the injected flip, way and DIRTY at 0, and the ID of the
       Data response or write-back that carried the word. A snoop's ID is not
       checked, because the home model does not log it. A single flip under a
       STORE that waits on the fill: a partial store gives one such record
       with the READ_UNIQUE's ID, a full store none, and the stored word then
       hits in t+5 with no record.
     - ``injection_campaign_queues``, ``dirty_victim_uncorrectable``
   * - Words read by the sequencer: a correctable word logged by the
       maintenance lane and scrubbed after an LR, an uncorrectable word in a
       dirty line answered ERROR and logged at every read
     - ``amo_error_records``
   * - The same in a line held clean in E: the record's DIRTY at 0, the
       corrected word scrubbed after an LR (a later load hits in t+5 with no
       new record), and an uncorrectable word answered ERROR, logged as kept
       (class 1) and left in place, so that the next load logs it as a clean
       line's word (class 2) and refetches the line once
     - ``amo_error_records_clean``
   * - Scrub of corrected words
     - ``ecc_partial_store_correctable``, ``scrub_after_correct``,
       ``injection_campaign`` (a corrected word reads clean in t+5 after its
       scrub)
   * - Error records, error counters, overflow and interrupt causes match the
       model
     - error unit testbench, ``injection_campaign``
   * - An error-response record counted in ERR_LEVEL by a read whose setup
       phase is two cycles after the flit
     - ``error_response_merged``
   * - Watchdog retires a missing response
     - ``watchdog_missing_response``
   * - A retired CMO is answered CmoAck with error, and the CBO ERROR
     - ``unit_fill_cmo_retire``, ``cmo_watchdog_retire``
   * - CMO IDs freed at the CmoAck and used again
     - ``cmo_ids_reused``
   * - A release of an ID in the cycle after its late response's first flit
       is taken, while the flit is still in the link's response register,
       with the request channel often held back: the late Data keeps its
       CompAck and the ID is not used again before it
     - ``unit_fill_release_late``, and ``unit_fill_release_late_held``
       with the request channel mostly held, so that late flits wait in the
       response register behind a CompAck
   * - The same at the top: two loads retired by the watchdog, then both
       Data late, with WD_RELEASE of the second ID written so that its first
       flit is taken from two cycles after the write's access phase back to
       five cycles before it, with and without ``error`` in the late Data.
       In half the rounds the request channel is closed before the Data
       arrive, the release comes while the first CompAck waits, and loads of
       new lines want IDs until the channel opens. Each late Data gets one
       CompAck and installs nothing, no ID is used again before its CompAck,
       quarantine reads 0 afterwards, and the records are the two watchdog
       records and, for an error, the two error-response records.
     - ``watchdog_release_late``
   * - Prefetcher: training, degree three within the page, useful and late
       counts, PF_CTRL
     - prefetcher unit testbench (``dv/unit/pf``), ``prefetch_stream``,
       ``mode_trace_counters``
   * - Prefetcher against the testbench's model of it: the training queue,
       the stride table, the prefetch queue, forced slots and stale drops,
       with its lines read in the model's order
     - ``prefetch_port_wait``, ``prefetch_page_cross``,
       ``prefetch_toggle``, ``prefetch_reset``. Every read of
       ``random_prefetch`` and ``prefetch_stream`` is for a line the test
       asked for or the model offered to the queue.
   * - Two PCs training while PF_CTRL.ENGINE is written 1, 2, 0 and so on
       every 3 to 9 cycles: every read is a line asked for or offered, the
       training-drop and per-engine line counters equal the model's, and every
       offered line came from an engine selected in its update cycle
     - ``prefetch_engine_switch``
   * - A strided stream with every load on load port 0, one line per two
       cycles, at strides of one, two and three lines, stride engine and
       both engines: fill channel at least 90% busy
     - ``prefetch_stream_port0_64``, ``_128``, ``_192`` and
       ``prefetch_stream_both_port0_64``, ``_128``, ``_192``
   * - Prefetches stay in the trigger's page, also where the next virtual
       page maps elsewhere
     - ``prefetch_page_cross``
   * - PF_CTRL cleared and set in the middle of a stream, DISTANCE changed
       under traffic
     - ``prefetch_toggle``, ``random_prefetch``
   * - Delta engine against the model: the table, periods 1 to 4, the own
       period kept, a new period after a break, the run inside the trigger's
       page in both directions, DISTANCE, and the reads in the model's order
     - ``delta_streams``, ``delta_page_edges``, ``delta_negative``,
       ``delta_period_change``, ``delta_prefetch_page_cross``
   * - A locked pattern stays locked with training loads of one PC swapped
       by one or two places (rules 4 and 5). After the first 64 loads the
       model breaks the pattern nowhere, no line off the pattern is read, and
       the reads are the model's in order.
     - ``delta_swapped``
   * - ENGINE and DISTANCE changed every few dozen cycles under two patterns
       and a stride, at 64, 128 and 256 table entries: the table of a
       deselected engine and its triggers in flight are dropped, and both
       line counters are the model's
     - ``delta_mid_stream``, ``delta64_mid_stream``, ``delta256_mid_stream``
   * - Both engines on: the stride engine first, and a delta trigger that
       loses to it restarts its run
     - ``delta_mid_stream``, ``delta_toggle``, ``both_prefetch_page_cross``,
       ``both_prefetch_toggle``, ``both_delta_reset``, ``random_prefetch_both``
   * - ENABLE cleared under a pattern, and reset in the middle of training
       with a load presented in the first cycle after it, so that the load
       trains under the reset value of ENGINE
     - ``delta_toggle``, ``both_prefetch_toggle``, ``delta_reset``,
       ``both_delta_reset``
   * - Random traffic with the delta engine on, alone and with the stride
       engine. In ``random_llc`` every load has its own address as its PC,
       so there the engine seldom locks, and the strided streams of
       ``random_prefetch`` are what train it, mostly at period 1.
     - ``random_prefetch_delta``, ``random_prefetch_both``,
       ``delta64_random_prefetch``, ``random_llc_delta``, ``random_llc_both``
   * - Both engines beside AMOs, LR/SC, CBOs and snoops in two caches, with
       a period-2 pattern that only the delta engine follows
     - ``random_atomics_prefetch``, ``sets8_random_atomics_prefetch``
   * - Delta engine against a model of its table and runs: each period 1 to
       4, the own period kept over a smaller one (rule 3), steps skipped at
       r = 2 and 3 (rule 4), passed lines (rule 5), deltas out of range,
       page edges with negative steps, DISTANCE from 0 to 63 and changed in
       mid-stream, repeated lines not offered, tag conflicts and PCs that
       share an entry, updates of one entry one to three cycles apart
     - delta unit testbench (``unit_pf_delta``, ``unit_pf_delta_seed2``,
       ``unit_pf_delta_seed3``), at 64 and 256 entries
       (``unit_pf_delta_entries64``, ``unit_pf_delta_entries256``), and
       from a random state of every flop and RAM word before reset
       (``unit_pf_delta_random_start``)
   * - Delta engine: enable dropped for one cycle and longer, by ENGINE and
       by ENABLE, also in the cycle in which a trained load leaves the
       training queue, the restart by a stride trigger, reset in mid-training
       with a load in the first cycle after it
     - ``unit_pf_delta`` and its other rows

The delta unit testbench (``dv/unit/pf_delta``) drives ``mdl_pf_delta`` alone
and checks it against a model written from the interface specification
(sections Delta engine and Engine selection). It drives ``next_i`` and
``head_i`` as the training queue does, so a load offered as next in one cycle
is the head in the next cycle unless ENABLE is clear then. The model updates
the entry in the cycle after the head and expects ``trigger_o`` in that cycle
and the offered lines on ``push_o`` two cycles later. ``trigger_o`` and the
valid bits of ``push_o`` are checked in every cycle, and so is the line of
every valid bit. A cycle with ``enable_i`` low makes no update, discards the
lines still to come and leaves the table invalid from the next cycle. A load
that was the head in such a cycle still updates in the next one if the engine
is selected again, and finds its entry invalid.

The run starts with short streams whose lines were worked out by hand from
the rules, and the model's lines must equal them, so the model itself is
checked against figures that it did not produce. They are the example of the
specification as written and with the load on line 9 ahead of the one on line
7, a +1 -1 pattern whose repeated lines are not offered, three steps skipped
at period 3 with the two overtaken loads on passed lines, a -1 -2 pattern that
runs into the page below, a stride trigger that restarts the run, and DISTANCE
2 and 0. Directed streams follow:

- the patterns +1, +1 +2, +1 +1 +2, +1 +1 +1 +2, +3 -1 +2 and their negative
  forms, with one load every four cycles and back to back, across pages;
- the same patterns with loads swapped by one and two places;
- a pattern that changes its period, and steps of 63, -64, 64 and -65 lines;
- DISTANCE 0, 1, 2, 3, 5 and 63, and DISTANCE changed under a stream;
- patterns that repeat lines (+1 -1, +2 -1 -1), which also run up to
  ``ahead`` 63;
- PCs that differ only in bit 0, and a tag conflict;
- enable drops by ENGINE and by ENABLE, stride triggers on 20% of the updates,
  and resets in mid-training.

Then 400 random phases each merge one to five streams of random patterns with
random swaps, random gaps and a few stray loads. A third of the streams meet
at one index and an eighth run over the end of the 64 KB window of ``last``.
The phases change DISTANCE, drop the enable and raise ``stride_trigger_i`` at
random. The seed comes from ``+SEED``.

The unit's cover points are counters of the model, and the row fails if one
of them stays at zero: a trigger at each period 1 to 4, rule 3, rule 3 where
the history after the update shows a smaller period than the entry's own,
rule 4 at r = 2 and at r = 3, rule 5, and a stride trigger on a delta trigger.
The row also fails if it checks nothing or if the stimulus never reaches one
of these cases:

- a tag conflict, a delta out of range, a crossed page;
- a candidate cut by the page and one cut by DISTANCE, a repeated line;
- a discarded trigger, an entry learnt again after a drop, an update in the
  cycle after a drop;
- updates of one entry one, two and three cycles apart;
- a passed line that matches only modulo 1024, and a run at ``ahead`` 63.

It prints a pass line and the number of checks, and ``+TRACE`` prints every
update of the model.

The six rows pass on the delta engine's first RTL. Each runs about 300,000
cycles with 630,000 to 700,000 checks and about 70,000 offered lines, in about two
seconds in the simulator. Seeds 10 to 34 at each of the three sizes passed as
well, outside the list. In a Verilator build with line coverage the five rows
without a random start run every line and branch of ``mdl_pf_delta.sv`` (260
lines and 307 branches, counted before the exclusions of
``dv/coverage.lcovrc``). Faults planted at the unit's ports on copies of the
testbench under ``build/`` each failed seed 1: the stride trigger ignored,
DISTANCE one too high, DISTANCE capped at 31, PC bit 1 or address bit 15
flipped on some loads, two valid bits of ``push_o`` moved, and the enable
held high in some cycles after a drop. A copy that flips PC bit 0, which the
index and tag do not use, passed. No mutant of the RTL of the delta engine has
been run against the testbench yet.

Reset and registers
-------------------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Feature or rule
     - Tests
   * - Reset in mid-traffic with misses and write-backs in flight, an access
       in the first cycle after it
     - ``reset_mid_traffic``, ``two_cache_reset``
   * - Reset with two caches in mid-traffic of AMOs, LR/SC pairs, CBOs,
       snoops, error responses and flips, a load and an LR in the first cycle
       after it
     - ``random_atomics_injection``, ``sets8_random_atomics_injection``
   * - Reset in the middle of a prefetched stream, a load in the first cycle
       after it, and the prefetcher untrained after it
     - ``prefetch_reset``
   * - Random initial state of every flop before reset
     - ``random_start_llc``, ``random_start_hot``
   * - Register reset values, fields, strobes, unmapped offsets, counters and
       their clear, interrupt
     - ``apb_registers``
   * - Counters per mode against the model
     - ``mode_trace_counters``, ``mshr8_mode_trace_counters``,
       ``mshr24_mode_trace_counters``
   * - Parameter ranges: 8 and 24 MSHR entries, 16 and 32 retry-queue
       entries, 8 and 16 prefetch-queue entries
     - ``mshr8_*``, ``mshr24_*``, ``rq16_*``, ``rq32_rq_full``, ``pfq8_*``
       (the rows without a prefix run 16)

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Corner case
     - Tests
   * - An untracked fill arrives after a demand has allocated an MSHR for the
       line
     - ``untracked_fill_after_alloc``, ``adopt_untracked``,
       ``adopt_untracked_2``
   * - A snoop invalidate falls between a reclaim and the arrival of its
       untracked fill
     - ``snoop_after_reclaim``, ``two_cache_hot``
   * - An uncorrectable error hits a dirty victim during eviction
     - ``dirty_victim_uncorrectable``, ``ecc_double_bit``
   * - An error response returns for a line with merged secondary misses
     - ``error_response``, ``error_response_merged``
   * - Reset arrives with 16 misses and 20 untracked fills in flight
     - ``reset_with_misses_in_flight``, ``reset_mid_traffic``

Correction windows of the miss path
-----------------------------------

A miss searches the MSHR file, the ID table and the write-back buffer and is
decided a stage later, so whatever changes in between must be seen by the
decision. Each test below sweeps the event that changes across that window,
one cycle at a time. The reference model checks every load, and the home
model checks that no line and no ID has two requests outstanding.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Window
     - Test
   * - Two misses to one new line on different lanes, in one cycle and one
       to three cycles apart, a load and a store among them
     - ``window_same_line_misses``
   * - Two misses to new lines with one free entry left, both picking the
       same index, in reclaim and standard mode
     - ``window_last_free_entry``
   * - The same with one reclaimable prefetch entry left
     - ``window_last_reclaimable_entry``
   * - A miss to the line of the prefetch entry reclaimed in the cycle before
     - ``window_miss_after_reclaim``
   * - A miss meeting the retirement of its line's entry and, with the
       CompAck held, of its ID, for a load miss and an untracked RFO
     - ``window_miss_meets_retire``
   * - A reclaim in each cycle around the prefetch's header leaving and
       around its first beat
     - ``window_reclaim_sweep``
   * - A load finding its line in the write-back buffer as the WbAck releases
       the slot
     - ``window_wb_ack_release``
   * - Loads and a store of a dirty line as its eviction moves it to the
       write-back buffer
     - ``window_miss_meets_eviction``
   * - Adoption of an untracked read around its issue, with and without
       header credits
     - ``window_adopt_untracked``
   * - Allocation latency with every entry held by a prefetch
     - ``reclaim_alloc_latency``
   * - RFOs deciding with other misses
     - ``window_rfo_misses``
   * - A prefetch-class miss in the cycle after an adoption at the untracked
       limit
     - ``window_adopt_at_limit``
   * - A reclaim while other lanes hit in S3 on the reclaimable entry's line
     - ``window_reclaim_lane_hit``
   * - A reclaim at 8 entries, every entry a prefetch, while the other four
       lanes hit, merge, store or send an RFO on lines of chosen entries, from
       two cycles before the demand's S3 to two after
     - ``mshr8_reclaim_lanes_on_prefetches``
   * - A reclaim whose first victim takes its first Data beat in the decision
       cycle, alone and with two merges that drop the next two victims
     - ``window_reclaim_victim_beat``, ``mshr8_window_reclaim_victim_beat``
   * - A merge into a prefetch entry from two cycles before to two after a
       demand that would reclaim it, with every entry a prefetch or only that
       one
     - ``window_merge_then_reclaim``
   * - Three or four misses of one new line in one cycle (loads, a STORE, an
       RFO) with free entries, one free entry, one prefetch entry or only
       demand entries
     - ``window_same_line_three_ports``
   * - The retry queue's last one or two places taken by two or three demands
       in one cycle or in consecutive cycles
     - ``window_rq_room``
   * - The watermark crossed by the second of two RFOs in one cycle or in
       consecutive cycles, in the standard, Homeless and reclaim modes
     - ``window_watermark_second_miss``
   * - The only prefetch entry's first beat swept across the decision of a
       lone load or STORE, which must not be answered RETRY and must send its
       untracked read from its first pass
     - ``reclaim_beat_single_victim``
   * - The last victim lost in the decision cycle to a first beat, and two
       unsent prefetches swept across the cycle in which the first one's
       header leaves, with two loads of one line and a STORE following the
       reclaiming load
     - ``window_reclaim_victim_lost``
   * - The read that the issue picks for the place its predecessor leaves,
       reclaimed in the decision cycle, in all four modes, with a load or a
       STORE, alone or with a load of another line in the same or the next
       cycle, at 8, 16 and 24 entries
     - ``window_reclaim_issue_pick``, ``mshr8_window_reclaim_issue_pick``,
       ``mshr24_window_reclaim_issue_pick``
   * - A load decided across the cycle in which a CBO.CLEAN takes the first
       RFO's read back out of the issue register, with the other RFO's read
       picked for the place
     - ``window_reclaim_withdrawn_pick``
   * - An RFO deciding with or after a reclaim of a sent prefetch, with the
       untracked reads one below their limit
     - ``window_reclaim_at_untracked_limit``
   * - A demand on a line whose one-shot read waits for a credit, with free
       entries or only demand entries, in the reclaim and Homeless-D2P modes
     - ``window_oneshot_waiting_demand``
   * - The retry queue's last place taken by a demand on a higher port than a
       reclaim of the same cycle or the cycle before
     - ``window_rq_room_reclaim``
   * - A demand whose reclaim is lost to a tag write of its set or to the
       victim's first beat, swept from A's S1 to past its S5, with loads of
       the victims' lines 0 to 3 cycles behind, for a sent victim among
       demands, an unsent one, and entry 0 of a file of sent prefetches, at 8,
       16 and 24 entries
     - ``window_cancelled_plan_follower``,
       ``mshr8_window_cancelled_plan_follower``,
       ``mshr24_window_cancelled_plan_follower``
   * - Three reclaiming demands in one cycle, every entry a prefetch, with
       the first prefetch answered alone or all of them answered in entry
       order, swept so that the lowest reclaimable entry takes its first beat
       in the demands' S3, in their S4 or in neither, at 8, 16 and 24 entries
     - ``reclaim_alloc_beat_sweep``, ``mshr8_reclaim_alloc_beat_sweep``,
       ``mshr24_reclaim_alloc_beat_sweep``
   * - A demand cancelled by a tag write of its set, swept across its
       decision, and a demand on port 1 zero to three cycles later, meeting
       the only victim with the retry queue full, or the last place of the
       retry queue
     - ``window_cancelled_plan_reclaim``,
       ``mshr8_window_cancelled_plan_reclaim``,
       ``window_cancelled_plan_rq_slot``
   * - An RFO at the watermark cancelled by a tag write of its set, swept
       across its decision, and a second RFO zero to three cycles later, in
       the standard and Homeless modes
     - ``window_cancelled_plan_watermark``

The specification does not number the entries that misses take, so
``mshr8_reclaim_lanes_on_prefetches``, ``window_reclaim_victim_beat`` and
``window_merge_then_reclaim`` take the k-th RFO after a reset to hold entry k,
as ``window_miss_after_reclaim`` does. Nor does it say whether a demand that
finds the reclaimed prefetch's read untracked, with only prefetch entries
left, reclaims an entry of its own or waits, so ``window_merge_then_reclaim``
allows one or two reclaims in those rounds. ``window_rq_room`` checks only how
many demands of one cycle are answered RETRY, because the specification does
not say which ports of a cycle take the last places of the retry queue.

The beat and header sweeps take their expected outcome from the cycle of the
event at the ports. A first beat accepted in the demand's S3 keeps its entry
(interface specification, Where requests meet, Reclaim and fill), so with one
prefetch entry left ``reclaim_beat_single_victim`` and
``window_reclaim_victim_lost`` expect no reclaim and one untracked read in
that round. A read waits as the next read header up to and including the
cycle before its header is valid on the request channel, and counts as sent
from then on (Miss modes at the link). So in the header setup of
``window_reclaim_victim_lost`` the other prefetch entry is reclaimed and never
sent in every round up to the cycle before the first header, and from the
header's own cycle on the first entry is reclaimed and the other one's read
is sent once. The one-shot room of a port whose miss is cancelled late by a
tag write of its set, and a cycle with two retried demands and a core demand on
one reserved and two free entries, cannot be placed in one cycle from the
ports, so no top-level test covers them. The retry-queue room of such a port
is placed by ``window_cancelled_plan_rq_slot`` with B in the same cycle.

The cancelled-plan tests cancel a miss with a SnpUnique of another line of
its set, which the cache holds in E. The invalidation is a tag write to the
set, one of the replay conditions of Load timing and status in the interface
specification, and each sweep shows that it cancels the miss in some rounds.
Lines of the other ports are kept out of that set. The release of the snooped line marks the
cycle of the tag write, and the sweep runs the demand's S3 from 9 cycles
before that release to 14 after it. Whether the demand was cancelled is read
at the ports. A cancelled load is decided again later, so its read header
leaves more than a cycle after that of an undisturbed decision, or its RETRY
comes after t+5. A cancelled RFO sends nothing and is not counted. The tests
then check the rule of the decision cycle as the specification states it: the
miss decided first takes the last victim, retry-queue place or place under the
watermark, and a cancelled pass takes nothing. A cycle of slack is allowed on
the decision cycle inferred from a read header. Each sweep must show both
outcomes for every gap of 1 to 3 cycles.

In ``reclaim_alloc_beat_sweep`` the allocation latency is measured as in
``reclaim_alloc_latency``, header by header against three free-entry misses of
one cycle. The fill passes of the stream write the banks, and a demand that
loses its bank replays before its tag result, which the ports do not show. So
each round is first run with three loads that hit in the demands' sets, in the
same cycles and from the same state, and the latency is checked only where all
three hits were answered in t+5. At 8, 16 and 24 entries this leaves 37 of the
42 rounds, and the five others have the demands' S3 on a first beat once the
fill passes have begun. Every round checks that no demand sends an untracked
read while three or more entries are unanswered in the decision cycle, and
that each line is read once.

For ``snoop_after_reclaim`` the home model orders another agent's SnpUnique
ahead of the cache's own held read of the line, which obligation 1 allows
because no Data for the line has been sent yet. The read's response is built
only after the snoop's answer.

Model counterexamples
---------------------

Every counterexample of the models (Meadowlands-L1D microarchitecture,
section What the models found) becomes a directed test.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Counterexample
     - Test
   * - Snoop data from a cache whose write-back the home node already took
     - ``snoop_after_writeback_taken``
   * - Load answered after the release of the copy it read
     - ``release_after_old_loads``
   * - Miss adopting an untracked ID in the cycle of the fill's decision
     - ``adopt_in_decision_cycle``
   * - Miss between a fill's last tag write and its CompAck
     - ``miss_before_compack``
   * - CompAck held until a store's upgrade completes (Meadowlands-L1D
       design review, first review, row 4)
     - ``adopt_shared_upgrade``

Cover points
============

The coverage target counts these points, each hit at least once over the test
list. They are written as cover properties and covergroups in the testbench.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Cover point
     - Event
   * - ``cp_hit_every_port_bank``
     - a hit on every load port and every bank
   * - ``cp_bank_fourth_replay``
     - a load given its bank after four replays
   * - ``cp_ce_slot_taken``
     - a corrected load takes the next op's response slot
   * - ``cp_merge_eight``
     - an entry with eight merged loads, and a ninth load replaying
   * - ``cp_three_misses_one_line``
     - three lanes miss on one new line in one cycle
   * - ``cp_three_reclaims``
     - three reclaims in one cycle
   * - ``cp_reclaim_beat_same_cycle``
     - a reclaim decision in the cycle of a first beat on the oldest prefetch
       entry
   * - ``cp_reclaim_unsent``
     - a reclaimed prefetch that was never sent
   * - ``cp_adopt`` and ``cp_adopt_upgrade``
     - an adopted untracked read, and one granted S under a store
   * - ``cp_fill_busy_replay``
     - a lane miss replayed by a busy fill slot, in the decision cycle and
       after the last tag write
   * - ``cp_tag_write_replay_s1`` to ``_s4``
     - a hit replayed by a tag write in each stage, and a held load
   * - ``cp_fill_install``, ``cp_fill_merge_upgrade``, ``cp_fill_drop``,
       ``cp_fill_uninstalled``
     - each fill outcome
   * - ``cp_dirty_victim_wb_full``
     - a fill whose only victims are dirty with the write-back buffer full
   * - ``cp_fill_waits_snoop``
     - a fill pass replayed by a queued snoop to its line. A home node that
       keeps its obligations never sends Data for a line while a snoop of
       that line waits in the cache, so only the fill unit's own testbench,
       which drives the pending-snoop input freely, reaches it. The point is
       bound into the fill unit in that bench and counted from its rows.
   * - ``cp_snoop_wb_unsent`` and ``cp_snoop_wb_sent``
     - a snoop taking a line from each write-back slot state
   * - ``cp_snoop_upgrade``
     - a SnpUnique on a line in S with a READ_UNIQUE outstanding
   * - ``cp_store_retry_state``, ``cp_restart``, ``cp_restart_repeat``
     - entry into the retry state, its exit on restart, a restart store
       answered RETRY again
   * - ``cp_rq_full``, ``cp_rq_wait_id``, ``cp_rq_wait_line``
     - the retry queue full, and waits on an ID and on a write-back release
   * - ``cp_id_limit``, ``cp_untracked_limit``, ``cp_untracked_over_32``
     - each ID limit reached, and the untracked count above 32 through
       reclaims
   * - ``cp_mode_change_busy``
     - a MODE write while entries are busy
   * - ``cp_credits_zero``
     - a header waiting with zero credits while CompAcks and beats flow
   * - ``cp_error_response_merged``
     - an error response for an entry with merged loads and a store
   * - ``cp_poison_install``
     - a poisoned word installed from a Data response
   * - ``cp_release_same_cycle``
     - a load answered in the cycle of its line's release
   * - ``cp_reset_busy`` and ``cp_first_cycle``
     - reset with every MSHR entry busy, and a transfer in the first cycle
       after reset
   * - ``cp_pf_delta_period_1`` to ``_4``
     - a delta trigger with each period
   * - ``cp_pf_delta_own_period``
     - a load on the pattern (rule 3) whose new history shows a smaller
       period than the entry's own, which the entry keeps
   * - ``cp_pf_delta_skipped_2``, ``cp_pf_delta_skipped_3``,
       ``cp_pf_delta_passed``
     - a load that skipped two and three steps (rule 4), and one on a passed
       line (rule 5)
   * - ``cp_pf_both_stride_wins``, ``cp_pf_both_delta_wins``
     - with both engines on, a stride trigger on a load that is also a delta
       trigger, and a delta trigger that restarts the stride run
   * - ``cp_full_file_pf_drop``, ``cp_full_file_read_l2``,
       ``cp_full_file_demand_read_l2``
     - CNT_MSHR_FULL and the mode's own count grew between two reads of one
       cache at most 32 cycles apart: a prefetch-class drop (standard), a
       READ_L2 (Homeless), a demand's READ_L2 (Homeless-D2P)
   * - ``cp_full_file_reclaim``, ``cp_full_file_demand_untracked``
     - the same in the reclaim mode, for a reclaim and for a demand's untracked
       read

The prefetcher's points are taken from the bench's model of it, in rows whose
reads and line counters are checked against that model. They are hit by
``delta_streams``, ``delta_swapped`` and ``delta_mid_stream``.

The points of the full MSHR file are taken from the counters, which the rows
``random_atomics_full_*`` read over APB while their traffic runs, and are hit
by those rows only. A read returns the events up to three cycles before it, so
the two counts of a window may come from cycles up to 35 apart, and a point
shows that the mode's decision came with the file full or close to it.

A fill outcome counts only in a pass that is not replayed. The merge outcome is
the upgrade in place of a line held in S, and a drop is an untracked fill with
no entry and no error that writes nothing. A retry-queue wait counts when its
ID or write-back release has not come by the push. ``cp_id_limit`` is reached
when prefetch-class entries, untracked reads and READ_L2 hold
``56 - MSHR_ENTRIES`` IDs.

Coverage
========

The simulator counts no line or branch coverage, so ``make coverage`` runs
the test list in Verilator. It builds each compile group once (the rows that
share their file lists and top parameters), with line coverage and the
testbench's cover properties and covergroups, and runs the rows ``JOBS`` at a
time. ``verilator_coverage`` merges the rows' data, and lcov (Debian package
``lcov``) sums up the lines and branches of ``rtl/``. Lines and branches must
each reach 90%, every name of ``dv/cover_points.list`` must be hit, and every
row must build and pass. A row of the known-issues list that fails in
Verilator is reported and left out of the data. A row with
``random_start=N`` gets Verilator's random initial values in every module,
not only in the one that the row names. Each group keeps its build folder
under ``build/coverage/build``, so a later run compiles only what changed,
and ``NAMES`` picks rows of the list as it does for ``make test``.

The top-level bench is what makes the run long, so its build is kept small in
three ways. Every test starts from an initial block of its own, which
Verilator turns into a function of its own with the test's tasks inlined, so
the C++ comes out in many files that compile in parallel. Before, one initial
block called every test through nested dispatch tasks, and Verilator wrote
all of it as one function in one 40 MB file that a single compiler process
took minutes to build. A build of the top-level bench also gets the bench
parameter ``TESTS`` with the names of the tests that its rows run, so a
group of seven rows compiles seven tests and not all 156. Finally the C++ is
compiled at ``-O1``, which we chose by measurement (see the results below).
The groups with the most rows are built first, and the rows of a group start
as soon as it is built. A row may use 1,200 s of processor time, so a busy
machine does not time it out, and three times that in wall-clock time.

The exclusions are lcov settings in ``dv/coverage.lcovrc``, each with its
reason beside it. They take out the simulation models of the SRAM macros, the
checker logic under ``ifndef SYNTHESIS`` (a region ends at its first
``endif``), the RAM wrapper's sizing function, the CBO request function whose
``return`` items Verilator never counts, the arm that feeds only the prefetch
queue's duplicate-line assertion, and the pipe's event saturation above three.
lcov matches an exclusion by the text of a line, so the AMO sequencer's
``default`` arm, whose text is not unique in its file, is counted.

A listed name matches a labelled cover property, or a covergroup, coverpoint
or bin, and is hit when every point that it names has a non-zero count in the
merged data. Covergroup bins add up over all instances, and so do the counts
of one cover property, so a point is hit by any lane or either cache. The
points of the load lanes, the MSHR file, the line release and the request
credits are in ``dv/tb/mdl_tb_cover_lanes.sv``, the fill unit's replay
behind a queued snoop, which only the fill unit's bench reaches, in
``dv/tb/mdl_tb_cover_ufill.sv``, and the others in
``dv/tb/mdl_tb_cover_fill.sv``. These are bound into the design, so they read
unit ports and registers and never drive anything. The points of the delta
engine's periods and selection and the full-file points of the random
atomics rows are cover properties of the tests themselves, which count what
the tests see at the ports and in the counters.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Cover point
     - What is counted
   * - ``cp_hit_every_port_bank``
     - a cross of load port and bank over the hits of the load lanes' S4
   * - ``cp_bank_fourth_replay``
     - an aged bank request (four lost banks) granted in S1
   * - ``cp_ce_slot_taken``
     - an answer of S4 replayed because a corrected word holds S5
   * - ``cp_merge_eight``
     - a load to an entry with eight merged loads, decided MISS_REPLAY. That
       happens only while the entry's read is not out, because once it is out
       the ninth load waits in the retry queue (MISS_QUEUED) instead
   * - ``cp_three_misses_one_line``
     - three misses to one line in one cycle, the first allocating and the
       other two merging into its entry
   * - ``cp_three_reclaims``, ``cp_reclaim_unsent``
     - three reclaims in one decision, and a reclaim of an unsent entry
   * - ``cp_reclaim_beat_same_cycle``
     - a reclaim decided while the first beat arrives for the
       lowest-numbered prefetch entry
   * - ``cp_adopt``, ``cp_adopt_upgrade``
     - an adoption, and a reissue for READ_UNIQUE of an entry that adopted
   * - ``cp_fill_busy_replay``
     - bin ``decision``: a lane miss blocked by a busy slot in the third busy
       cycle of that slot, which is its pass's S3. Bin ``after_install``: the
       same after the slot's tag write of its line
   * - ``cp_tag_write_replay_s1`` to ``_s3``
     - a load lane hit replayed because its way was written while it was in
       that stage
   * - ``cp_tag_write_replay_s4``
     - bins ``in_s4`` and ``held``: a hit in S4 and a held corrected word whose
       way is written
   * - ``cp_release_same_cycle``
     - a load answered DONE in the cycle in which its own line is released
       and the way it hit is written
   * - ``cp_credits_zero``
     - bins ``ack`` and ``beat``: a CompAck and a write-back beat sent while a
       header waits with no credit

Four rows of the test list were added for points that no other test reached,
and each checks its loads and stores against the reference model:

- ``adopt_store_shared`` holds the untracked READ_SHARED of a load that found
  every entry held by a demand, frees the other entries so that the retried
  load adopts the read, and merges a store into the adopting entry. The read is
  then granted S, and the test checks that the store is answered DONE after
  exactly one READ_UNIQUE.
- ``reclaim_unsent_one_credit`` runs ``reclaim_unsent`` with one header credit.
  With four credits the reclaimed entries are the lowest ones, whose reads went
  out first, so ``reclaim_unsent`` itself never reclaims an unsent entry.
- ``ce_held_load`` sends a load right behind a load of a corrected word on the
  same port and checks the corrected answer in t+6. From its ninth round on, a
  SnpUnique to the corrected word's line is sent one cycle later each round,
  from ten cycles before the load.
- ``merge_ninth_unsent`` sends nine loads to one new line while the line's
  read waits for a header credit. The one credit after a reset goes to the
  read of another line and is not returned until the nine loads are in, so
  eight share the unsent entry and the ninth replays. The test checks that
  the line is read exactly once.

Results of the last run
-----------------------

The last run was CI's ``make coverage`` on a clean clone, with eight jobs on
the whole list (321 rows), on an 8-core machine. 317 rows passed, and the
four rows listed in ``dv/known_issues.list`` (``delta_stream_busy`` and the
three long stream rows) failed, so their data are left out of the figures.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Measure
     - Target
     - Result
   * - Lines of ``rtl/``, less the exclusions
     - 90%
     - 99.8% (5,614 of 5,627)
   * - Branches of ``rtl/``, less the exclusions
     - 90%
     - 99.5% (6,442 of 6,476)
   * - Cover points of ``dv/cover_points.list``
     - every one of 55 hit
     - all 55 hit
   * - Rows of the test list
     - 321
     - 317 passed, four listed known issues failed

The props rows read the cover-point binds through ``formal/``, so Verilator
names their file by a second path. The script folds both paths into one point.
Before it did, 18 points read as missed because the props rows' copies of them
were never hit.

The held-word bin of ``cp_tag_write_replay_s4`` is now reached by
``ce_held_load``. Its SnpUnique invalidates the corrected word's line, and in
one round the snoop's tag write falls in the cycle in which the word is held
in S5, which rule 3 of the architecture description (Pipeline) replays. The
tightened ``cp_merge_eight`` is reached by ``merge_ninth_unsent`` (24
times in its run) and by ``random_merge`` and ``random_merge_standard``, which
came later (7,172 times in a coverage run of those two rows alone), and the tightened ``cp_release_same_cycle`` by seven rows,
most often by ``release_after_old_loads``. ``cp_fill_waits_snoop`` was counted
342 times from the two fill-unit rows.

We measured the build of the default top-level group with every test in it.
The old bench took 416 s (219 s to verilate and 189 s to compile, mostly the
one large file) on a quiet machine. The bench with one initial block per test
took 707 s at a load of about 45, but only 156 s of that was verilating, and
its compiler time was spread over eight units of about 10 MB each, so it used
509 s of CPU time against 595 s before. At ``-O1`` the same C++ took 794 s
of CPU time to compile, against about 440 s at ``-O0``.

The rows have grown longer since, and the rows decide it now. A full
``make coverage JOBS=8`` at ``-O0`` took 52 minutes of wall-clock time and
292 minutes of processor time, 10,030 s of it in the rows. Its two longest rows,
``fill_spares_locked_line`` (1,055 s) and ``sets8_fill_spares_locked_line``
(717 s), were among the last of the list to start, and the first ran alone for its
last 18 minutes or so; on the CI machine the second ran past the wall-clock limit
that the runner had then. We then ran the 19 rows of the 8-set group
(``NAMES`` set to them, ``JOBS=8``) at three levels: the rows used 1,430 s of
processor time at ``-O0``, 259 s at ``-O1`` and about the same at ``-O2``,
and the group's build took 193 s, 180 s and 386 s of wall-clock time, with
the whole target done in 774 s, 264 s and 430 s. The line, branch and cover
point figures of the ``-O0`` and ``-O1`` runs were the same. We took
``-O1``. The set-up of each round of ``fill_spares_locked_line`` now runs at
a home latency of 4 cycles, which halved that test's cycles.

The models
==========

``make model`` runs the two Murphi models of the microarchitecture (section
Protocol models), the protocol model in three scopes, each verifier on one
thread. Each run must end with no error within 600 s of CPU time, twice the
five minutes that a model is kept within, and ``.ci/run`` runs the target.

The protocol model checks a single writer, the last write in every copy and
in every value that a load, AMO or LR returns, current memory, a home record
for every copy, a locked line that stays writable, a reservation on a present
line, no SC that succeeds after another cache wrote its line, and at every
CmoAck memory holding the last write with no other copy left dirty (or left
at all after CLEAN_INV and MAKE_INV). In every scope the home node may answer
any read with an error. It then records the cache as not holding the line
(interface specification, home node obligation 12), and the cache drops an S
copy it still holds. As a liveness property it checks that
every transaction can finish, locks, hold-offs and the pending store miss
included. The pipeline model
checks one copy per set, one MSHR entry per line, no duplicate or needless
request, every entry's request outstanding, every copy holding the last write
and the release order of loads.

.. list-table::
   :header-rows: 1
   :widths: 20 36 12 12 10 10

   * - Run
     - Scope
     - States
     - Rules fired
     - CPU time
     - Wall time
   * - ``protocol``
     - AMO, LR, SC, CBO.CLEAN, CBO.FLUSH, CBO.INVAL, error answers to reads
       and CMOs, misses to MSHR entries only
     - 526,014
     - 2,949,734
     - 52 s
     - 53 s
   * - ``protocol-misses``
     - every miss outcome, prefetches and RFOs, error answers to reads, no
       ordered requests
     - 1,139,406
     - 9,888,648
     - 147 s
     - 149 s
   * - ``protocol-edges``
     - AMO, LR, SC, CBO.FLUSH, CBO.ZERO, the illegal AMO, LR and SC forms,
       error answers to reads, untracked reads and READ_L2 from prefetches,
       RFOs and the retry queue, line requests of AMO, LR and CBO.ZERO in the
       retry queue and their RETRY answers
     - 944,218
     - 7,445,612
     - 125 s
     - 128 s
   * - ``pipeline``
     - as in the microarchitecture
     - 1,257,178
     - 5,073,406
     - 62 s
     - 64 s

The figures come from runs of ``make model`` targets with two jobs, on a
machine shared with other heavy jobs (a load average of 15 to 45 on eight
cores). An earlier run of the whole target at a load average of 20 to 30
had wall times up to 2.8 times the CPU times. No run found a counterexample
in the ordered requests, the error answers or the third scope, so they add no
row to Model counterexamples. Before the split, the protocol
model with every miss outcome and one error answer explored 2,146,510 states
in 343 s of CPU time, already past five minutes, and with the ordered
requests added it passed 1.8 million states with its queue still growing. We
cut it as follows. Error answers are now free rather than limited to one per
run, which took the miss scope from 2.1 to 1.3 million states, and that
scope still spent over 190 s of CPU time with most of its liveness pass to
go. The miss scope then left error answers out, and the ordered scope leaves
out untracked reads, READ_L2, the retry queue, prefetches and RFOs (see
Protocol models in the microarchitecture for what this misses). With
prefetch entries and their reclaims put back, the ordered scope passed 1.36
million states in 107 s of CPU time with its queue still growing, so they
stay out. Rules whose
choice cannot matter (a hit, a merge or a dropped prefetch) now fire once,
which cut the rules fired per state from 13 to 9 without changing the states.
The miss scope now fits with error answers to reads, so it holds them
again. If an error answer left the record and the S copy alone, it
would have 1,310,418 states and take 164 s of CPU time. Because an error
answer unrecords the cache and drops its S copy, it has 1,139,406 states and
takes 140 to 147 s. The same rule takes the first scope from 591,076 to
526,014 states and leaves the third scope, which already followed it,
unchanged.

The third scope, ``protocol-edges``, is where the ordered requests meet the
miss outcomes. The line request of an AMO, LR or CBO.ZERO may wait in the
retry queue with an untracked read, a READ_L2 or nothing, and it may be
answered RETRY when it comes back. Prefetches and RFOs send untracked reads
and READ_L2, so a CBO.FLUSH can wait for either, and any of these reads may
be answered with an error. CBO.ZERO and the illegal AMO and LR forms take
the same steps as a legal AMO or LR up to the write pass and differ only
there, so the model picks the form at that pass. An illegal form writes
nothing, and an illegal SC only clears the reservation. With every part of
both scopes and the new forms together, a run passed 1.35 million states
with 360,000 still queued, and the cuts were found by runs of one variant at
a time. Loads and STOREs take MSHR entries only, because with loads in the
retry queue as well a run without LR and SC passed 1.79 million states with
its queue still growing. Prefetches and RFOs take no entry, the home node
snoops recorded holders only and never answers a CMO with an error, and
CBO.CLEAN and CBO.INVAL are left out. CBO.INVAL does exactly what CBO.FLUSH
does in the model. With CBO.CLEAN the scope has 1,363,660 states and took
206 to 260 s on the loaded machine, too close to five minutes. Leaving the
RFOs out instead changes no state count. Little is lost with CBO.CLEAN,
because a line is never dirty while a read of it is outstanding and no store
reaches it while a CBO waits, so a CBO.CLEAN that waits for a read finds its
line clean and only sends its CMO, as it does in the first scope.

Six cover properties hold the scopes to their purpose. The third scope must
see a CBO waiting for an untracked read and for a READ_L2, and the line
request of an AMO waiting in the retry queue for its untracked read and that
of an LR for its READ_L2. The second and third must see an error answer to an
untracked read, and every scope must see an error answer that meets an S
copy. Rumur fails a run in which a cover is never hit, as a copy with a cover
of a state that the scope cannot reach showed. A cover that a scope need not
reach holds trivially there.

Poisoned words were modelled as a mark carried with each value, cleared by a
full store and by CBO.ZERO, kept by a partial store, and answered ERROR to a
load, AMO or LR. The mark roughly tripled the states. A narrower third scope
with no prefetches, no LR or SC and no loads or STOREs in the retry queue has
603,550 states, and with poison it passed 1.84 million with its queue still
growing, so no scope holds poison.

No scope therefore holds poison, a CBO.CLEAN or CBO.INVAL waiting for an
untracked read or READ_L2, a load or STORE in the retry queue alongside the
ordered requests, prefetch entries or their reclaims alongside the ordered
requests, or an error answer to a CMO alongside the miss outcomes. Untracked
reads and READ_L2 are sent when their miss is decided or never, so none
waits in the one-shot queue behind a CBO until its CmoAck. What depends on
two lines is left out as well (see Protocol models in the
microarchitecture).

Each model has been run on copies with a fault planted, and each such copy
fails, which shows that the checks can fail. For the pipeline model and the
first finding of the protocol model these are the weaker timings of the
findings. For the ordered requests they are the faults below, each planted in
a copy of the ordered scope and each reported within 4 s of CPU time. The
three CBO faults first run into the model's one-place request slot (a second
request for the line), so their copies also keep each request until the slot
is free, and the table gives what these copies report. The last three rows
were planted in a copy of the third scope. The first two of them are
reported within 7 s, and the last one after the liveness pass, in 190 s. It
went unreported until the pending store miss was added to the liveness
property.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - Reported
   * - A snoop is performed on a locked line
     - invariant "a locked line is writable"
   * - The sequencer's write pass waits until no snoop is queued for its
       line
     - deadlock
   * - A snoop that invalidates or downgrades the reserved line leaves the
       reservation set
     - invariant "the reservation is on a present line"
   * - The home node sends the CmoAck before the CMO's snoops are answered
     - a snoop response that the home node does not expect
   * - A CBO acts on its line while a read of the line is outstanding
     - a copy left at the CmoAck of CLEAN_INV or MAKE_INV
   * - Reads of the line are not held back while a CBO is outstanding
     - a copy left at the CmoAck of CLEAN_INV or MAKE_INV
   * - The CMO is sent before the line's write-back has left
     - memory not holding the last write at the CmoAck
   * - The home node discards the snoop data of a MAKE_INV
     - invariant "memory is current when no cache owns dirty data"
   * - A CBO acts on its line while an untracked read or READ_L2 of the
       line is outstanding (the request slot kept as above)
     - a copy left at the CmoAck of CLEAN_INV or MAKE_INV
   * - A cache keeps its S copy when the home node answers its untracked
       READ_UNIQUE with an error
     - invariant "home records every copy"
   * - A request answered RETRY on its way back from the retry queue stays
       the pending store miss
     - liveness "every transaction can finish"

The error answers were checked in a copy of every scope in which the cache
keeps its S copy after an error answer, while the home node still drops its
record. Each copy fails on the invariant "home records every copy" within
3 s of CPU time. In the first scope the trace is a load that fetches the line
in S and a store that merges into its entry, so the S grant is installed and
the store's READ_UNIQUE follows and is answered with an error. In the other
two the line is fetched in S by an untracked read and an RFO's untracked
READ_UNIQUE is answered with an error. A copy of the miss scope that drops
the S copy only after an error answer to a tracked read fails in the same
way.

.. list-table::
   :header-rows: 1
   :widths: 30 40 15 15

   * - Run
     - S copy kept after
     - States
     - CPU time
   * - ``protocol``
     - any error answer
     - 21,754
     - 1 s
   * - ``protocol-misses``
     - any error answer
     - 47,475
     - 2 s
   * - ``protocol-misses``
     - an error answer to an untracked read
     - 47,475
     - 2 s
   * - ``protocol-edges``
     - any error answer
     - 52,600
     - 3 s

Mutants
=======

Every row of ``dv/mutants.tsv`` is applied to a copy of ``rtl/`` and run
against the test that it names. A row may also name a proof of ``make
formal`` (a job of ``formal/Makefile``, such as ``mshr_decide_4``). The runner
then copies ``formal/`` beside the mutated RTL, runs that job on the copy and
counts the row killed only when the proof reports a counterexample. A proof
that passes leaves the row survived, and an error, a time-out or an undecided
induction gives no verdict, which fails the target like a survivor. Like a
test, the proof must first pass on the unchanged design. A row whose fault cannot change anything at
the ports is proved equivalent instead, and the reason stands in its status.
``make mutant-proofs`` gives the proof for each such row. It reads the
mutated module and the unchanged one, flattens both, matches registers by
name and proves every port and register equal by induction. The mutated
signal itself is left out of the matching when it is internal, because it
differs by design. When that signal is the next state of a register (a
``_d`` signal), the register is split into bits, and the bits that a first
pass cannot prove equal are left out too. Their readers are then compared
one cycle back, where both modules read matched signals. For the forced
grant of the store lane this leaves out one bit of ``s2_q``, and the whole
proof takes about half a minute. Matching the whole register out instead
did not finish in 30 minutes, and neither did eqy's partitioned proof in
25 minutes. Run on two rows that are not equivalent, the forced next state of
the MSHR request register (``mdl_mshr_issue.sv``, which also leaves out one
bit of its register) and the store lane's busy-fill check, the proof fails,
so it can fail.

A module whose fault hides behind a rule on its inputs that only its user
asserts is proved in a harness, ``formal/mutants/MODULE_rules.sv``. The
harness builds the module as the user does and states the user's assertion as
an immediate ``assume``, which the equivalence passes then take as given
(``-set-assumes``). Memories are mapped to flops first, so every row is
matched by name like a register, and the mutated signal is left out under its
path in the harness. The RAM wrapper's read past its depth is proved this way
(see Waived rows below).

Two of the rows that survived their first tests are now caught by checks
added for them:

- A TLB request outside a core load (load lane) is caught by the load
  testbench's TLB model, which checks in ``hit_latency`` and every other
  top-level test that ``tlb_req_valid_o`` is asserted exactly in the cycle a
  core load is taken, with that load's page, as the interface specification
  requires (The TLB port).
- A write-back or CMO ID marked as a read in the link's ID table changes only
  the made-up answer of a retirement. Write-back IDs are never timed by the
  watchdog, but a retired CMO is then answered as a Data error instead of a
  CmoAck, which lands on MSHR entry 0. The fill unit row
  ``unit_fill_cmo_retire`` runs with many CMOs and retirements and requires
  at least 20 CMOs answered by a retirement. At the top level,
  ``cmo_watchdog_retire`` has CBO.CLEAN, CBO.FLUSH and CBO.INVAL retired by
  the watchdog, and the atomics' reference model takes the retirement window
  in place of the CmoAck.

Of the first 30 rows, three are proved equivalent: the cleared tag write of
the maintenance lane, whose every field is assigned again below it, the lost
flag of the store lane's tag compare, which stays clear because a lost way
never hits, and which the lane never reads, and the forced grant of a partial
store's read, which is read only for a store that asked for the read in S1 and
would have been retried there had it lost the bank.

One of the first 30 rows is waived, the store lane's check for a line with a
fill in progress, inverted (see Waived rows below).

Second draw
-----------

After this draw the table held 107 rows. The first 30 were drawn over the
units of the first release, and the other 77 were added so that every RTL file with logic holds
at least two rows:

.. code-block:: none

   scripts/draw_mutants.py --add --min-per-file 2 --count 70 \
     --exclude rtl/mdl_mshr_decide.sv --exclude rtl/mdl_ram_pkg.sv \
     --exclude rtl/mdl_secded_pkg.sv

The minimum alone takes 77 rows, more than the count, so no row was drawn
past it. The script visits the files short of the minimum in turn and takes
control lines (conditions and boolean assignments) and data lines by turns
over the whole draw, which gave 39 control rows. The MSHR decision module is
left out because it is being rewritten, and its rows will be drawn with the
new version. The RAM and SECDED packages hold only functions of integers,
which size the RAM macros and build the code table during elaboration, and
the script skips such functions in every file. The other packages and the
top level hold functions and glue that become logic, so they take rows like
the modules. A row names the first unit testbench row of ``dv/tests.list``
whose top holds the module. Where there is none, we named a top-level test
that runs the line. When the RTL above a row moves, ``--follow`` moves the
row to the nearest line that holds its text.

Run against the tests named at the draw, 57 of the 77 rows were killed. Ten
of the others are killed by another test of the list, which the row now
names:

.. list-table::
   :header-rows: 1
   :widths: 46 27 27

   * - Fault
     - Test named at the draw
     - Test that kills it
   * - store-lane scrub never granted (``mdl_bank_arb``), so the partial store
       retries until the testbench's watchdog stops it
     - ``scrub_after_correct``
     - ``ecc_partial_store_correctable``
   * - fill-buffer injection on every beat (``mdl_fill_buffer``)
     - ``unit_fill_1``
     - ``injection_campaign_queues``
   * - prefetch-class entry count one too high (``mdl_mshr_count``)
     - ``unit_mshr_random``
     - ``unit_mshr_id_caps``
   * - every free entry counted as a prefetch (``mdl_mshr_count``)
     - ``unit_mshr_random``
     - ``id_limits``
   * - an entry still to be announced free offered to new misses
       (``mdl_mshr_reserve``)
     - ``unit_mshr_random``
     - ``unit_mshr_parity``
   * - first reclaim candidate always taken as sent (``mdl_mshr_victim``)
     - ``unit_mshr_random``
     - ``reclaim_unsent_one_credit``
   * - retry-queue injection always ready at a load lane (``mdl_pipe``)
     - ``rq_parity_error``
     - ``rq_full``
   * - replay head read from the wrong place (``mdl_pipe_replay_q``)
     - ``bank_conflict``
     - ``random_backpressure``
   * - PLRU touch of way 8 applied to the 8-way tree (``mdl_pkg``)
     - ``random_llc``
     - ``unit_arr``
   * - lost-way match without the tag compare (``mdl_ras_pkg``)
     - ``unit_ras``
     - ``lost_way``

Five rows are killed by checks added for them:

- The common unit testbench checks ``mdl_ram_1p`` against an array model on
  one 256x64 macro of exactly its depth and on 24 rows of flops. It kills the
  write on every read of the flop build, which ``unit_arr_sets2`` also kills,
  and the forced address bit of the macro tile's full-address branch. No
  shipped configuration builds that branch, because every bank depth is a
  multiple of 12.
- The victim testbench (``unit_victim``) checks the victim and clean-victim
  choices of ``mdl_victim`` on random sets. It expects an eligible invalid way
  when there is one, else the tree-PLRU way whenever that way is eligible,
  else some eligible way, and the victim's dirty bit and line. It kills the
  forced low bit of the first invalid way and the row that takes every
  eligible way as invalid. Neither fault changes a value at the cache's ports,
  only which line is evicted.
- ``injection_campaign_queues`` requires the WRITE_BACK's ID in the info field
  of a corrected write-back word's record, as the interface specification
  gives (section Records of data words). It kills the forced low bit of the
  write-back buffer's word event, which lands on that ID.

``make mutant-proofs`` proves two rows equivalent. A clear of the error
counters forced on by reset meets counters and increments that are already
zero, and the retry queue's parity event has its forced bit assigned again
with every other field. The proof of the retry queue compares every bit of its
32 entries and took 6 minutes of processor time (17 minutes on the shared
machine), against 20 s for the error counters.

Two rows of this draw were waived at first, the RAM wrapper's read past its
depth and the error package's first way of an empty mask. The first is now
proved equivalent and the second stays waived (see Waived rows below).

Rows of the miss decision and search
------------------------------------

The decision's default wait ID, forced to 1 (``rtl/mdl_mshr_decide.sv``
line 236), changes only the wait ID of a retry-queue push that waits for an
entry or a line. The queue never reads that ID, and the push's parity bit is
computed over the ID it carries, so no simulation of the cache shows it. The
decision proof ``mshr_decide_4`` compares every push field with the serial
decision's and fails on it, so the row now names that proof and joins CI. On
a table holding only this row, ``make mutants`` at ``JOBS=2`` took 55 s on the
shared machine, the clean proof and the mutated one included, and the mutated
proof found its counterexample in the first second. Two more rows checked the
runner. The same proof named by the MSHR search's reclaim row, a file that
the proof does not read, was reported survived, and a copy of the wait-ID row
whose new text does not parse was reported as giving no verdict.

The MSHR search's reclaim record of miss port 0, forced on
(``rtl/mdl_mshr_search.sv`` line 196), survived every test it was run
against. It makes the search clear the ID result of a lane whose S2 search
found the entry that port 0 answered with in the previous cycle, whether or
not that port reclaimed it. The decision reads a lane's ID result only when
the lane hits no live entry, and the write and decision read its fields only
after a hit. A cleared result therefore changes an answer only if it held an
ID while the lane's line also held an entry. That does not happen: a demand
adopts an untracked ID of its line instead of taking an entry, a one-shot
read gives way to an entry of its line (it is cancelled, or its line
replays while it is being sent), and a reclaim moves a sent prefetch's ID to
untracked in the same edge that gives its entry another line. The search
now asserts this for every lane (``no_outside_id_on_entry_line``): when the
lane's S2 line matches a live entry, its ID search is empty and no one-shot
header of that line is leaving. It also asserts that every answer names an
entry of the file (``answer_entry_in_range``), because the records index the
lanes' results with it.

Under these two rules the row is equivalent, but the search module alone is
not, because its ports take any input. ``make mutant-proofs`` therefore
proves it with the miter in ``formal/mutants/mdl_mshr_search.sv``, which
drives the unchanged module and the mutated copy with the same inputs,
assumes the two rules, compares every output in every cycle after reset and
is proved by induction at depth 3 in SymbiYosys. The script renames the
mutated module, keeps only the miter's own assertion, and counts a model
without an assertion as a failure. The proof took about 30 s. It fails when
the rule on the lanes is left out (a counterexample in the induction step),
and it fails on the forced take record of port 0 (line 194), which is not
equivalent (a counterexample at the second cycle after reset), so it can
fail. ``no_outside_id_on_entry_line`` held in 31 rows of the simulator: the
seven MSHR unit rows and ``props_unit_mshr_random``, the adoption, reclaim,
untracked-fill and window rows of the miss path, ``random_llc`` in three
setups, ``random_prefetch`` in two modes, ``random_modes``,
``random_hot_evict_shared`` and ``snoop_after_reclaim``. Both assertions then
held in 15 rows, among them ``random_llc`` at 8 and 24 MSHR entries and
``random_atomics_reclaim``. On a copy of the RTL in which a demand on a line
with an untracked read takes a new entry instead of adopting the read,
``no_outside_id_on_entry_line`` failed in ``adopt_untracked`` and
``unit_mshr_random``.

The rule is checked by simulation, not proved, so the equivalence holds
only as far as the simulations show the rule. The formal MSHR proofs do not
carry it either: ``read_slang`` drops the concurrent assertions of the RTL
(a read of ``mdl_fifo`` gives no assertion cell), and the proofs check only
the properties in ``formal/``.

With these two rows the table then held 113 rows: 104 joined, 6 proved
equivalent and 3 waived, and none survived. ``make mutant-proofs`` then took
24 min 35 s for the six equivalent rows on the shared machine at a load
average of about 30, against 8 min 27 s for five rows in the earlier run
below. The whole mutant stage and CI
were not run again, so the added cost to CI is estimated from these runs at
about one minute of ``make mutants`` and half a minute of proof, which runs
beside the simulations. On the committed table, ``make mutants`` on the two
rows of the search and the wait-ID row took 74 s at ``JOBS=2``. The lane
write-back hit of line 129 with its AND made an OR and the wait-ID row were
killed, and the reclaim row was reported equivalent. In Verilator,
``adopt_untracked`` and ``unit_mshr_random`` pass in the coverage build with
both new assertions.

The 72 new rows that join CI took 10 min 49 s with ``make mutants`` at
``JOBS=3`` on the shared 8-core machine (10 min 41 s of processor time), clean
runs of their 28 tests included.

The whole stage was then run as CI runs it, also at ``JOBS=3`` on the shared
machine. ``make mutants`` took 16 min 12 s for the 98 joined rows (17 min 30 s
of processor time), and ``make mutant-proofs`` took 8 min 27 s for the five
equivalent rows, 5 min 34 s of it for the retry queue. CI runs ``make
mutants`` with one job per core, and the stage was not timed that way. In that
run the FIFO's push row of the first draw (``rtl/mdl_fifo.sv`` line 39) was
reported as a time-out and failed the target. Its assertions failed from
cycle 6, but the testbench does not stop on an assertion failure, and
``random_llc`` ran on to the 300 s limit of ``make mutants`` under the load.
Both FIFO rows now name ``unit_common``, whose FIFO checks catch them in a
few seconds (both killed with ``make mutants`` on a table of the two rows).

Draw over the delta engine
--------------------------

With the delta engine, twelve rows were added over the prefetcher's new and
changed files, with at least two in each file that had fewer::

   scripts/draw_mutants.py --add --min-per-file 2 --count 12 \
       --files rtl/mdl_pf_delta.sv rtl/mdl_pf_delta_pkg.sv rtl/mdl_pf.sv \
       rtl/mdl_pf_train.sv rtl/mdl_csr.sv rtl/mdl_pf_pkg.sv

The draw named ``unit_pf`` for every prefetcher row, and the rows of
``mdl_pf_delta.sv`` and ``mdl_pf_delta_pkg.sv`` were given the delta
engine's own unit testbench (``unit_pf_delta``) before any run. Seven rows
fall in the delta engine, four in the stride engine's training and one in the
counters of ``mdl_csr.sv``. ``make mutants`` on a table of the twelve rows
killed eleven. The survivor sets every valid bit of the history that the
read entry holds, a vector that only feeds the assertion that a locked entry
holds the deltas of its period, so it reaches no register or port. ``make
mutant-proofs`` proved it equivalent in 125 s once the proof kept the RAM
macros as boxes, compared at their pins as in synthesis. Before that change
the proof refused the module because of the macros' memory, and a run that
mapped the memories to flops was stopped after 15 minutes. The other rows
of the table were proved again with the change (below).

Waived rows
-----------

The requirements allow two waived rows. The table holds 130 rows: 120
joined, 8 proved equivalent and 2 waived.

The RAM wrapper's read past its depth (``rtl/mdl_ram_1p.sv`` line 30) returns
1 in place of 0 for an address at or past ``DEPTH``. The data banks at two
sets are the only users of the flop build, with 24 rows behind a 5-bit
address, and the array asserts that every bank access names one of its rows
(``bank_row_in_range``). Under that rule a read past the depth never loads the
read register. ``formal/mutants/mdl_ram_1p_rules.sv`` builds one bank as the
array does (24 rows of 72 bits) and assumes the rule, and ``make
mutant-proofs`` proves the mutated bank equal to the unchanged one in about
45 s. Without the assumption the proof leaves bit 0 of ``rdata_o`` unproven,
and a fault that sets bit 0 of every word read (line 33) fails it, so the
proof can fail. The rule is checked by simulation only, like the lane rule of
the search's reclaim row. The array's assertion is off during reset, while
the harness assumes the rule in every cycle, so a bank read past the depth
during reset is not covered. The same proof around the whole array at two
sets ran for 14 minutes, which is why the harness holds one bank.

The store lane's busy-fill check (``rtl/mdl_pipe_store_lane.sv`` line 140),
inverted in every step of its loop, still answers right with no busy slot and
with a busy slot of even index, and misses a lone busy slot of odd index.
Only a store on the miss path reads the check. We traced the store passes in
which the mutated check differs from the true one, with a display added to a
copy of the mutated lane:

- ``store_meets_untracked_fill``, written for this row, sends RFOs to k other
  lines and then to the target, all untracked at watermark 0, holds their Data
  at the home node and lets it go at once, so the target's fill takes slot k
  (the lowest free one). It sweeps a store to the target over the 24 cycles
  after the release, for each of the first six slots. A seventh fill finds the
  first slots free again, which a display of the fill buffer's slots showed.
  The fault changed 9 store passes, three in each odd slot. Six saw the
  install's tag write before S3, and three were not on the miss path. On the
  mutant the run gives the counts of the unchanged design (8,266 checks, 30
  store retries, 512 requests, 7,780 cycles).
- In ``store_meets_uninstalled_fill``, whose fills answer their loads without
  installing, 21 store misses on a busy fill's line reached the MSHR file.
  Each was answered MISS_REPLAY, so the store was answered RETRY as it is with
  the check. Later stores then run at other times: 2,195 store retries and
  2,869 requests against 2,192 and 2,868 on the unchanged design, with every
  check passing.

The fault therefore changes the ports only in what the interface leaves open
(how often a store is answered RETRY, and when later requests go), so no test
against the specification can catch it. Because the ports differ, no proof
can show it equivalent either. It stays waived, argued from these runs. With
``make mutants`` on a table of this row it survives ``store_forward``,
``store_meets_install``, ``store_meets_uninstalled_fill`` and
``store_meets_untracked_fill``.

The first way of an empty mask (``rtl/mdl_ras_pkg.sv`` line 187) is way 1 in
place of way 0. The victim choice calls ``first_way`` only with a mask that is
not empty, the error unit reads the way of a parity candidate only while a way
is bad, and the repair pass acts on its bad way only inside its check for one.
The repair pass still drives its lost-way output from the function in every
cycle, and registers the tag of the first bad way of S2 for its write-back
search line. That line leaves the error unit, and the MSHR file, the link and
the write-back buffer compare it with their lines. Their hits come back to the
repair pass, which reads them only with a bad way in S3, and then the tag
comes from the same bad way a cycle earlier (``bad_line_from_s2``). So the
cache's ports never show the fault, but a proof would have to hold the error
unit together with those three searches. We tried such a harness, which holds
the error unit and the victim choice at two sets, takes S3's ways from a
register of S2's ways as the maintenance lane does, and gives each search two
free lines. The first equivalence pass left 16 cells unproven, all of them
internal signals that carry the changed way (the bad way, the lost-way output
and event, and the way fields of the record candidates). With those left out
of the matching, the second pass found the next six (among them ``lost_q`` and
the S2 tag), and the third pass, with those left out as well, did not finish
in 25 minutes. The harness was not committed, and the row stays waived.

Table history
-------------

We went through every change of the table (``git log -p --follow
dv/mutants.tsv``, 49 commits, merges included) for rows that left and for rows
whose fault text changed. No row left while it survived, so no row came back.
Four rows left:

.. list-table::
   :header-rows: 1
   :widths: 34 22 30 14

   * - Row
     - When it left
     - Why
     - Status then
   * - the link's fill owner forced (``fill_o.owner``, ``mdl_link.sv``)
     - with the first results
     - it does not build, because the owner is an enum and the simulator wants
       a cast for the OR (checked again on that revision)
     - never run
   * - the link's response register never loaded (``else if (rsp_load)``
       made ``1'b0``)
     - when the watchdog's retirement was added
     - its line became ``rsp_load || retire_take``, so the text was gone, while
       the load itself is still there. The same fault came back later as an
       extra row on that line (``1'b0 || retire_take``), and ``random_llc``
       kills it
     - killed
   * - the M lane's done event kind forced (``s4_done_evt.kind``)
     - in the draw that replaced the first two
     - it does not build, for the same enum cast (checked again)
     - never run
   * - the serial decision's reserved-entry check made true
       (``mdl_mshr_decide.sv``)
     - when the parallel decision was merged
     - the serial decision and its line were replaced
     - killed

Three rows were drawn in place of rows that left. The first two rows above
were replaced by the M lane's fill take, which joined, and the done event
kind, which did not build and was replaced by the store lane's busy-fill
check. Later draws only added rows. Three rows had their text rewritten to
follow their line, each with the same fault: the AMO pass check moved into
``mdl_amo_pass.sv`` (``pass_q`` became ``pass_i``), the AMO minimum now reads
registered operands (``a`` and ``b`` became ``a_i`` and ``b_i``), and the
widening of an ALU operand's half word moved from the ALU into ``operand`` of
``mdl_amo_data.sv``. A fourth, the prefetcher's count of forced slots in
``mdl_pf.sv``, only had the spaces of its text changed when the line was
realigned. Every other row kept its fault and only moved its line number. Of the rows that survived their first runs, the TLB request and the
link's ID table row are killed by checks added for them, the maintenance
lane's cleared tag write, the store lane's tag compare and partial-store grant
and the search's reclaim record are proved equivalent, and the decision's wait
ID is killed by ``mshr_decide_4``.

Formal proofs
=============

The proofs run in SymbiYosys at 2 sets and 4 MSHR entries. Each of the five
formal tops in ``formal/`` holds one unit, or the whole cache, with small
models of its neighbours, and the properties sit in property modules
(``formal/*_props.sv``). Every property is written twice: an immediate
assertion for the proof, because the proof front end takes no sequences, and a
concurrent assertion with the ``MDL_ASSERT`` macro for simulation.
``formal/mdl_props_bind.sv`` binds the property modules into the units. The
lemmas that an induction needs and the rules of the models stay in the formal
tops, because they speak of the models.

``make formal`` runs every row of ``formal/Makefile`` with ``JOBS`` proofs at
once and prints one line per proof and then ``N passed, N failed``. A proof
that fails, is left undecided or runs past its time bound counts as failed.
A proof by induction or PDR holds in every reachable state. A bounded proof
holds only for the stated number of cycles after reset.

.. list-table::
   :header-rows: 1
   :widths: 14 20 18 36 12

   * - Proof
     - Top and engine
     - Kind
     - Properties
     - Bound (s)
   * - ``mshr_lemmas_lines``
     - ``mdl_mshr_formal``, SMT (bitwuzla)
     - induction, depth 1
     - ``one_entry_per_line``, ``one_request_per_line``,
       ``one_read_per_line``, ``ids_in_model``
     - 600
   * - ``mshr_lemmas_entries``
     - same top
     - induction, depth 1
     - the lemmas ``entries_keep_parity``, ``issue_register_held``,
       ``entries_own_their_ids``
     - 600
   * - ``mshr_lemmas_ids``
     - same top
     - induction, depth 1
     - the lemma ``ids_match_entries``
     - 600
   * - ``mshr_lemmas_search``
     - same top
     - induction, depth 1
     - the lemmas ``lanes_match_model``, ``searches_match_file``,
       ``id_searches_match_model``
     - 600
   * - ``mshr_ports``
     - same top
     - induction, depth 2
     - ``one_response_per_miss``, ``reclaim_takes_open_prefetch``,
       ``demand_allocates_within_two``
     - 900
   * - ``link_ports``
     - ``mdl_link_formal``, SMT (bitwuzla)
     - induction, depth 2
     - ``id_not_reissued``, ``id_not_reallocated``,
       ``one_response_per_id``, ``credits_not_negative``,
       ``credit_count_matches``, ``write_back_beats_in_order``,
       ``late_only_for_retired``, ``id_states_legal``
     - 1800
   * - ``link_reads``
     - same top
     - induction, depth 2
     - the lemma ``reads_held_busy`` (every outstanding read is one the
       MSHR model holds its line busy for)
     - 1800
   * - ``link_lines``
     - same top
     - induction, depth 2
     - ``one_read_per_line``
     - 1800
   * - ``wb``
     - ``mdl_wb_formal``, AIG (abc pdr)
     - unbounded, PDR
     - ``line_once_in_buffer``, ``alloc_of_released_slot``,
       ``release_once_per_use``, ``release_with_own_line``,
       ``one_release_a_cycle``
     - 600
   * - ``snp``
     - ``mdl_snp_formal``, SMT (bitwuzla)
     - induction, depth 3
     - ``one_response_per_snoop``, ``response_beats_in_order``,
       ``credits_within_queue``
     - 600
   * - ``top_copies``
     - ``mdl_l1d_formal``, AIG (abc bmc3)
     - bounded, 24 cycles
     - ``one_copy_per_set``
     - 2400
   * - ``top_loads``
     - same top, AIG (abc bmc3)
     - bounded, 16 cycles
     - ``answer_for_accepted_load``
     - 2400
   * - ``top_answers``
     - same top, AIG (abc bmc3), with a fair home node
     - bounded, 28 cycles
     - ``load_answered_in_time`` (the first load accepted is answered
       within 24 cycles)
     - 3600

The MSHR file's proof has five tasks. The four ``mshr_lemmas_*`` tasks each
prove their own assertions at depth 1 and assume only
``lemmas_held_before``, which says that all eleven assertions of the four
tasks held in the previous cycle. That assumption never covers the cycle being
checked, and each assertion it names is proved by one of the four tasks, so
together they prove all eleven by induction on time.
``mshr_ports`` assumes every lemma and proves the port properties at depth 2.
The harness drives the line held by a CBO freely, and its link model refuses
a read of that line, so the proofs also cover a read taken back out of the
issue register.

The link's first-beat inputs of the file (``beat_taken``, ``beat_held``) come
from a model of the link's response register. In any cycle, the first Data
beat of an outstanding read that is not L2-only may be taken from the response
channel while the register is empty or is handing its beat to the fill
buffer. The beat then stays held until the fill buffer accepts it
(``beat_arrive``). The model also lets a first beat arrive without passing the
register, which the link never does, so the proofs cover more orders than the
link can produce. ``reclaim_takes_open_prefetch`` and
``demand_allocates_within_two`` treat an entry whose first beat is taken or
held like one whose beat arrives: it must not be reclaimed, and it does not
make a demand's reclaim compulsory. ``ids_match_entries`` also states that a
held beat belongs to an ID that is still outstanding with no beat in. With
these inputs free, all five MSHR tasks pass (times below). A copy of the file
under ``build/`` that kept only held beats from reclaim, not the beat being
taken, failed ``mshr_ports`` on ``reclaim_takes_open_prefetch`` in the
induction step. The MSHR unit testbench still ties both inputs to zero.

The lemmas that made depth 1 possible tie the file's registered S2 searches to
the models. The file searches each lane's line in S2, registers the result and
corrects it in S3 with records of the previous cycle's decisions, so an
induction step that starts from a free state can give a lane a stale search.
In the first counterexample at depth 1, the file's S3 line of lane 0 differed
from the line the lane model had moved on, the lane found no entry for its
line, and the miss took a second entry for a line that entry 3 already held.
In the next one, a lane's registered ID search named an ID on another line, a
demand adopted it, and the entry no longer matched the ID table. Three lemmas
rule these states out:

- ``lanes_match_model``: every lane's S3 line in the file equals the lane
  model's.
- ``searches_match_file``: the corrected entry and one-shot results of a valid
  lane equal a search of the file and the one-shot queue made now.
- ``id_searches_match_model``: an ID that a lane found is outstanding on its
  line, with the owner it was found with unless a demand has adopted it since,
  and every outstanding untracked or L2-only ID on the line is found.

Proved together in one task at depth 1, the eleven assertions had not finished
after 12 minutes on bitwuzla. Split into the four tasks, each finished in
under two minutes when run alone. On yices, ``mshr_lemmas_ids`` and
``mshr_lemmas_entries`` were stopped unfinished after 300 s each, so the tasks
stay on bitwuzla. The split tasks were not tried on ``abc pdr``. A copy of the search module whose
S3 results ignored the entries taken in the previous cycle failed
``searches_match_file`` in the induction step of ``mshr_lemmas_search``.

The link's three tasks prove one another's lemmas in order. ``link_ports``
assumes nothing of the other two, ``link_reads`` assumes what ``link_ports``
proves, and ``link_lines`` assumes both. Each lemma is therefore proved in a
task that does not assume it. The link top ties the watchdog ports off, so
its lemma ``nothing_retired`` states that no ID is ever retired. With the ID
table's own invariant (``id_states_legal``: quarantine, a late answer and a
release only on a retired ID) and ``late_only_for_retired``, that keeps the
retirement paths out of the induction's unreachable start states, from which
``link_ports`` and ``link_reads`` had failed before.

The invariants of the requirements map onto the proofs as follows. At most
one copy of a line per set is ``one_copy_per_set``, bounded at 24 cycles, which
reaches the first install at cycle 19 and a few cycles past it. At most one
MSHR entry per line is ``one_entry_per_line`` and ``one_request_per_line``, and
at most one outstanding read per line is ``one_read_per_line``. One response
per request and one use of each response are the link's ID properties, the
MSHR file's ``one_response_per_miss``, the snoop queue's
``one_response_per_snoop`` and the write-back buffer's
``release_once_per_use``, all by induction, and the load properties of the top,
which are bounded. The single writer across two caches is not proved here,
because no formal top holds two caches. It is checked by the protocol model
and by the checker of every two-cache test.

What the proofs leave out
-------------------------

The tops are built at 2 sets and 4 MSHR entries, against 64 sets and 16
entries by default, so a fault that needs more sets or entries to show is
outside them. The MSHR and whole-cache tops use the smallest retry queue. The
unit tops keep the inputs that the atomics added at their defaults (the snoop
queue's ``lock_i``, the link's CMO, hold, watchdog and WRITE_CLEAN inputs, the
write-back buffer's ``clean_i`` and ``amo_line_i``), and no top injects an
error (``inj_i``). The gaps of each proof are listed below.

- ``snp`` and ``wb`` read the SECDED decoder as written. Their properties
  are about snoops, beats and slots and do not depend on the decoded data.
- The top proofs hold the decoder as a black box. In ``top_copies`` and
  ``top_loads`` its outputs are free in every cycle, so any read may come out
  clean, corrected, uncorrectable or poisoned with any data. That covers
  everything the decoder can do, so a proof with the box implies the same
  proof with the decoder as written, and it also reaches the error paths.
  With the decoder as written they would drop out: the core stores only zero
  data and the home node returns zero data with no poison, so every word the
  cache writes is the zero code word. The decoder's own function is shown
  equal to its earlier form by ``make equiv`` and is read whole by ``snp``
  and ``wb``. We therefore keep the box in these two tasks on purpose.
- ``top_answers`` holds the decoder's outputs at zero (no error). That is
  what the decoder gives on a written zero word, but not on a word read
  before it was first written (banks and buffers start with any contents),
  so the task assumes that no such read reaches a load's answer. This is the
  one proof where the box narrows what is checked, and it stays a known
  issue. Read as written, the decoder keeps the data banks and buffers in the
  model. Built as an AIG for ``abc bmc3``, the model of ``top_answers`` has
  1.47 million AND gates and 110,141 registers (1.12 million and 85,926 with
  the box), and building it took 25 minutes and about 10 GB. With a load of
  18 to 45 on the eight cores, that run reached its last frame after 40
  minutes and was stopped at its 3,600 s bound. On the word-level engine
  (btormc), which keeps memories as arrays, it reached step 23 of 27 in 30
  minutes alone and step 22 in 33 minutes inside ``make formal``, and each
  time btormc was killed for lack of memory at 4 to 5 GB on the shared
  machine. An earlier attempt on ``abc bmc3`` also ran past the bound, so
  after two attempts the task has no verdict with the decoder as written.
- For comparison, ``top_loads`` with the decoder as written passed on btormc
  in 1,679 s, and a copy of the load lane under ``build/`` that answered with
  the wrong tag failed it at step 13. ``top_copies`` in that form reached
  step 21 of 23 in 32 minutes before btormc was killed for lack of memory.
  Neither form is committed, for the reason above.
- The assertions inside the RTL take no part in the proofs, because the front
  end defines ``SYNTHESIS`` and the assertion macros are then empty.
- ``mshr_*`` drive the S2 lines of all five core lanes as free inputs, and
  each miss takes the line that its lane held in S2 a cycle earlier, as the
  pipeline does. Misses may be loads, stores, prefetches and RFOs. The ID
  table search is answered in S2 by a link model with eight read IDs, from
  its state in that cycle, and an ID that the model frees in the same cycle is
  not found, as in the link. The write-back buffer's answer is a free input
  per lane, because no model of the buffer is kept in this top. The model's
  untracked count takes an owner update a cycle late, as the link's does.
- ``link_*`` watch one symbolic ID for the per-ID properties. The top offers
  only read headers from the MSHR file and write-back headers. Owner updates
  (adoption and reclaim), the lane searches (``lane_line_i`` held at zero),
  CMO and WRITE_CLEAN headers, the watchdog and software release are tied
  off, so quarantine and late responses are covered by simulation alone. The
  free and untracked ID counts (``free_ids_counted``,
  ``untracked_ids_counted``) are checked in simulation only, because their
  induction on the link top did not finish within 15 minutes. The link writes
  a new ID into its table a cycle after the header, through an allocation
  register, so the lemmas and the ID table properties read the table with
  that register applied (``table_now``), which is what the searches read. The
  untracked count is checked against the owners of that table, because an
  owner update reaches the count with its table write.
- ``wb`` also holds its lane search at zero, so the buffer's answer to a
  miss search is covered by simulation alone.
- The top proofs hold one cache with a home node that serializes the
  transactions of a line. The core issues 8-byte loads, full 8-byte stores of
  zero and RFOs on eight lines. The store ports carry no AMO, LR, SC or CBO,
  so the atomics sequencer, the reservation and the CBO paths of the cache
  are not covered. No register is written, so the cache runs in reclaim mode
  with the reset watermark, and the standard, Homeless and Homeless-D2P modes
  are proved only in ``mshr_*``. The TLB hits with the identity mapping.
  ``top_answers`` further assumes loads only, a home node that takes every
  flit at once, answers its lowest open ID in every cycle and sends no snoop.
- The top proofs are bounded, so a fault that needs more cycles from reset
  than their depths (16 to 28) is not found there.

Properties in simulation
------------------------

The property modules bind into the units by module name, so the top-level
testbench and every unit testbench that holds one of these units can run
them. ``formal/mdl_tb_props.f`` is the top-level testbench with the bind file,
for example ``make test TB_LIST=formal/mdl_tb_props.f NAMES=random_llc``. A
unit testbench takes ``-F formal/mdl_props.f`` after its own list. A bind
whose unit is not in the testbench is only a warning.

The test list runs the properties in seven rows of their own, named
``props_*``: three top-level random tests (one cache, two caches, and atomics
in two caches) and the arrays, MSHR, fill and snoop unit testbenches. An
always-false assertion planted in a copy of the MSHR and top property modules
failed both the top-level and the MSHR unit row, which shows that the binds
take effect. The other rows of the list run without the property modules.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Property module
     - Bound into
     - Testbenches that hold the unit
   * - ``mdl_mshr_props``
     - ``mdl_mshr``
     - ``dv/tb``, ``tb_mshr``
   * - ``mdl_link_props``, ``mdl_link_ids_props``
     - ``mdl_link``, ``mdl_link_ids``
     - ``dv/tb``, ``tb_fill``
   * - ``mdl_wb_props``
     - ``mdl_wb``
     - ``dv/tb``, ``tb_snp``
   * - ``mdl_snp_props``
     - ``mdl_snp``
     - ``dv/tb``, ``tb_snp``
   * - ``mdl_arr_props``
     - ``mdl_arr``
     - ``dv/tb``, ``tb_arr``
   * - ``mdl_l1d_props``
     - ``mdl_l1d``
     - ``dv/tb``

The bench lists of ``dv/`` do not include ``formal/mdl_props.f``, so
``make test`` runs these properties in the ``props_*`` rows only. The lemmas
of the formal tops (for example ``home_matches_link``, ``reads_held_busy``
and ``nothing_retired``) describe the models and have no simulation form.

Proof results
-------------

``make formal JOBS=4`` was run once, nice'd, with the decoder read as
written in all three top tasks on btormc and the MSHR proof's first-beat
inputs free. The machine was shared, with a load of 18 to 53 on its eight
cores and at times less than 1 GB of free memory. The run took 45 minutes and
ended ``13 passed, 2 failed``. ``top_copies`` and ``top_answers`` failed
because btormc was killed for lack of memory. The committed top tasks hold
the decoder as a black box on ``abc bmc3`` (see above), the form that passed
in the earlier runs below and in the clean-clone CI runs whose times the
README gives.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Proof
     - Result
     - Time (s)
   * - ``top_answers`` (decoder read as written, btormc)
     - no verdict, killed at step 22 of 27
     - 2,707
   * - ``top_copies`` (decoder read as written, btormc)
     - no verdict, killed at step 21 of 23
     - 2,400
   * - ``top_loads`` (decoder read as written, btormc)
     - passed
     - 1,679
   * - ``link_lines``
     - passed
     - 800
   * - ``mshr_ports``
     - passed
     - 435
   * - ``link_ports``
     - passed
     - 204
   * - ``mshr_lemmas_ids``
     - passed
     - 165
   * - ``link_reads``
     - passed
     - 154
   * - ``mshr_lemmas_entries``
     - passed
     - 115
   * - ``mshr_lemmas_lines``
     - passed
     - 92
   * - ``mshr_lemmas_search``
     - passed
     - 79
   * - ``wb``
     - passed
     - 53
   * - ``mshr_decide_16``
     - passed
     - 30
   * - ``snp``
     - passed
     - 30
   * - ``mshr_decide_4``
     - passed
     - 24

Before that run, the five MSHR tasks with the free first-beat inputs passed
one at a time, with a load of 25 to 45: ``mshr_ports`` in 126 s,
``mshr_lemmas_ids`` in 309 s, ``mshr_lemmas_entries`` in 224 s,
``mshr_lemmas_lines`` in 315 s and ``mshr_lemmas_search`` in 160 s. The
``props_unit_mshr_random`` and ``props_random_llc`` rows passed with the
changed property module.

The runs below predate both changes.

``make formal JOBS=4`` was run once with the four MSHR lemma tasks, on the
current formal tops and on the RTL before the SECDED decoder's correctable
rule moved into a package function. The machine was shared, with a load of 7
to 12 on its eight cores. The run took 960 s and ended ``13 passed, 0
failed``. The MSHR, link, snoop and write-back proofs took less than half of
their earlier times, partly because of the lighter load, while the three top
proofs took as long or longer (610 s, 621 s and 818 s before).

After that change, ``snp`` and ``wb``, which read the decoder, were run again
on the current RTL and passed in 118 s and 147 s, with a load near 45. The
other eleven proofs were not run again. The MSHR and link proofs do not read
the changed files, and the top proofs hold the decoder as a black box but do
read the changed snoop unit.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Proof
     - Result
     - Time (s)
   * - ``top_answers``
     - passed
     - 960
   * - ``top_loads``
     - passed
     - 621
   * - ``top_copies``
     - passed
     - 610
   * - ``link_lines``
     - passed
     - 302
   * - ``link_ports``
     - passed
     - 101
   * - ``link_reads``
     - passed
     - 97
   * - ``mshr_lemmas_ids``
     - passed
     - 87
   * - ``mshr_lemmas_entries``
     - passed
     - 79
   * - ``mshr_lemmas_lines``
     - passed
     - 56
   * - ``mshr_lemmas_search``
     - passed
     - 54
   * - ``mshr_ports``
     - passed
     - 47
   * - ``wb``
     - passed
     - 31
   * - ``snp``
     - passed
     - 14

Each bound in ``formal/Makefile`` was set to at least twice the longest time
seen for its proof, and the older rows keep their bounds. The bounds of the four lemma
tasks are twice the longest of this run and of their single runs, which saw a
similar load. On a machine loaded three times over, ``mshr_lemmas_ids`` and
``mshr_lemmas_entries`` would come close to their bounds. After the CBO's held
line joined the harness, the five MSHR tasks were run again, two at a time,
on a machine with a load average of about 65 on 8 cores. All passed, in 184 s
(``mshr_lemmas_lines``) to 501 s (``mshr_lemmas_ids``, against its 600 s
bound).

The seven ``props_*`` rows of the test list passed after the fill unit's
split, and so did the unit-testbench rows that hold the SECDED decoder
(``unit_secded``, ``unit_ras``, ``unit_amo``, ``unit_fill_1``,
``unit_snp_parity``). On the RTL that keeps a reclaim victim only from the
demands that hit it, the MSHR properties passed as concurrent assertions in
``props_unit_mshr_random``. The lemma tasks changed only the formal top, so
the property modules and the ``props_*`` rows were not rerun for them.

The property modules were run again in the simulator with the bind file, after
these changes, in ``random_llc`` and ``random_stress``, and both passed. The
unit testbenches and the other top-level tests listed below were not rerun
with the properties.

The property modules were run in the simulator with the bind file added by
hand, as the section above describes, on the same RTL as the top proofs. All
14 unit-testbench rows of ``tb_arr``, ``tb_mshr``, ``tb_snp`` and
``tb_fill`` passed, and so did these
top-level tests: ``random_llc``, ``random_stress``, ``two_cache_stress``,
``two_cache_hot``, ``reset_mid_traffic``, ``random_errors``,
``random_start_llc``, ``mshr8_random_llc``, ``injection_campaign`` and
``prefetch_stream``. An always-false assertion placed in a copy of each
property module fired in every testbench that holds its unit, which shows
that the binds take effect.

Gate-level runs
===============

``make gate`` checks the synthesized netlist in the simulator at the top
parameters of the layout (``PNR_PARAMS``). Without ``GATE_NETLIST`` it
synthesizes the netlist first, and ``make pnr`` hands it the netlist of its
own synthesis step right after that step. The netlist runs with the ASAP7
cell models and without timing, and no random start state is given, so every
register starts as x and only the reset makes it known. There are five
checks, and each prints a verdict line, as does the synthesis step when it
runs.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Check
     - Bench
     - Passes when
   * - ``gate-random_llc``
     - the top-level testbench on the netlist, ``random_llc`` at seed 32,
       shortened to 300 operations with ``+OPS=300``
     - the run ends cleanly with the bench's own PASS line, so the reference
       model and the port checkers decide as in RTL runs
   * - ``gate-reset_mid_traffic``
     - the same testbench, ``reset_mid_traffic`` at seed 38 and full length
     - as above
   * - ``gate-random_atomics``
     - the same testbench with two caches (``-GNUM_CACHES=2``),
       ``random_atomics`` at seed 900 and full length, in Reclaim mode
       (``+MODE=3``), with both prefetch engines (``+PF_ENGINE=2``) and
       prefetcher streams (``+PF_STREAMS=20``)
     - as above, and the prefetch checks and figures of the run pass
   * - ``gate-random_atomics_injection``
     - the same testbench with two caches, ``random_atomics`` at seed 803
       and full length under the mode changer, with error responses to
       reads (``+ERROR_PERIOD=400``) and CMOs (``+CMO_ERROR_PERIOD=500``),
       single-bit flips (``+FLIP_PERIOD=300``), poisoned words
       (``+POISON_PERIOD=700``) and two resets (``+RESETS=2``)
     - as above, and at least one armed flip was applied and one word
       poisoned
   * - ``gate-reset-unknown``
     - ``dv/gate/tb_gate_reset.sv``
     - the control outputs below are low in reset and known in each of the
       64 cycles after it

The top-level testbench on the netlist is built from
``dv/gate/mdl_gate_tb.f``. It holds the port package, the macro models, the
testbench of ``dv/tb`` and a shell (``mdl_gate_dut``) that takes the top
parameters and wraps the netlist, whose parameters are built in. The
testbench names the shell through the ``MDL_DUT`` define. The list has no RTL,
so the design's own assertions are gone, and it leaves out the property
modules with their binds (``formal/mdl_tb_props.f``) and the testbench's
cover-point binds (the ``mdl_tb_cover_*`` files of ``dv/tb/mdl_tb.f``),
because they name RTL internals that a netlist does not have. The testbench gets the netlist's
parameters with ``-G``, which matters for the address pool of the random
tests (below). The reference model, the port checkers, the reset check of
the ports and the hang watchdog are those of the RTL runs.

``reset_mid_traffic`` adds six resets in the middle of random traffic. During
each reset a load and a store wait at the ports, and they must be taken only
after the reset ends.

``random_llc`` was picked because it covers loads on all three ports, full
and partial stores, RFOs, misses, fills and dirty evictions in a short run. It
puts 96 lines into at most 6 sets, which is more lines than ways, so victims
must leave, and it fails if no write-back was sent. Its lines take their set
modulo ``NUM_SETS``. Below 64 sets the tag does not hold the set bits above
the index, so the random tests keep those bits zero there.

The two tests above send no atomics, take no snoops and leave the prefetcher
untrained, because each load's PC is its own address.
``gate-random_atomics`` covers those. Both netlists run AMOs of every kind,
LR/SC pairs and CBOs on a pool of 20 lines, and the home node snoops both
caches, for the other cache's requests and at random, so that dirty lines
leave in snoop responses with data. A fifth of the operations are loads of
cache 0 on strided and -3 +1 streams, with ENGINE at both, so that each engine
sends lines. In Reclaim mode a demand can reclaim a prefetch entry, whose
read then goes on untracked, and reads that find no entry go out untracked
(4 reclaims and 316 untracked read headers in cache 0 at seed 900). The run
fails unless the AMO ADD counters end at their counts, every prefetch read is
one the model offered, the counters CNT_PF_TRAIN_DROP, CNT_PF_STRIDE_LINES
and CNT_PF_DELTA_LINES read over APB equal the model's, each engine sent at
least one line and a snoop took data. No errors, flips, poison or resets are
injected.

``gate-random_atomics_injection`` runs the error paths on the netlist, with
the knobs of ``random_atomics_injection``. Every error enters through the
ports and registers. The home node answers reads and CMOs of random pool
lines with an error, flips are armed in INJ_CTRL into a data bank, the state
array or a fill-buffer word of a random cache, and a word is poisoned by a
double-bit flip under a store to a line that the cache holds dirty. The
reference model must then agree with every load, AMO, LR, SC and CBO answer,
with the corrected data, the ERROR answers, the poison carried by
write-backs and snoop data, and with the data left after the state-parity
repairs. At the end the test reads the error counters of both caches over
APB and prints them as figures. They restart at each reset, so they count
the events after the second one. Every knob of the run works at 8 sets and 8
MSHR entries, because the pool of 20 lines keeps to 3 sets. The prefetch
streams of ``gate-random_atomics`` are left out, because the poison step
writes PF_CTRL behind the prefetcher model's back and the test refuses the
two together. The prefetcher therefore runs at its reset settings (stride
engine on), and the miss mode changes under traffic. The injectors arm no
flip into the tags, the MSHR file or the retry queue, so their parity paths
have not run on a netlist. The counters show no lost way, no watchdog
retirement and no uncorrectable word in a clean line after the last reset, so
those paths are not shown to have run either.

The reset bench starts the netlist with the clock running and no reset for
three cycles, holds reset for eight, and then drives the ports as an idle core
and home node would, with every valid low and every payload x. A load and a
full store are presented in the first cycle after reset, the home node gives
eight header credits, and ID is read over APB a few cycles later. Once the
first snoop credit has come, a SnpUnique of a line the cache never held is
sent. It checks, in every cycle:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Output
     - Checked
   * - ``ld_req_ready_o``, ``ld_resp_valid_o``, ``tlb_req_valid_o``,
       ``st_req_ready_o``, ``st_resp_valid_o``, ``rel_valid_o``,
       ``req_valid_o``, ``rsp_ready_o``, ``snp_ready_o``, ``snp_credit_o``,
       ``srsp_valid_o``, ``irq_o``
     - low in reset, known after it
   * - ``pready_o``, ``pslverr_o``
     - known after reset
   * - ``ld_resp_o`` tag and status, and data when the status is DONE
     - known while the response is valid
   * - ``st_resp_o`` tag and status
     - known while the response is valid
   * - ``tlb_req_o``, ``rel_line_o``
     - known while valid
   * - ``req_o`` part valids, and the header, CompAck and write-back fields
       while their part is valid
     - known while ``req_valid_o`` is high
   * - ``srsp_o`` ID, ``shared``, ``has_data`` and beat, and data and poison
       when ``has_data`` is set
     - known while ``srsp_valid_o`` is high

It also fails if the load or the store was never accepted, if no request
header left the cache, if ID does not read 0x4D4C3144 with ``pready_o`` high
and no error, or if the snoop is not answered once with its ID, ``shared``
and ``has_data`` clear. In this run no write-back or snoop data leave the
cache, so the data bus checks of the table do not act.

The test list holds the RTL twins of the gate-level tests,
``sets8_random_llc``, ``sets8_random_atomics_prefetch`` and
``sets8_random_atomics_injection``, at the same
seeds, lengths and parameters, and their reference models pass with the same
counts as the netlist runs. The arrays' assertion ``read_set_in_range``
checks only a known tag read set, because the tags are read every cycle and an
idle lane's set is x until its first op.

Two checks showed that the benches can fail. Both used copies of the netlist
at two sets and eight MSHR entries. On a copy whose six header-credit
registers lost their reset, the reset bench reported ``req_valid_o`` and
``rsp_ready_o`` unknown and failed. On a copy with bit 20 of load port 0's
data inverted, ``gate-random_llc`` failed on the reference model's compare
(347 errors). A third check used the netlist at the layout's parameters in a
copy of the shell that clears the poison bits of write-back and snoop data
at the netlist's ports. ``gate-random_atomics_injection`` failed on it (89
errors, the first a snoop's data word without the poison that the model
holds), while the other gate-level tests send no poison and cannot see the
fault.

Results
-------

``make gate`` was run on netlists from the committed synthesis script at three
parameter sets. Every run passed, and the RTL run of the same test at the same
parameters gave exactly the same counts in each case, cycles included. The
runs at the layout's parameters were repeated on the design as committed. The
other two netlists come from an earlier revision of the RTL.

.. list-table::
   :header-rows: 1
   :widths: 26 24 34 16

   * - Parameters
     - Netlist
     - ``gate-random_llc``
     - ``gate-reset-unknown``
   * - ``NUM_SETS=8 MSHR_ENTRIES=8 RQ_ENTRIES=16 PFQ_ENTRIES=8``, the
       layout's
     - 315,571 cells, 57,763 registers, 16 SRAM macros
     - pass: 3,874 checks, 926 loads, 114 stores, 204 requests (45
       write-backs), 4,176 cycles
     - pass: 1,549 checks, 2 headers
   * - full size
     - 549,566 cells, 91,786 registers, 40 SRAM macros
     - pass: 3,830 checks, 939 loads, 102 stores, 200 requests (48
       write-backs), 4,726 cycles
     - pass: 1,549 checks, 2 headers
   * - ``NUM_SETS=2 MSHR_ENTRIES=8``
     - 354,106 cells, 70,892 registers, data banks in flops
     - pass: 6,640 checks, 936 loads, 105 stores, 398 requests (91
       write-backs), 7,912 cycles
     - pass: 1,549 checks, 2 headers

``gate-reset_mid_traffic`` was added after these runs and was run on the
netlists at the layout's parameters and at full size. Both passed with the
counts of the RTL runs (6,292 checks, 1,217 loads, 756 stores, 349 requests
in 15,373 cycles at the layout's parameters, and 6,374 checks, 1,372 loads,
887 stores, 339 requests in 14,097 cycles at full size).

``gate-random_atomics`` was added later and was run on a netlist at the
layout's parameters from the design as it then stood (333,885 cells, 59,569
registers). It passed with the counts and figures of
``sets8_random_atomics_prefetch``, cycles included, and the three other checks
passed on the same netlist with their earlier counts.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - ``gate-random_atomics``
   * - checks, errors
     - 64,473, 0
   * - loads, store-port requests (stores, RFOs, AMOs, LR, SC and CBOs)
     - 2,132, 2,031
   * - snoops answered, of them with data
     - 2,473, 1,175
   * - requests, cycles
     - 2,963, 42,947
   * - SCs passed, failed
     - 128, 57
   * - lines sent by the stride engine, by the delta engine
     - 370, 143
   * - CNT_RECLAIM, CNT_UNTRACKED of cache 0
     - 4, 316

``gate-random_atomics_injection`` was added after that and was run on a
netlist of the design as committed at the layout's parameters (333,885
cells and 59,569 registers). It passed with exactly the counts
and figures of ``sets8_random_atomics_injection``, cycles included, and the
four other checks passed on the same netlist with their earlier counts. The
error events are those of both caches after the second reset.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - ``gate-random_atomics_injection``
   * - checks, errors
     - 59,803, 0
   * - loads, store-port requests
     - 1,648, 2,447
   * - snoops answered, requests, cycles
     - 2,876, 2,512, 51,393
   * - SCs passed, failed
     - 135, 92
   * - flips armed, applied
     - 135, 134
   * - words poisoned, resets
     - 5, 2
   * - correctable, uncorrectable kept, state parity events
     - 28, 1, 3
   * - error responses, poison sent out
     - 61, 7
   * - other classes
     - 0

On the shared machine, synthesis at the layout's parameters took about
6 minutes with four threads, the test 51 seconds and the reset bench 7
seconds, and ``gate-reset_mid_traffic`` about 2 minutes. Full-size synthesis
took about 10 minutes. ``gate-random_atomics`` took 3 to 4 minutes, with
the machine's load near 30 on eight cores. ``gate-random_atomics_injection``
took about 2.5 minutes (148 seconds at a load near 30 and 147 seconds at a
load near 12), against 28 seconds for its RTL twin. All five checks on a
given netlist took about 7 minutes, and synthesis at the layout's parameters
about 2 minutes with one thread.

Not run: ``make pnr`` with the gate-level step. The netlists above come from
``make gate``'s own synthesis step at the same parameters, not from the
layout's. Each gate-level test runs one seed, so it shows that the
netlist matches the RTL on that traffic only. Of the error paths, only those
that ``gate-random_atomics_injection`` reaches have run on a netlist (see
above).

Layout
======

``make pnr`` lays the block out at the sizes of ``PNR_PARAMS`` (8 sets, 8
MSHR entries, 16 retry-queue entries, 8 prefetch-queue entries). The twelve
units of the top stay modules through synthesis and layout, so that the
routed netlist can be proved one unit at a time (``make pnr-proofs``).

Macro placement
---------------

Every macro of the platform has its pins on one long side, on M4. We place
them in spines (``syn/macro_placement.tcl``): two columns back to back, 2.16
um apart, with the pins of the west column facing west and those of the east
column facing east, so that no pin edge faces another macro. Each data bank
fills one row of a spine, its fakeram_256x64 on one side and its
fakeram_512x8 on the other. Rows stop 16 um short of each macro's side
(``MACRO_ROWS_HALO_X``), which leaves a routing channel in front of every
pin edge.

The eight fakeregfile_128x64 tables of the prefetcher form a spine in the
middle of the core, with a data-bank spine on each side. Both data-bank
spines turn their fakeram_256x64 towards the middle, where the lanes are
placed, so only the fakeram_512x8 (30 pins each) face a core edge, 53 um
away. At the layout's sizes the core is 380 um square, and the floorplan of
the run below has these spines:

.. list-table::
   :header-rows: 1
   :widths: 20 40 15 25

   * - Spine
     - Macros, west column and east column
     - x (um)
     - Height (um)
   * - Banks 0 to 4
     - 5 fakeram_512x8, 5 fakeram_256x64
     - 53 to 76
     - 78 to 305
   * - Prefetcher
     - 4 fakeregfile_128x64, 4 fakeregfile_128x64
     - 182 to 200
     - 117 to 265
   * - Banks 5 to 7
     - 3 fakeram_256x64, 3 fakeram_512x8
     - 306 to 329
     - 124 to 258

The register files' pins are 0.144 um apart, twice as dense as those of
fakeram_256x64. In the first attempt their spine stood at the west side with
8 um channels, and 1,289 of the router's 1,357 violations lay at its west pin
edge, 54 um from the core edge. Hence both changes: the spine now faces the
lanes on both sides, and the channels are twice as wide. The halo is one
value for all macros, so the data banks get 16 um as well. We first tried a
16 um placement blockage at the register files alone, but it covered the end
caps that the tap cell step puts at the ends of the cut rows, and detailed
placement stopped (DPL-0033, 1,094 fixed cells under a blockage).

Port timing and hold
--------------------

The neighbours of the cache run on a clock tree like ours, so a port delay
counts from the clock edge as our registers see it. In
``syn/constraints.sdc`` every input and output delay is given relative to
the clock pin of one register of load lane 0
(``u_pipe/g_load[0].u_lane.s1_q[0]``, with ``-reference_pin``). Once clock
tree synthesis has made the clock propagated, each corner launches the
inputs and captures the outputs at that pin's arrival in that corner. While
the clock is ideal the pin's arrival is zero, so placement and synthesis see
the same delays as from the clock port. Layout stops at the first read of
the SDC if that register has lost its name. The reset stays a false path
until placement has buffered it, and from clock tree synthesis on it is
timed like the data paths (``syn/reset_timing.tcl``).

The first attempt timed the ports against a virtual clock that layout
aligned with the tree. The router gives that clock one latency for both
corners, the fast corner's earliest arrival (252 ps) and the slow corner's
latest (463 ps), so at WC an input was launched about 210 ps before the
registers saw the clock. A latency set on the virtual clock without
``-source`` is dropped after the clock tree. The reference pin needs no
change to the flow's scripts, and a mode for each corner was not tried.

We tried it first on a small case, the platform's ``gcd`` example with the
WC and BC corners, on the same router and flow. After the tree was built the
minimum-delay path from an input launched at the reference pin's arrival of
each corner (27.3 ps at WC, 15.6 ps at BC), and the SDC that each step
writes keeps the reference pin.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Run
     - Hold buffers inserted by clock tree synthesis
     - Endpoints violating hold before repair
     - Worst hold slack before repair
   * - Ideal clock at the ports, flat netlist of older RTL
     - 54,119
     -
     -
   * - First attempt, virtual clock aligned with the tree
     - 69,979
     - 28,371
     - -205 ps (WC)
   * - This run, reference pin
     - 51,049
     - 27,413
     - -45 ps

The worst hold slack before repair went from -205 ps to -45 ps, and no
longer lies on a port. It lies at the data registers of the load lanes'
replay queues (``land_data_q``). The remaining repair answers short paths
between registers, which must meet the 50 ps clock uncertainty of the SDC
on top of the tree's skew, and we did not examine those paths further. The
tree reached 469 ps to 498 ps at WC (skew 29 ps).

Layout of the final RTL
-----------------------

The final RTL was laid out once at ``PNR_PARAMS`` (``make pnr JOBS=4``, 3,689 s
of layout on an 8-core machine that a CI run and simulations shared), from
the floorplan with the hook that keeps the units' ports and with each macro
spine's west pin edge at the phase against the M4 and M5 tracks at which the
data-bank pins route clean (``syn/macro_placement.tcl``). The macros' pins
are 0.024 um squares at the edge and the tracks repeat every 0.144 um, and an
earlier run with the prefetcher's spine at another phase left 1,714 router
violations along that edge. ``make gate`` passed all five checks on the
synthesized netlist before the layout. The unit proofs were then run again
on the routed netlist with ``make pnr-proofs``, after the proof recipe had
learnt to leave out outputs that reach only unread inputs of other units and
to prove a part with its unit's top level when its own proof fails.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - Figure
     - Target
     - Measured
   * - Synthesized cells, registers and area, units kept
     -
     - 354,733 cells (61,458 registers), 61,508 um2
   * - Cells, area of cells and macros after layout
     -
     - 484,803 cells, 71,486 um2
   * - Nets routed, router and antenna violations
     - every net, none
     - every net, 0, 0
   * - Worst setup and hold slack after extraction, WC
     - 0 ps or more
     - +193.5 ps, +47.8 ps
   * - Worst setup and hold slack after extraction, BC
     - 0 ps or more
     - +604.2 ps, +4.9 ps
   * - Unit and part proofs of the routed netlist
     - every one
     - 19 of 19

The 19 proofs are the eleven units other than the MSHR file, each whole
(``mdl_link`` 357 s, ``mdl_pipe`` 345 s, ``mdl_arr`` 257 s, ``mdl_ras``
258 s, the others 23 s to 125 s), and the MSHR file's top level and seven of
its parts. The search part's own proof failed, with the checker's suspects
at its input ``miss_req_i[437]`` and two inverters of the repair
(``rebuffer54336``, ``rebuffer88360``), and the top level's proof with the
search part as a box failed at another of that box's inputs
(``miss_req_i[134]``), as when logic moves across a part's ports. The recipe then proved
the top level with the search part's RTL in place of its box, and that
passed (72 s). Each proof left out the output bits that nothing in the
routed netlist reads, from none (``mdl_arr``, ``mdl_csr``, the count, issue
and victim parts) to 663 (``mdl_pipe``, chiefly the bank watch bits that the
error unit does not read and set bits above the eight sets), and 1,160 in the
MSHR file's top level, most of them box inputs that no part reads. Each
proof's ``left_out.txt`` lists them.

Results of the earlier RTL
--------------------------

``make pnr JOBS=4`` ran from the start at the sizes of ``PNR_PARAMS``, on a
shared machine whose load stayed between 17 and 47 on its eight cores. At
11:12 UTC only 0.6 GB of the machine's 23 GB was available, while clock tree
synthesis held 4 GB of it, and nothing was stopped for it. An earlier start
of the same run stopped in detailed placement on the blockages described
above. The run's RTL is that of the block before the last changes to the
miss decision, the store lanes and the repair pass.

The run was stopped at 11:41 UTC, 11 minutes into detailed routing, with
45,470 violations after the router's first pass. It was resumed at 12:05
UTC with the same flow command from its global-routing database, on three
threads, and detailed routing then took 36 minutes (8,971, 1,777, 842, 572,
11 and finally 0 violations). Fill, the final report and extraction followed,
and ``tools/pnr_check.py`` passed all seven of its checks on the flow's
reports.

.. list-table::
   :header-rows: 1
   :widths: 38 18 32 12

   * - Figure
     - Target
     - Measured
     - Make target
   * - Synthesized cells and area, units kept
     -
     - 331,802 cells (58,817 registers), 57,852 um2, 24 macros
     - ``make pnr``
   * - Gate-level checks of the synthesized netlist
     - pass
     - ``random_llc``, ``reset_mid_traffic`` and the reset from x pass
     - ``make pnr``
   * - Die and core
     -
     - 382 um square, core 380 um square
     - ``make pnr``
   * - Worst setup and hold slack after clock tree synthesis
     - 0 ps or more
     - +79 ps setup, +0.99 ps hold
     - ``make pnr``
   * - Hold buffers inserted by clock tree synthesis
     -
     - 51,049 (69,979 in the first attempt)
     - ``make pnr``
   * - Worst setup and hold slack after global routing
     - 0 ps or more
     - +115 ps setup, +6.2 ps hold, 5,253 more hold buffers
     - ``make pnr``
   * - Antenna violations after global routing
     - none
     - 0, and 246 gcell edges over their capacity by 251 tracks
     - ``make pnr``
   * - Nets routed, router violations, antenna violations after detailed
       routing
     - every net, none, none
     - every net routed, 0 violations, 0 antenna violations
     - ``make pnr``
   * - Worst setup and hold slack after extraction, WC and BC
     - 0 ps or more
     - +147.5 ps setup and +28.8 ps hold at WC, +621.7 ps setup and
       +1.6 ps hold at BC (``6_corner_slack.rpt``)
     - ``make pnr``
   * - Units of the laid-out netlist equal to their RTL
     - every unit proved
     - on the routed netlist ``mdl_csr`` and ``mdl_arr`` proved; on the
       netlist after clock tree synthesis ``mdl_arr`` and ``mdl_csr``
       proved and the other ten refused (known issue)
     - ``make pnr-proofs``
   * - Run time
     -
     - synthesis and gate-level checks 7 min (10:22 to 10:29 UTC),
       floorplan 4 min, global placement 16 min, resizing and detailed
       placement 4 min, clock tree synthesis 22 min (until 11:15), global
       routing 12 min (until 11:27), detailed routing from 11:30 until
       stopped at 11:41, and after the resume 36 min of detailed routing
       and 2 min of fill and final report (until 12:43)
     -

Equivalence of the units
------------------------

Each unit of the laid-out netlist is proved against its own RTL at its
share of the parameters, in mode replace with the clock and the reset
(``rst_ni`` low for two cycles) named in the job. The table's proofs ran
before the routed netlist existed, on the netlist after clock tree synthesis
(``make pnr-proofs PNR_NETLIST=...``), which we wrote from the router's
database with the hierarchy kept and the tap cells left out. On the routed
netlist (``6_final.v``) only ``mdl_csr`` and ``mdl_arr`` were run, the two
units that the floorplan's removal left whole: ``mdl_csr`` was proved equal
in 5 s and ``mdl_arr`` in 118 s, each with the default budget of 1,800 s. The other ten units of the routed
netlist were refused within 3 s each, for an output without a driver
(``m_act_o[110]`` of ``mdl_amo``, for example), because they carry the same
removal.

The hook that keeps the modules' ports held: every unit kept the ports of
the synthesized netlist. But ten units were refused within a minute each,
because an output had no driver. The floorplan step of the flow removes
logic whose outputs nothing reads (``eliminate_dead_logic``), and that
includes the logic behind a unit output that the top leaves open
(``m_act_o[110]`` of ``mdl_amo``, 633 output bits of ``mdl_pipe``). The
netlist that the flow reads in has every unit output driven. The hook now
skips that removal. We ran the floorplan step again with it on the same
synthesized netlist, and its netlist has every unit output driven. The
layout run above still had the removal.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Unit
     - Netlist after clock tree synthesis (layout run)
     - Netlist after the floorplan step, removal skipped
   * - ``mdl_pipe``
     - refused in 31 s, an output without a driver
     - stopped unfinished at 11:41 UTC
   * - ``mdl_arr``
     - proved equal in 1222 s
     - stopped unfinished at 11:41 UTC
   * - ``mdl_mshr``
     - refused in 35 s, an output without a driver
     - stopped unfinished at 11:41 UTC
   * - ``mdl_rq``
     - refused in 23 s, an output without a driver
     - proved equal in 134 s
   * - ``mdl_link``
     - refused in 38 s, an output without a driver
     - stopped unfinished at 11:41 UTC
   * - ``mdl_ufill``
     - refused in 32 s, an output without a driver
     - proved equal in 873 s
   * - ``mdl_wb``
     - refused in 14 s, an output without a driver
     - stopped unfinished at 11:41 UTC
   * - ``mdl_snp``
     - refused in 10 s, an output without a driver
     - proved equal in 137 s
   * - ``mdl_amo``
     - refused in 12 s, an output without a driver
     - proved equal in 81 s
   * - ``mdl_pf``
     - refused in 15 s, an output without a driver
     - proved equal in 168 s
   * - ``mdl_ras``
     - refused in 20 s, an output without a driver
     - no answer (exit 2) after 904 s
   * - ``mdl_csr``
     - proved equal in 31 s
     - proved equal in 31 s

The proofs of the first column ran two at a time with a budget of 1,800 s
each, from 11:20 UTC, and those of the second column two at a time with a
budget of 900 s each, at the same time. A proof without an answer within its
budget counts as a failure.

Proofs in parts
---------------

The MSHR file, the pipeline and the RAS unit keep their sub-modules as
modules through synthesis and layout (``PNR_PARTED_UNITS`` and
``PNR_PARTS_<unit>`` in the Makefile). Such a unit can be proved in parts:
each sub-module of the netlist against its RTL at the parameters of its
instance, and the unit's top level against the RTL of the unit with the
sub-modules as black boxes on both sides. The three load lanes, for example,
are three variants of ``mdl_pipe_load_lane`` in the netlist, and each one is
proved at the ``PORT`` of its instance. The MSHR file (``PNR_SPLIT_UNITS``)
is always proved in parts. The pipeline and RAS are proved whole, and in
parts only if the whole proof fails, so a layout does not have to be redone
when one of them gives no answer. ``eq/proofs.txt`` lists the proofs of a run, and
every one must pass. The flow's notes in ``tools/README.rst`` describe how
the parts are found.

No layout was run for these results. We synthesized the design at
``PNR_PARAMS`` as ``make pnr`` does, once with the twelve units kept (the
settings of the last layout) and once with the parts kept as well (``make
pnr-synth``), and proved the netlists in place of the routed one (``make
pnr-proofs PNR_NETLIST=...``). The router read the netlist with the parts
kept, ran the layout's hook and wrote it out again, and every kept module and
part instance kept its name.

Once the load lanes are modules, the register whose clock pin times the
ports (``u_pipe/g_load[0].u_lane.s1_q[0]``) is named
``u_pipe/g_load[0].u_lane/s1_q[0]``. The layout would have stopped at its
first read of the constraints, and synthesis timed the ports from the clock
port instead. ``syn/constraints.sdc`` now looks for both names, and the
router found the pin in the new netlist with the layout's check on. The
proofs below ran on the netlist synthesized before that fix, and we reran
them on the new one (see below).

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Synthesis at ``PNR_PARAMS``
     - Cells, registers, area
     - Layout estimate of synthesis
     - Worst slack, ideal clocks
   * - Units kept
     - 339,957, 59,457, 58,899 um2
     - +48 ps
     - -231.8 ps
   * - Units and parts kept, ports timed from the clock port
     - 338,587, 59,776, 58,965 um2
     - +5 ps
     - -328.7 ps
   * - Units and parts kept, ports timed from the lane register
     - 339,472, 59,776, 59,062 um2
     - +24 ps
     - -329.0 ps

Keeping the parts costs 24 ps of the layout estimate and 0.3% of the area,
because logic no longer moves across their borders. The latest path of the
estimate now lies in the write-back unit (``u_wb/word_evt_q[7]``), and the
worst path by ideal clocks in the MSHR file (``u_mshr/entry_q[810]``). The
proofs ran at most two at a time on a machine shared with other jobs, and
none held more than 3.2 GB (the pipeline's whole proof).

.. list-table::
   :header-rows: 1
   :widths: 16 28 28 28

   * - Unit
     - Units kept, whole
     - Units and parts kept, whole
     - Units and parts kept, in parts
   * - ``mdl_pipe``
     - proved, 193 s
     - no answer after 1,555 s
     - proved: top level 21 s, eight parts 17 s to 67 s
   * - ``mdl_arr``
     - not run
     - proved, 336 s
     -
   * - ``mdl_mshr``
     - no answer, stopped after 2,752 s
     - not run
     - seven parts proved in 5 s to 69 s, no answer from
       ``mdl_mshr_write`` (490 s) and the top level (266 s)
   * - ``mdl_rq``
     - proved, 77 s
     - proved, 16 s
     -
   * - ``mdl_link``
     - not run
     - proved, 551 s
     -
   * - ``mdl_ufill``
     - proved, 232 s
     - proved, 104 s
     -
   * - ``mdl_wb``
     - not run
     - proved, 32 s
     -
   * - ``mdl_snp``
     - proved, 74 s
     - proved, 37 s
     -
   * - ``mdl_amo``
     - proved, 38 s
     - proved, 10 s
     -
   * - ``mdl_pf``
     - proved, 138 s
     - proved, 19 s
     -
   * - ``mdl_ras``
     - proved, 229 s
     - proved, 393 s
     - proved in a separate run: top level 30 s, four parts 8 s to 19 s
   * - ``mdl_csr``
     - proved, 29 s
     - proved, 6 s
     -

The first column ran on the netlist with the units kept, with a budget of
3,600 s and the checker's default thread count. The second and third columns
are one ``make pnr-proofs`` run on the first netlist with the parts kept,
with the default budget of 1,800 s and one thread a proof
(``PNR_PROOF_THREADS=1``), except the parts of RAS, which we proved in a
separate run on the same netlist because its whole proof passed. The
pipeline's whole proof has no answer on this netlist, where it took 193 s
with the units alone kept, and the checker found no partner for 1,063 of its
registers. The run then proved it in parts, as intended. Of its 28 proofs,
26 passed, and the two of the MSHR file failed.

The rerun on the netlist synthesized after the fix, again with one thread a
proof and the default budget, gave the same picture. Ten units were proved
whole (``mdl_arr`` 331 s, ``mdl_rq`` 33 s, ``mdl_link`` 536 s, ``mdl_ufill``
89 s, ``mdl_wb`` 42 s, ``mdl_snp`` 27 s, ``mdl_amo`` 8 s, ``mdl_pf`` 15 s,
``mdl_ras`` 440 s, ``mdl_csr`` 9 s). The pipeline's whole proof had no answer
after 1,498 s, and in parts its top level (11 s) and its eight parts (8 s to
26 s) were proved. Seven parts of the MSHR file were proved in 8 s to
67 s, while its top level and ``mdl_mshr_write`` had no answer after 304 s
and 493 s, on the same outputs as before. Of the 28 proofs, 26 passed.

The MSHR file has no answer either way, and the cause is in its RTL, not in
its size. In parts, seven of its eight sub-modules were proved within 69 s,
but ``mdl_mshr_write`` and the unit's top level ended without an answer
after 490 s and 266 s, and the checker named the outputs that it could not
match: ``view_o`` (215 bits) and ``view_error_o``. Both read one entry at
``view_idx_i`` (``entry_q_i[view_idx_i]`` in ``mdl_mshr_write``,
``entry_bad[view_idx_i]`` in ``mdl_mshr``). The index has 5 bits and the
file has 8 entries at these sizes, so the read can pass the end, where the
RTL gives x. Synthesis warns of both reads, and the reference marks
``view_error_o`` as an output that can be x. Our proof job requires the
netlist to agree with the reference whatever value such an x takes, and the
checker reports that the difference may rest on it. In the design the index
comes from the fill unit and stays below ``MSHR_ENTRIES`` (the assertion
``view_in_range``), but a unit proof leaves the unit's inputs free. On
copies of the three jobs in which an x of the reference may take any value
that serves (the setting is named in ``tools/README.rst``), the checker
proved ``mdl_mshr_write`` equal in 18 s, the top level in 15 s and the whole
unit of the first netlist in 204 s. We left the job as it is, because with
that setting a pass says less for every x of the unit. The whole proof of
the first netlist was stopped without an answer after 2,752 s of its
3,600 s, once the proofs in parts had shown the cause.

The RTL now defines both reads for every index. They take the index bits
that an entry needs (three at 8 entries, four at 16), and at 24 entries an
index past the last entry reads zero and no error. At the sizes of a power of
two this is the logic that synthesis made before, and full-size synthesis
gives the same figures as before the change. The job kept its setting. On
the netlist that ``make pnr`` synthesized from this RTL (units and parts
kept), the top level of the MSHR file and its eight parts were proved equal
(``make pnr-proofs`` with ``PNR_UNITS=mdl_mshr``, one proof at a time with
two threads): the top level in 33 s, ``mdl_mshr_write`` in 12 s, the others
in 8 s to 116 s.

Outputs that nothing reads
--------------------------

The router removes the drivers of unit outputs that nothing in the top
reads, such as the set bits of a load lane above the eight sets or a bit of
the retry queue's injection, and the equivalence checker refuses a compared
output without a driver. Each proof therefore compares only the output bits
that the routed netlist reads. Before the proof we check every output bit of
the module at each of its instances in the routed netlist, and a bit is left
out only if its net reaches no cell, no input of another unit that the
unit's routed body reads, and no output of the parent that is read in turn.
An input that a unit leaves unread, such as a tag write's set bits above the
eight sets at the array, does not matter to that unit's outputs, which its
own proof shows against its RTL. The bits that were left out are listed in the
proof's ``left_out.txt``, and its results line counts them.

The top level of a unit proved in parts leaves out, in the same way, the
inputs of a part that the routed part does not read, which the router
leaves open or on a net without a driver. This is sound because the part's
own proof shows that its RTL outputs do not depend on them either.

The router can also move logic across the ports of a part and give it ports
of its own. In the last layout the MSHR write stage gained four in the setup
repair after the clock tree, where an inverter in the MSHR file's top level
now feeds logic inside the stage. Such a part no longer matches its RTL
alone, so it is proved together with its unit's top level, whose reference
then keeps the part's RTL in place of its box.

Full size
---------

The full-size block (default parameters) was laid out under the stock flow
of ``syn/config.mk`` and ``syn/constraints.sdc`` at the revision before
these changes (``make pnr PNR_PARAMS= JOBS=4``, with the gate-level checks
skipped). Synthesis gave 554,670 cells, 103,870 um2 and a die of 513 um. The
run started at 05:17 UTC under a load of 12 to 40 and was stopped after 91
minutes, in the setup repair of clock tree synthesis, to make room for the
proofs of the first attempt (below): synthesis took 11 minutes, floorplan and macro placement 9,
global placement 40, resizing 7, detailed placement 8 and clock tree
synthesis 16 until it was stopped. Clock tree
synthesis built a tree of 587 ps to 619 ps at WC, and its setup repair had
reached +43 ps. Routing could not have ended within the three hours, so the
sizes of ``PNR_PARAMS`` stand.

A second full-size run (``make pnr PNR_PARAMS= JOBS=2``, niced, with the
gate-level checks) started at 09:26 UTC on the RTL before the last changes
to the miss decision, the store lanes and the repair. Synthesis gave 578,845
cells (93,350 registers) and 106,434 um2, and all three gate-level checks
passed on that full-size netlist. The run was stopped at 09:52 UTC, 11
minutes into global placement, because the machine had 2 GB of its 23 GB
left while two top-level proofs held about 9 GB and the layout at the
reduced sizes was starting. It showed nothing beyond the first run.

Earlier runs
------------

The first attempt at these sizes had the prefetcher's spine at the west
side with 8 um channels and the ports on a virtual clock aligned with the
tree. It was resumed from detailed placement after a change to the hooks,
so it was not a run from the start. Clock tree synthesis inserted 69,979
hold buffers, the worst setup slack after global routing was -3.7 ps, and
detailed routing stopped with nets unrouted and 1,357 violations, 1,289 of
them at the west pin edge of the prefetcher's spine. All twelve units of its
netlist after clock tree synthesis were refused by the equivalence checker,
and of its synthesized netlist ten units were proved while ``mdl_mshr`` and
``mdl_pipe`` gave no answer within 900 s.

Before these changes, ``make pnr`` at the same sizes on a flat netlist
(312,413 cells) left 1,469 router violations at the pin edges of the
prefetcher's register files, which the macro placer had packed 2 um apart,
and 1,205 with a 10 um halo, at the four whose pins faced the core edge.
Extraction refused those layouts, and the proof of the whole routed netlist
ended without an answer after its hour. Clock tree synthesis then inserted
54,119 hold buffers.

Seed sweeps
===========

Each random test of the list runs on one seed. Before a release we run them
over many more seeds, with other top parameters and miss modes, from lists in
the format of ``dv/tests.list`` kept in the build folder, for example::

    make test TESTS=build/sweep/a.list JOBS=2

Rows that fail in a sweep are reduced to the shortest one that shows the fault,
and only that row joins ``dv/tests.list``. The random tests take these
plusargs on top of their own settings, so that a sweep can reach states that
the listed rows reach rarely:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Plusarg
     - Effect
   * - ``+MODE=N``, ``+WATERMARK=N``
     - every cache is held in miss mode N or at watermark N from the start and
       again after each reset, and the register is read back and checked (a
       watermark above the MSHR file reads as its size)
   * - ``+MODE_PERIOD=N``
     - the mode of every cache changes every N/2 to 3N/2 cycles, and the
       watermark takes every value from 0 to one past the MSHR file. It
       starts after the test's own restart, and ``reset_mid_traffic`` ignores
       it, because an APB write cut by a reset would resume without its setup
       phase.
   * - ``+STORE_PCT=N``, ``+RFO_PCT=N``
     - the share of stores and RFOs in the traffic, in percent
   * - ``+DEPTH=N``
     - how many loads and stores a cache may have queued or outstanding before
       the traffic waits (24 unless the test sets it)
   * - ``+POOL_LINES=N``, ``+POOL_SETS=N``
     - the size of the pool of lines and the number of sets it spans, for
       every test that builds a pool
   * - ``+SHARED_PCT=N``
     - the home node grants S to N percent of READ_SHARED reads even when no
       other cache holds the line, so that stores upgrade from S

A pool of 14 lines in one set keeps two lines evicting, so loads, stores and
fills meet on a few lines all the time. ``random_hot`` alone fills its six
lines once and then only hits. Every test also prints the most read IDs that
were outstanding at once for each cache, which shows how close the traffic
came to the ID limits.

Results of the sweeps
---------------------

The sweeps for this release ran 385 simulations in the simulator, on seeds
that are not in the list. Each random test ran on plain seeds and with the
plusargs above (every miss mode, watermarks 0, 1, 16 and 31, mode churn, ID
pressure, hot evicting pools and S grants), and the directed ``id_limits`` ran
at watermarks 0, 1, 16 and 31 and at the limits of 8 and 24 entries. The other
parameter sets are those of the test list: 8 and 24 MSHR entries, retry
queues of 16 and 32, 8 prefetch-queue entries, and 8 sets with the smallest
queues and MSHR file.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Test
     - Default parameters
     - Other parameter sets
   * - ``random_llc``
     - 37
     - 23
   * - ``random_l2``
     - 26
     - 3
   * - ``random_hot``
     - 41
     - 15
   * - ``random_backpressure``
     - 19
     - 14
   * - ``random_credit_starve``
     - 20
     - 11, one failed (bench)
   * - ``random_modes``
     - 10
     - 9
   * - ``random_errors``
     - 18
     - 8
   * - ``random_snoops``
     - 20
     - 8
   * - ``random_stress``
     - 16
     - 9
   * - ``random_tlb``
     - 11
     - 2
   * - ``random_prefetch``
     - 20, two failed (bench)
     - 6
   * - ``reset_mid_traffic``
     - 16
     - 14
   * - ``id_limits``, ``store_load_fill_ports``, ``full_file_retries``
     - 6
     - 3

No run showed a design fault. The three failures were in the bench and are
fixed. ``random_prefetch`` in the Homeless modes (seeds 4045 and 4046) took a
prefetch sent as READ_L2 for an error, although the mode table sends a
prefetch that may not allocate as READ_L2 in those modes.
``random_credit_starve`` with ``+MODE_PERIOD=6`` at 24 MSHR entries (seed
9036) restarted the cache in the middle of an APB write of the mode changer,
and the write resumed without its setup phase, which the register block's APB
assertion caught. After the fixes both seeds pass, and so do five more seeds of
``random_credit_starve`` with ``+MODE_PERIOD=6`` (counted in the table).

The sweeps left out the rows with two caches and the atomics, which section
Seed sweeps of two caches, errors and reset covers. ``random_l2`` and ``random_tlb`` ran on only a few
seeds at other parameters. Most rows ran on fewer than 20 seeds at each parameter set, as the
table shows. ``+MODE_PERIOD`` was not combined with ``reset_mid_traffic`` or
``random_prefetch``, and no sweep ran in Verilator. The plusargs raise the
rate of meetings on one line, but no cover point counts how often a store, a
load and a fill met in one cycle in a random run.

What was run
============

Both models pass ``make model`` in their committed form. The tests, proofs,
mutants, synthesis and layout report through their own make targets, and the
README gives the measured results. The tests marked known issue fail on the
current design, and ``dv/known_issues.list`` gives the reason for each.

The decision tests and the rows that exercise the miss decision (every
``window_*`` row, ``reclaim_alloc_latency``, ``reclaim_three``,
``reclaim_beat``, ``reclaim_unsent``, ``reclaim_unsent_one_credit``,
``reclaim_beat_single_victim``, ``mode_trace_counters``, ``random_modes``,
``random_llc``, ``random_stress``, ``homeless_d2p_once``,
``full_file_retries`` and the rows at 8 and 24 MSHR entries, 55 in all) were
run on the serial decision and on each version of the parallel one. On the
serial decision 52 passed. ``reclaim_beat_single_victim`` and
``window_reclaim_victim_lost`` failed because a first beat in the decision
cycle did not keep its entry and a waiting header kept the next prefetch entry
from reclaim as well, and ``window_reclaim_at_untracked_limit`` failed because
an RFO above a same-cycle reclaim still sent its untracked read. On the
parallel decision that dropped the issue's pick from the victims, 54 passed
and ``window_reclaim_victim_lost`` failed in one round of its header setup,
with the demands' S3 one cycle before the first header left. The pick now
stays a victim, and the checks of that test in the header's own round are
now exact. The 53 rows of the list named above, ``sets8_random_llc``,
the seven ``unit_mshr_*`` rows, ``props_unit_mshr_random`` and
``props_random_llc`` pass on it, and so do ``mshr_decide_4`` and
``mshr_decide_16``, whose reference needed no change because the victims are
inputs of the proof.

The rows of the cancelled-plan and beat-sweep tests (``window_cancelled_plan_*``,
``reclaim_alloc_beat_sweep`` and their rows at 8 and 24 entries, ten in all)
were written from the ports and the specification alone and run on the
decision in one cycle of the current design, where all ten pass. In every gap
of 0 to 3 cycles the tag write cancelled the first miss in 3 of the 17 rounds
of each sweep, and the victim's first beat fell in A's S3 and in its S4 in one
round each. Each allocation checked in ``reclaim_alloc_beat_sweep`` took 1
cycle after its tag result. These rows were not run against planted faults of
the decision, because they were written without reading the RTL.

Each decision test was also run on a copy of ``rtl/`` under ``build/`` with one
line of the decision, the victim choice or their counts changed, and failed
there. The changes below were made on the serial decision and again, where
the line still existed, on the first version of the parallel one.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Line changed
     - Rows that failed
   * - A kept victim does not move up past a dropped one
     - ``mshr8_reclaim_lanes_on_prefetches``, ``window_reclaim_victim_beat``
   * - Three reclaim candidates instead of six
     - ``window_reclaim_victim_beat``, ``mshr8_window_reclaim_victim_beat``
   * - A demand's hit on an entry does not drop it from the victims
     - ``mshr8_reclaim_lanes_on_prefetches``, ``window_merge_then_reclaim``
   * - A first beat does not drop its entry from the victims
     - ``window_reclaim_victim_beat``, ``mshr8_window_reclaim_victim_beat``,
       and with more errors ``reclaim_beat_single_victim`` and
       ``window_reclaim_victim_lost``, which failed on the unchanged serial
       decision too
   * - A merge makes its entry a demand entry one cycle late
     - ``window_merge_then_reclaim``
   * - On the current parallel decision, a first beat keeps its entry only
       from the cycle after the response channel takes it
     - ``reclaim_beat_single_victim``, and ``window_reclaim_victim_lost`` with
       its beat rounds
   * - The issue's pick in the decision cycle dropped from the victims (the
       design before the pick stayed a victim)
     - ``window_reclaim_victim_lost`` in the round one cycle before the first
       header
   * - A reclaim of the issue's pick does not keep it out of the issue
       register
     - ``window_reclaim_sweep`` and ``window_reclaim_victim_lost`` (wrong load
       data, and the assertions ``claim_of_viewed_entry`` and
       ``entry_found_by_line``)
   * - A prefetch-class miss follows a demand of its line
     - ``window_same_line_three_ports``
   * - Every port of a cycle takes the first retry-queue place
     - ``window_rq_room``
   * - The retry-queue room leaves out the last cycle's pushes
     - ``window_rq_room``
   * - A reclaim takes a retry-queue place
     - ``window_rq_room_reclaim``
   * - Every prefetch of a cycle reads the first watermark bit
     - ``window_watermark_second_miss``
   * - The untracked room leaves out the reclaims of lower ports, or of the
       last cycle
     - ``window_reclaim_at_untracked_limit``
   * - A demand ignores its line's one-shot read on the request channel, or
       places its own while that read waits in the queue
     - ``window_oneshot_waiting_demand``

Most of these were also caught by assertions of the design. The first-beat,
last-cycle push and late-merge changes were run again with the assertions
compiled out, and the bench's own checks (the reference model, the port
checks and the hang watchdog) failed each of them. A demand that places its
own one-shot read while its line's read waits in the one-shot queue was not
caught by ``window_oneshot_waiting_demand`` while that read had only one read
ahead of it. With two reads ahead, the test fails on that change in the
parallel decision (two READ_L2 of one line).

The prefetcher tests and the miss-mode trace with the prefetcher on pass at
the seeds of the test list, and passed again at two or three other seeds each
(one for ``prefetch_stream``), which are not in the list. On the current
design, over 3,000 loads with the start line in the page drawn from the seed,
``prefetch_stream`` measured ``fill_channel_busy`` at 93.27%, 87.17% and
91.40% at strides of 64, 128 and 192 bytes, from lines 39, 4 and 39 (99.94% to
100% for the loop unrolled over three ports), ``prefetch_stream_engine_stride``
at 88.29%, 93.06% and 93.69%, ``prefetch_stream_engine_both`` at 83.04%,
88.33% and 92.00%, and ``pfq8_prefetch_stream`` at 92.90%, 92.92% and 93.31%.
With every load on port 0 the stream measured 97.75%, 95.50% and 93.46% with
the stride engine and 97.67%, 94.04% and 92.75% with both. The mean
fill-buffer residency, from a fill's first Data beat to its CompAck, was 15.16
to 16.03 cycles on the three ports and 15.91 to 16.00 on port 0, against the
16 cycles that 8 slots allow at one line per two cycles, and each row fails
above that. Four more seeds a pattern gave the ranges of the README's results
table. In
``prefetch_port_wait`` every port waited at most one cycle for a forced slot
and accepted 0.86 loads a cycle (0.89 with 8 entries), and every ready-low
cycle was a forced cycle of the model.

Some prefetcher checks are bounds rather than exact values, for these reasons:

- The model knows the lanes' sources only from the port valids, so it predicts
  the cycle in which a line is taken only while no fill return, replay or
  retry-queue load enters a lane. The busy-port phase of
  ``prefetch_port_wait`` and the held part of the mode trace meet that
  condition, and the directed streams meet it outside the cycles of a fill's
  merged-load returns, which can delay a take but not change the order of the
  reads. In ``prefetch_stream`` and ``random_prefetch`` only the lines offered
  to the queue and the training drops are exact.
- Whether a prefetch meets a demand miss on its line in S3 depends on when the
  demand's fill is installed, which the specification does not give as a
  cycle. ``CNT_PF_DROP`` is therefore bounded by the prefetches that meet a
  demand for certain (within 12 cycles of its tag result) and those that may,
  and a prefetch that may meet one is allowed to send no read.
- ``CNT_MSHR_FULL`` is exact while the mode trace holds every response: it
  grows by one a cycle, and its first value follows from the first busy cycle
  of a missing load's entry and the cycle up to which a counter read counts.
  Where an RFO or a prefetch takes the last entry, whose first busy cycle the
  specification does not give, the first value is bounded within two cycles.
  After the release only bounds are checked, because the retry queue's
  wake-ups are left to the design.

The four mutant rows of the load lane, the maintenance lane, the store lane's
tag compare and the link were run with ``make mutants`` on a copy of the table
holding only them. The two with new checks are killed, and ``make
mutant-proofs`` proves the two equivalent rows. The proof was also run on a
copy of a row that is not equivalent (the store lane's inverted S2 retry), and
it fails there, which shows that it can fail. Of the two store lane rows
that survived then, the granted bank read of a partial store was later proved
equivalent and the check for a line being installed is waived, as the section
Mutants describes.

The AMO sequencer was split into ``mdl_amo``, ``mdl_amo_pass`` and
``mdl_amo_data``, and the store lane into ``mdl_pipe_store_lane`` and
``mdl_pipe_store_write``. ``make equiv`` proved ``mdl_amo`` and
``mdl_pipe_store_lane`` (at ``PORT`` 0 and 1) equal to the modules before the
split, and with the pass decision inverted by a one-line edit the same check
reported the sequencer not equal. On the split design the 30 rows of the
atomics, stores, TSO and partial stores (with ``unit_amo`` and
``props_random_atomics``) pass, the three mutant rows on these files that join
CI are killed by their tests, and ``make mutant-proofs`` proves the two
equivalent rows of the store lane. The three top-level proofs, which read
these files, passed on a heavily loaded machine: ``top_answers`` in 3,522 s,
``top_loads`` in 1,146 s and ``top_copies`` in 518 s. A first run of
``top_copies`` beside the other two ran out of its 2,400 s bound at frame 22
of 24, after its model had taken 26 minutes to build.
Synthesized alone, each of the two modules
gives the same cells, area, registers and worst slack as before the split. In
full-size synthesis every unit keeps its register count except the link
(4,423 before, 4,429 after), whose RTL did not change, and the worst slack
of ``u_amo`` and ``u_pipe`` is 96 ps and 23 ps lower than before, with 0.9%
more cells in all (see the README's known issues).

The checks added with the poison code, the records of data words and the
release rule were run against the design before each change, and each of them
failed there. ``unit_secded`` reported the old poison pattern (check bits 1
and 0) at two flips from code words. ``amo_error_records`` found no
record of the sequencer's reads and a correctable word left unscrubbed after an
LR. ``injection_campaign_queues`` and ``dirty_victim_uncorrectable`` found no
record of the fill buffer, the write-back buffer or the snoop unit.
``unit_fill_release_late`` saw an ID reused while its late Data still owed a
CompAck, and ``unit_fill_release_late_held`` fails when the ID table does not
look at the late flit waiting in the response register. At the top,
``watchdog_release_late`` now meets a release with a late response (see
Late releases, word records and the atomics model below).

The seven directed tests added last (``homeless_d2p_once``, ``watermark_sweep``
with its two rows at 8 and 24 MSHR entries, ``store_meets_snoop``,
``snoop_meets_upgrade``, ``ecc_clean_refetch``, ``tag_parity_clean`` and
``scrub_after_correct``) were run at the seeds of the test list and at one more
seed each, and ``homeless_d2p_once`` also at 8 and 24 entries. All pass.
``tag_parity_clean`` failed for the release it did not see until the repair
released a clean way invalidated for a bad tag. Their rows at the default size also ran on a Verilator build with the
options of the coverage target and gave the same results and check counts.
Each test was also run on a copy with the checked behaviour broken, and each
failed there:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Broken copy
   * - ``homeless_d2p_once``
     - MODE written as Homeless, which sends no READ_L2 for a demand, and the
       one-shot queue's inverted slot row of the mutant table
   * - ``watermark_sweep``
     - WATERMARK written one above the value the test expects
   * - ``store_meets_snoop``
     - the home node's value after the snoop expected the other way round, and
       the snoop unit's index row of the mutant table (a hang)
   * - ``snoop_meets_upgrade``
     - no data expected from a snoop after the CompAck, and the same snoop
       unit row (a hang)
   * - ``ecc_clean_refetch``
     - a single flip in place of the double, which is corrected and not
       refetched, and the record's syndrome expected for one flip
   * - ``tag_parity_clean``
     - the flip on a dirty line, which loses the way, and the repair pass's
       row of the mutant table, after which the other lines of the set miss.
       Without its release check the test passes on the design.
   * - ``scrub_after_correct``
     - a second flip armed before the first load, so that it lands on the
       scrub's own write, and the scrub queue's entry row of the mutant table,
       which writes a wrong word

The retry queue's wake-up row of the mutant table survives
``homeless_d2p_once``, and the repair pass's row survives
``ecc_clean_refetch``, which meets no parity error.

These tests have limits of their own. In ``snoop_meets_upgrade`` no snoop is
still waiting in the cache when the upgrade's Data arrives, because the home
model builds the Data only after the snoop's response. ``homeless_d2p_once``
holds the L2Acks of its merged lines until entries are free, because the
specification does not say whether a second demand of a line, missing again
against a full file after the line's L2Ack, sends a READ_L2 of its own.
``watermark_sweep`` uses RFOs as its prefetch-class misses and no prefetches
of the prefetch queue. ``tag_parity_clean`` takes a release of the line or of
a line one tag bit away, since the flipped bit is not seen at the ports.

The rows below were also run on a Verilator build of the bench, made with the
options of the coverage target, on the design as it stood before the MSHR
file's RFO drop, adoption and reclaim changes. Each gave the result it gave in
the simulator on that design, with the same error lines and the same check
counts. They have not yet been run under Verilator on the later design.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Row
     - Simulator
     - Verilator
   * - ``snoop_after_reclaim``
     - pass
     - pass
   * - ``poison_flip``
     - pass
     - pass
   * - ``cmo_ids_reused``
     - pass
     - pass
   * - ``cmo_watchdog_retire``
     - pass
     - pass
   * - ``store_meets_uninstalled_fill``
     - pass
     - pass
   * - ``window_rfo_misses``
     - fail, known issue
     - fail, known issue
   * - ``window_adopt_at_limit``
     - fail, known issue
     - fail, known issue
   * - ``window_reclaim_lane_hit``
     - fail, known issue
     - fail, known issue

The three window rows that failed there pass in the simulator on the current
design and have left the known-issues list. They have not been run in
Verilator since.

Seed sweeps of two caches, errors and reset
-------------------------------------------

The rows with two caches, the error rows and the reset rows were run again at
seeds other than those of the list, with two simulations at a time. The table
gives every finished run of the sweeps. The list rows whose bench code changed
with the knobs of ``random_atomics`` (``random_atomics_*``, ``random_errors``,
``two_cache_errors``, ``random_stress``, ``two_cache_stress``,
``random_snoops``, ``amo_ops``, ``amo_errors``, ``amo_error_records`` and
``injection_campaign``) are counted too, at their own seeds. The runs are too
few for a rate: each group of random rows had between one and 46 seeds, and
most directed rows one.

.. list-table::
   :header-rows: 1
   :widths: 55 15 30

   * - Rows
     - Runs
     - Result
   * - ``random_atomics`` with error responses, CMO errors, flips (state
       flips left out), poisoned words and resets, in every mode, with
       back-pressure, hot and evicting pools and 8 and 24 MSHR entries
     - 46
     - all pass
   * - ``random_atomics`` with four resets and no other knob
     - 2
     - all pass
   * - ``random_atomics`` as in the list, every mode, back-pressure, hot and
       evicting pools, 16 retry-queue and 8 prefetch-queue entries, and the
       property row
     - 19
     - all pass
   * - ``random_stress``, ``reset_mid_traffic``, ``random_errors`` and
       ``random_snoops`` with one and two caches, ``random_stress`` with 8
       and 24 MSHR entries
     - 26
     - all pass
   * - ``random_modes``, ``random_hot``, ``random_llc`` and
       ``random_backpressure`` with two caches
     - 7
     - all pass
   * - Directed rows of atomics, snoops, errors and reset (``amo_*``,
       ``cbo_*``, ``lr_*``, ``snoop_*``, ``injection_*``, ``poison_flip``,
       ``ecc_double_bit``, ``dirty_victim_uncorrectable``,
       ``reset_with_misses_in_flight``)
     - 22
     - all pass
   * - ``state_parity_clean`` and ``upgrade_error_response``
     - 3
     - fail, known issues

In these runs ``state_parity_clean`` still expected no write-back of a clean
line, and a run of ``random_atomics`` with state flips failed in the same way,
because the snoop found the clean line in the write-back buffer. After the
specification gave the write-back as the rule, both tests were changed, and
``state_parity_clean`` and four runs of ``random_atomics`` with state flips
pass. Not
run in the sweeps were ``adopt_shared_upgrade``, ``cmo_ids_reused``,
``cmo_watchdog_retire``, ``ordered_retry``, ``poison_response``,
``prefetch_reset``, ``error_response``, ``error_response_merged``,
``watchdog_missing_response`` and the correctable ``ecc_*`` rows, and no row
was run under Verilator.

Verilator does not start a class handle declared in a function at null on
every call when a test task with delays inlines that function. The handle keeps
the value of the previous call instead. ``snoop_after_reclaim`` failed there
for this reason, because the home model's ``snoop_ahead`` sent every snoop
after the first round to the first round's line. A handle that is read before
it is written must therefore be set to null by an assignment.

Late releases, word records and the atomics model
-------------------------------------------------

``watchdog_release_late`` and ``amo_error_records_clean`` are new, and
``injection_campaign_queues`` now checks each word record of the fill buffer,
the write-back buffer and the snoop unit field by field. The three rows pass
at their list seeds in the simulator and in a Verilator build with the options
of the coverage target, with the same check counts in both (4,937, 1,042 and
9,362). The campaign then gained a check that the read or write-back carrying
each word was found (9,386 checks), which was run in the simulator only. In ``watchdog_release_late`` the second late Data's first flit was
taken from two cycles after the release's access phase to five cycles before
it, and in the rounds with the request channel held the new loads took the
released IDs again as soon as their CompAcks had gone.

Each was run on a copy of the RTL with the checked behaviour broken, and each
failed there:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Broken copy
   * - ``watchdog_release_late``
     - the link's ID table lets a release through while a late first flit of
       its ID waits in the response register (the late Data's CompAck is
       never sent, first seen with the flit two cycles after the access
       phase), and, in a second copy, lets a release free a quarantined ID
       whatever late flit was seen (the same, at one cycle)
   * - ``amo_error_records_clean``
     - the error unit takes an uncorrectable word that the sequencer read
       in a clean line as one to refetch (a class 2 record of unit 5 and no
       record at the next load). ``amo_error_records`` passes on that copy.
   * - ``injection_campaign_queues``
     - word records logged with info 0 (the write-back records, which expect
       ID 56), and, in a second copy, with the address of word 0 of the line
       (the fill-buffer and snoop records). The campaign as it was before
       passes on both copies.

After the fix of the atomics model, the eight ``random_atomics`` rows of the
list were run at their list seeds and at seeds 1001 to 1020 with their own
words, two simulations at a time in each simulator. The Verilator runs used
a build with the options of the coverage target, less coverage and at
``-O1``, and ``random_atomics_standard`` also ran at its list seed under
``make coverage``. Twenty seeds a row were planned in the simulator too, but
only eight had finished when the sweep was stopped. The simulator's other
twelve seeds, 1009 to 1020, were run later on the design of this release
(after the repair fix below), from lists in the build folder that copy each
row's words with its seed replaced, two simulations at a time:

.. code-block:: none

   make test TESTS=build/sweep/atomics_1009.list BUILD=build/sweep/b1009 JOBS=2

``random_atomics_injection_wb_alloc`` has the words of
``random_atomics_injection`` and another seed, so at these seeds the two rows
are one simulation, which ran once and counts for both.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Row
     - Simulator, seeds 1001 to 1008
     - Simulator, seeds 1009 to 1020
     - Verilator, seeds 1001 to 1020
   * - ``random_atomics_standard``, ``_homeless``, ``_d2p``, ``_reclaim``,
       ``_modes``, ``_hot``, ``_evict``
     - 8 each, all pass
     - 12 each, all pass
     - 20 each, all pass
   * - ``random_atomics_injection`` and ``_injection_wb_alloc``
     - 8, all pass
     - 12, one failed (seed 1015)
     - 20, one failed (seed 1006)

Every row also passed at its list seed in both simulators. At seed 1006 the
write-back buffer's assertion ``alloc_line_not_held`` fired in Verilator one
cycle after the WbAck of a CBO.CLEAN's WRITE_CLEAN, while flips were armed.
The simulator's run of that seed takes other timing and passes, so the cause
is not known. The seed joined the list as ``random_atomics_injection_wb_alloc``
with its reason in the known issues. A trace of the write-back buffer later
showed the cause. The flip had landed on the CBO.CLEAN's own state write, and a
repair pass wrote the way back while the WRITE_CLEAN slot of the same line
still waited for its WbAck. The repair now drops such a way instead (see
*Meadowlands-L1D microarchitecture*, Errors), ``state_parity_write_clean``
sets up the case directly and failed on the old design in the simulator, and
both rows pass in both simulators.

At seed 1015 ``random_atomics_injection`` failed in the simulator with a
design fault. Its first error is ``cache 1 sent REQ_WRITE_BACK for line
0000006dd11ef21c while ID 0 is outstanding for it`` at cycle 36125. A trace
of cache 1 shows the cause. The cache held the line in S, a flip had left its
way with a bad state, and a READ_UNIQUE of the line was out for a store. Its
Data arrived at cycle 36102, and the fill's pass replayed twice. The repair
pass on the set (S3 at cycle 36117) took the way as maybe dirty and moved it
to the write-back buffer, six cycles before the fill's pass installed the
line with the store. The WRITE_BACK left at 36125, ahead of the fill's CompAck
at 36128, and the home node took its stale data, so the store was lost. The
cache reads only lines that it does not hold in E or M, so a read of the
line in flight shows that the bad way was clean and could be dropped, as the
repair already does for a CBO's line. The repair has no view of the cache's
reads, so a fix needs a search of the link's ID table for the line, and the
RTL was not changed. The seed joined the list as
``random_atomics_injection_repair_fill`` with its reason in the known issues.
The new row fails in the simulator under ``make test`` and passes in
Verilator under ``make coverage``, whose run of the seed takes another
course (54,088 cycles against 52,998), as seed 1006 did the other way round. The repair now drops such a way (see A repair write-back ahead of a read's
CompAck below), and the row passes in both simulators.

At 10 of the 12 seeds (all but 1011 and 1019), the four rows that differ
only in ``+MODE`` (``_standard``, ``_homeless``, ``_d2p`` and ``_reclaim``)
gave the same run, with the same checks and cycle count. The decision reads
the mode only for a miss that cannot take an entry, and these runs held at
most 13 read IDs of a cache at once against 16 MSHR entries, so the four
rows cover the miss modes more thinly than their names suggest.

The directed rows that use the atomics
model (``amo_*``, ``lr_*``, ``cbo_*``, ``cmo_*``, ``ordered_retry`` and
``state_parity_clean``) and ``props_random_atomics`` pass in the simulator
with the fixed model.

The next read header and the store merge's record
-------------------------------------------------

The entry that the issue picks in the decision cycle now stays a reclaim
victim, as the rule for the next read header gives (interface specification,
Miss modes at the link), and a partial store that merges into a correctable
word in the fill buffer logs a record (Records of data words). The header
rounds of ``window_reclaim_victim_lost`` are checked to that rule, including
the round of the header's own cycle, which used to accept either outcome. The
MSHR unit testbench no longer lets a reclaim skip the issue's pick. The
injection campaign (``injection_campaign_queues``) gained one case for each
word of the line, a single flip under a partial STORE in the even words and
under a full STORE in the odd ones, with the record's fields taken from the
request log and the testbench's syndrome of one flip.

The new checks were run on copies of the RTL under ``build/``:

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Copy
     - Result
   * - The design before the change (the pick dropped from the victims)
     - ``window_reclaim_victim_lost`` fails in the round one cycle before the
       first header, in both groups of its header setup. The seven
       ``unit_mshr_*`` rows pass there, so the unit testbench's stricter
       check has not been shown to catch the old design.
   * - No record for the store merge
     - ``injection_campaign_queues`` finds no record in the four partial-store
       cases
   * - A record for full stores as well
     - ``injection_campaign_queues`` finds an unexpected record in the four
       full-store cases

On the changed design ``make lint`` passes, and so do 118 rows of the list in
the simulator: the decision rows named in What was run, ``sets8_random_llc``,
the ``unit_mshr_*``, ``unit_fill_*``, ``unit_ras`` and ``props_*`` rows of
those units, and every row whose name is about errors, injection, ECC,
poison, parity, stores or fills, with ``dirty_victim_uncorrectable`` and
``two_cache_llc``. The proofs
``mshr_decide_4`` (47 s) and ``mshr_decide_16`` (46 s) pass, and so do the
MSHR file's ``mshr_ports`` and its four ``mshr_lemmas_*`` proofs. The mutant rows
of the changed RTL files, moved to their new lines, were run with ``make
mutants``, and all 15 were killed (six in the MSHR file, its issue and its
victims, nine in the fill unit, the fill buffer, the error unit and the top).
The link, write-back, snoop and top-level proofs, synthesis, coverage and
the rest of the list were not run after the change.

The issue's pick as a reclaim victim
------------------------------------

A reclaim of the issue's pick squashes the register's load at the same edge,
and we checked that squash for the hazards it could bring. The link allocates
an ID and spends a credit only when it takes a valid request, so a squashed
load holds neither. The issue has no rotating priority. A reclaimed pick
becomes a demand entry, which is picked first in the next cycle, so an entry
is squashed at most once and each squash costs one header slot. An entry
whose parity check failed is still picked and sent, because its Data answer
its loads with ERROR, and it leaves the victims from the next cycle as it did
before the change.

``window_reclaim_issue_pick`` runs the header setup of
``window_reclaim_victim_lost`` in all four modes, with a lone load or STORE,
alone or with a load of another new line on a higher port in the same cycle
or one cycle later. In modes 0 to 2 nothing is reclaimed, both RFO lines are
read once and each demand waits in the retry queue, with one READ_L2 in the
Homeless-D2P mode. In the reclaim mode the outcome follows the cycle of the
first header:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - First demand's S3
     - Expected
   * - before the header's cycle
     - the other RFO is reclaimed and never sent (one prefetch drop). A load
       in the same cycle sends one untracked read. A load one cycle later
       reclaims the first RFO when it is decided in the header's cycle, and
       otherwise sends one untracked read.
   * - in or after the header's cycle
     - the first RFO is reclaimed and its read goes on untracked, the other
       RFO's read is sent once, and a second load sends one untracked read

Every demand's line is read once with READ_SHARED for a load and READ_UNIQUE
for a STORE. A STORE must be taken at its first pass only in the reclaim mode,
because in modes 0 to 2 it waits in the retry queue and may meet the known
issue below. ``window_reclaim_withdrawn_pick``
sweeps a load across the cycle in which a CBO.CLEAN of the first RFO's line
withdraws its read from the register. A load decided before the withdrawal
reclaims the other RFO and one decided after it reclaims the first, whose read
was never sent. Either way one RFO line is read once (the CBO's line only
after its CLEAN_SHARED), and the sweep must show both outcomes in that order.

Two assertions were added. ``held_entry_line`` (issue) checks that an entry
in the register still holds the register's line, because an entry reclaimed
at the edge of its load is unsent again and still passes
``held_entry_unsent``. ``victim_within_candidates`` (victims) checks that a
victim is found at every rank that a reclaim can use while enough entries are
left after the drops, which is what the six candidates rely on.

The new rows were run on copies of the RTL under ``build/``, each with both
new tests:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Copy
     - Result
   * - The squash removed, so the register is loaded with the reclaimed
       prefetch
     - both fail: the reference model finds a load answered with another
       line's data, the demand's line is never read, the reclaimed RFO's
       line is read and ``held_entry_line`` fires. ``window_reclaim_victim_lost``
       fails too, and ``unit_mshr_random`` and ``unit_mshr_reclaim_race``
       pass.
   * - The squash applied without a load, so a reclaim of the pick clears a
       read that waits for its credit
     - both fail on ``request_handshake``, and the issue-pick rounds also
       lose both RFO reads
   * - The pick dropped from the victims (the RTL before the change)
     - both fail, in the rounds one cycle before the first header and in the
       withdrawal's cycle, with an untracked read in place of the reclaim
   * - An entry counted as sent one cycle after its header is valid
     - ``window_reclaim_issue_pick`` fails where the first or the second
       demand is decided in the header's own cycle. The withdrawal test
       passes, since it has no header in its window.
   * - No squash in a cycle with a withdrawal
     - ``window_reclaim_withdrawn_pick`` fails: a load answered with another
       line's data, two RFO lines read, and ``held_entry_line`` fires. The
       issue-pick test passes.

On the design all four new rows pass, and so do the 52 decision rows (every
``window_*`` and ``reclaim_*`` row, the ``mshr8_*`` rows,
``mshr24_window_*``, ``mode_trace_counters``, ``mshr8_mode_trace_counters``,
``random_modes``, ``random_llc`` and the seven ``unit_mshr_*`` rows), with
``props_random_llc`` and ``props_unit_mshr_random``. The ``mshr_ports`` proof
now proves the two new assertions instead of assuming them, and passes
(129 s), and ``mshr_decide_4`` (33 s), ``mshr_decide_16`` (38 s) and the four
``mshr_lemmas_*`` proofs (174 s to 252 s) pass with them in the RTL, and so
does ``make lint`` on its five parameter sets. ``reclaim_unsent_one_credit``,
``random_llc_id_pressure``, ``random_llc_mode_churn``, ``mshr24_random_llc``
and ``mshr24_mode_trace_counters`` pass as well. The rest of the list, the other proofs, the mutants, coverage and synthesis were not
run.

A STORE that waits in the retry queue was answered RETRY in a few rounds of
the issue-pick test, long after its acceptance (53 cycles in the round we
traced). ``store_waits_in_retry_queue`` sets this up in every mode: every
entry holds a demand, a STORE to a new line waits in the retry queue, and the
demands' Data are let go 0 to 15 cycles after the STORE, which is on each word in
turn. The store-port model counts RETRY answers that come later than t+5. The
interface specification (Stores) allows only the pending store miss's DONE or
ERROR after t+5, and a STORE in the retry queue is the pending store miss.

The retried pass of such a STORE ran through the store lane like any other
store, and a pass that failed was answered RETRY. With the stage signals
printed on a copy of the RTL under ``build/``, the six failing rounds at seed
255 showed two causes. In five rounds a fill installed into the STORE's set
while the STORE was in S1 or S2, so S3 saw the tag write and gave up the miss
port. In the sixth the M lane held the set when the STORE reached S1. The
lane's code shows that the same path also answered RETRY for a lost bank
slot, a busy fill slot, a cancelled miss port, a correctable word under a
partial store and MISS_REPLAY or MISS_RETRY from the decision.

The store lane now keeps a retried STORE whose pass fails in a repass
register and runs it again eight cycles later, ahead of the core port and the
retry queue (microarchitecture, Retry queue). The pending state and any MSHR
entry reserved for the store are kept. Two assertions check that nothing else
of the port waits in the retry queue while the register is full and that only
a retried STORE is held there, and ``repass_not_sent`` checks that a held
store was neither written nor left pending in the MSHR file.

On the design before the change the row fails in 6 of 64 rounds, in every
mode. With the change it passes, with no late RETRY and two repasses at seed
255 (one after a tag write, one after the M lane's set conflict), and it has
left the known-issue list. The 57 rows whose names contain ``store``,
``retry``, ``tso`` or ``ordered``, with ``full_file_retries``, the ``rq_*``,
``window_*``, ``reclaim_*`` and ``unit_mshr_*`` rows, ``random_llc``,
``random_modes`` and ``random_atomics_reclaim``, pass, and so does ``make
lint`` on its five parameter sets. The six mutant rows of the two store-lane
files were moved to their new lines and run: the three joined rows are
killed, the two equivalent rows are proved again by ``make mutant-proofs``
and the waived row is unchanged. The lane's declarations were then given a
named type for the delay and formatted, after which ``make lint``, the six
mutant rows with their proofs and six of the rows above
(``store_waits_in_retry_queue``, ``store_order_replay``,
``store_meets_install``, ``random_llc``, ``amo_ops`` and ``rq_full``) were
run again and pass.

Because the store lane's S0 now has a third source, we also ran 34 rows that
send AMOs, LR/SC and CBOs or stress the store ports: the ``amo_*``,
``cbo_*`` and ``lr_*`` rows, the ``random_atomics_*`` rows of the standard,
Homeless, Homeless-D2P, hot and injection variants, ``props_random_atomics``,
``props_random_llc``, ``random_llc`` at 8 and 24 entries and with a 16-entry
retry queue, ``random_llc_id_pressure``, ``random_llc_mode_churn``,
``random_backpressure``, ``random_errors``, ``random_hot``,
``random_stress``, ``ecc_clean_refetch``, ``ecc_double_bit``,
``state_parity_write_clean`` and both reset rows. All pass. Outside the list,
``store_waits_in_retry_queue`` also passes at seeds 1 to 4 and at 8 MSHR
entries.

The store-port model still checks late RETRY answers only in this row. On a
copy of the bench under ``build/`` that fails every top-level test on a
STORE answered RETRY after t+5, eight store and random rows pass with the
change, and ``random_llc``, ``random_modes`` and ``random_atomics`` at their
listed seeds pass on the design before it too, so the random rows did not
reach the fault. The rest of the list, coverage, the formal proofs and
synthesis were not run after the change.

Take masks with the issue's pick as a victim
--------------------------------------------

The take masks and the prefix-tree counts of the miss decision were merged
with the change that keeps the issue's pick among the reclaim victims. The
victims rank six candidates by the prefix trees, and the issue register's
squash reads the entries taken at the edge, which now come from the take
masks. No test was added for the merge.

On the merged design ``make lint`` passes on its five parameter sets, and 65
rows pass in the simulator: every ``window_*``, ``reclaim_*``, ``mshr8_*`` and
``mshr24_*`` row, ``mode_trace_counters``, ``random_modes``, ``random_llc``,
``full_file_retries``, ``homeless_d2p_once``, the seven ``unit_mshr_*`` rows,
``props_unit_mshr_random`` and ``props_random_llc``. The proofs
``mshr_decide_4`` (66 s), ``mshr_decide_16`` (100 s), ``mshr_ports`` (182 s)
and the four ``mshr_lemmas_*`` proofs (184 s to 351 s) pass. The 21 joined
mutant rows of the MSHR file's modules, moved to their new lines, were all
killed by ``make mutants``, and ``make mutant-proofs`` proved the search's
equivalent row. Full-size synthesis gives a worst slack of -277 ps, at an
entry register of ``u_mshr``, with 558,878 cells. The rest of the list, the
other proofs and coverage were not run.

A repair write-back ahead of a read's CompAck
---------------------------------------------

``random_atomics_injection`` at seed 1015 lost a store in the simulator. The
cache held a line in S with the prefetch bit, a store had sent the line's
READ_UNIQUE, and a load hit that cleared the prefetch bit took a state flip.
The fill of the READ_UNIQUE replayed on the bad state, and the repair pass of
the set wrote the clean copy back six cycles before the fill installed the
line with the store. The home node took the WRITE_BACK ahead of the CompAck
and kept its stale data. The repair now drops a bad state on a line with a
read of this cache in flight, and waits for the CompAck once the read's fill
pass has decided (see *Meadowlands-L1D microarchitecture*, Errors). The seed
joined the list as ``random_atomics_injection_repair_fill``, and
``state_parity_upgrade`` sets up the case directly.

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Copy
     - Result
   * - The design before the change
     - ``state_parity_upgrade`` fails in each of its four rounds with a
       WRITE_BACK of the line while the READ_UNIQUE's ID is outstanding, and
       the other cache then reads the stale word.
       ``random_atomics_injection_repair_fill`` fails with the same first
       error.
   * - The changed design
     - both rows pass

On the changed design ``make lint`` passes, and so do these rows in the
simulator: ``state_parity_upgrade``, ``random_atomics_injection_repair_fill``,
every row whose name is about ECC, parity, repair, injection, lost ways or the
write-back buffer, ``unit_ras``, ``unit_mshr_random``, ``unit_fill_1``,
``unit_fill_cmo_retire``, ``random_llc``, ``dirty_evict`` and the
``props_*`` rows of the top, two caches, the atomics and the MSHR file. The 18 joined
mutant rows of the changed RTL files, moved to their new lines, were all
killed by ``make mutants``. The proofs ``link_reads``, ``link_ports``,
``link_lines``, ``mshr_ports``, the four ``mshr_lemmas_*``, ``top_loads``
(535 s) and ``top_copies`` (364 s) pass. ``top_answers`` was started but
stopped unfinished, so it has not been run on this change.
``random_atomics_injection`` also passes at seeds 1011 to 1014, 1016 and 1017. Full-size synthesis gives a worst slack of -159 ps
(``u_mshr``) and +144 ps for ``u_ras``, against -291 ps and +50 ps for the
design before the CBO repair change, with 558,529 cells. The MSHR file's
decision did not change, so most of that difference is the spread of up to
about 150 ps seen between synthesis runs of the same RTL.

The delta engine's model and rows were run on the design after the merge of
the delta engine, at the seeds of the list. Of the 26 new rows, 24 pass and
``delta_stream_busy`` and ``prefetch_stream_engine_both`` failed and were
listed in ``dv/known_issues.list``. ``prefetch_stream_engine_both`` passes
since the selection rule between the engines changed, and has left the
list. The earlier prefetcher rows (``prefetch_stream``,
the three ``mode_trace_counters`` rows, ``prefetch_port_wait``,
``prefetch_page_cross``, ``prefetch_toggle``, ``prefetch_reset``,
``random_prefetch``, ``random_prefetch_homeless``, the three ``pfq8_*`` rows),
``apb_registers``, ``random_llc`` and ``sets8_random_llc`` pass with the
extended model. Coverage and the mutants of the new files were not run.

.. list-table::
   :header-rows: 1
   :widths: 22 26 26 26

   * - Pattern
     - ``delta_stream_<pattern>_covered``
     - the same under the stride engine
     - ``delta_stream_busy_<pattern>`` (stride, off)
   * - +1 +2
     - 94.1 %
     - 92.3 %
     - 78.2 % (93.4 %, 75.4 %)
   * - +1 +1 +2
     - 94.6 %
     - 94.6 %
     - 79.3 % (81.2 %, 75.4 %)
   * - +1 +1 +1 +2
     - 95.5 %
     - 95.2 %
     - 78.4 % (90.9 %, 75.4 %)
   * - +3 -1 +2
     - 94.6 %
     - 91.7 %
     - 79.3 % (89.8 %, 75.4 %)

With training loads swapped by one or two places (150 to 170 of the 400
loads moved) the covered shares are 94.1, 94.1, 95.8 and 94.6 %. The
prefetch stream on the three ports keeps the fill channel 84.9 % to 94.4 %
busy at a one-line stride with ENGINE at stride and 83.0 % to 88.7 % with both
(README, Known issues).

We traced ``delta_stream_busy`` at its seed with monitors added to a copy of
the bench in the build folder. The fill channel goes idle because of one data
bank, not the link or the home node. Every load of a stream keeps the word
offset of its first load, so all the loads and the fills' writes of that word
meet in one bank, and that bank was busy in 99.9 to 100 % of the window's
cycles in all twelve runs. Each line that the loads use costs the bank one
load read and one fill write, which already fills it at one line per two
cycles. The loads that pass again from the retry queue, or replay after S3,
read it once more, 0.47 times a line with the delta engine and with ENABLE
clear. That holds the read headers to 0.40 a cycle, or at most 2 / 2.47 = 81 %
of the channel. The stride engine does better because its lines that no load
uses cost the bank only their fill write.

The header path never held a read. No header waited for a credit, an ID or a
CompAck, the home node held 15.2 of its 16 credits on average and queued no
response it did not deliver at once, and a read's first beat came 19.3 to 21.0
cycles after its header. With the delta engine and with ENABLE clear, the MSHR
file was full in 1.4 to 3.7 % of the cycles but held only 8 valid entries on
average, because a freed entry is reserved for the oldest retry-queue waiter,
and the waiter gets back into its lane only in a cycle that no replayed load,
fill return or core load takes. An entry stayed free for 28 to 32 cycles
before its next allocation, and 7.7 to 8.4 reads were outstanding against the
9.7 that a 19.3-cycle round trip needs.

The table gives the figures of the +1 +2 stream and, in parentheses, the
range over the four patterns. The test took its first beat count when load 64
was first answered rather than when it was accepted, so its figure read up to
4.6 points low, as the first column shows. The test now counts the beats from
the acceptance of load 64, as its comment states, and prints the figures of
the second column.

.. list-table::
   :header-rows: 1
   :widths: 16 21 21 21 21

   * - Engine
     - figure before the count was mended
     - ``delta_stream_busy`` figure
     - bank busy
     - extra bank reads a line
   * - delta
     - 78.2 % (78.2 to 79.3)
     - 81.1 % (79.7 to 81.1)
     - 100 % (99.9 to 100)
     - 0.48 (0.47 to 0.48)
   * - stride
     - 93.4 % (81.2 to 93.4)
     - 97.1 % (84.7 to 97.1)
     - 100 %
     - 0.27 (0.25 to 0.41)
   * - ENABLE clear
     - 75.4 %
     - 80.0 %
     - 100 %
     - 0.48

Two checks in copies in the build folder support this, and neither was
committed. With each load's word offset turned through the eight banks, the
delta figures rose to 90.7 to 98.1 %. Holding the load ports' ready low while
a demand waits in the retry queue or no MSHR entry is open raised them only
to 84.3 to 86.6 %, because the bank stayed 97.0 to 98.6 % busy.

Before the delta engine, the model updated an entry at the end of the cycle in
which its load left the training queue, under the PF_CTRL value it then knew.
A write that took effect in the update cycle itself was missed, so the model
used the old DISTANCE for that one update. ``delta_mid_stream`` found it with
the stride engine alone. The model now updates the entry in the next cycle,
under that cycle's PF_CTRL.

To see that the delta rows can fail, nine faults were planted one at a time in
a copy of the bench's model in the build folder, and six rows were run
against the design: ``delta_streams``, ``delta_swapped``,
``delta_page_edges``, ``delta_period_change``, ``delta_mid_stream`` and
``both_delta_reset``. A wrong step index, the largest period in place of the
smallest, no rule 4, no rule 5, no restart of the delta run after a stride
win, no restart of the stride run after a delta win, a table kept when the
delta engine is deselected, and offering a candidate that repeats the load's
line were each caught by at least one row (the last by ``both_delta_reset``
and by the last round of ``delta_negative``). The ninth fault ignored the
page crossing in the base count, and no row caught it. We believe it cannot
be seen. The front never passes the first candidate outside the page, so a
load that crossed has moved at least one step past the front and gets
``b = 0`` from ``ahead <= r`` alone. A mutant of the crossing test in the RTL
may therefore be equivalent.

The mutant table's waived rows
------------------------------

``make mutant-proofs`` on the committed table proved all seven equivalent rows
(``7 passed, 0 failed``) in 7 min 34 s on the shared machine, the RAM
wrapper's row in its harness among them. Before the change it had proved the
six rows it then held in 6 min 10 s. ``store_meets_untracked_fill`` passes on the unchanged design
(``make test NAMES=store_meets_untracked_fill JOBS=2``), and so do
``store_meets_install`` and ``store_meets_uninstalled_fill``. ``make
mutants`` was run on tables under ``build/`` that hold the busy-fill row only,
against each of those three tests and ``store_forward``, and the row survived
each, as Waived rows above describes. The harness proof was also run on a
table holding only a fault that is not equivalent (line 33 of
``mdl_ram_1p.sv``), and it failed. In Verilator (``make coverage
NAMES=store_meets_untracked_fill JOBS=1``) the new test passes with the
simulator's counts, but the coverage summary was not made, because lcov was
not installed on the machine. The whole ``make mutants`` stage, coverage and
the rest of the test list were not run again.
With the delta engine's row the table has eight equivalent rows, and a CI
run on a clean clone proved all eight (``8 passed, 0 failed``).

Miss modes with a full MSHR file
--------------------------------

The four rows ``random_atomics_full_*`` and the four older rows that differ
only in ``+MODE`` were run in the simulator at their list seeds, two
simulations at a time, and all eight pass:

.. code-block:: none

   make test NAMES="random_atomics_standard random_atomics_homeless random_atomics_d2p random_atomics_reclaim random_atomics_full_standard random_atomics_full_homeless random_atomics_full_d2p random_atomics_full_reclaim" JOBS=2

The older rows draw nothing new, and they gave the same checks and cycle
counts as before the change, with at most 7 to 11 read IDs of a cache at once.
The new rows were run once more after the last change to the sampler, which
gave the figures below, and ran 65,267 to 68,502 cycles. Each count below is given for cache
0 and cache 1, and a window is a pair of reads in which CNT_MSHR_FULL and that
count grew (the cover points).

.. list-table::
   :header-rows: 1
   :widths: 18 14 18 30 20

   * - Row
     - Read IDs at once
     - CNT_MSHR_FULL, cycles
     - The mode's counts
     - Windows
   * - ``_full_standard``
     - 17, 17
     - 12,186, 12,114
     - CNT_PF_DROP 4,802, 4,741
     - 419, 438
   * - ``_full_homeless``
     - 47, 48
     - 9,418, 9,506
     - CNT_L2_ONLY 7,289, 7,105
     - 617, 618
   * - ``_full_d2p``
     - 48, 48
     - 6,436, 6,502
     - CNT_L2_ONLY 9,100, 8,926, CNT_D2P 2,671, 2,691
     - 514, 487 (CNT_D2P)
   * - ``_full_reclaim``
     - 53, 53
     - 8,316, 8,356
     - CNT_UNTRACKED 13,083, 12,985, CNT_RECLAIM 652, 609, CNT_D2P 2,000,
       2,016
     - 156, 151 (CNT_RECLAIM), 555, 555 (CNT_D2P)

Every count is far above the minimum of 32, the counters that each mode never
moves read 0, and CNT_L2_ONLY equals the READ_L2 headers of each cache. In
the standard row the 17 IDs are the 16 entries and a CMO. CNT_RQ_RETRY read 0
in every row, so the retry queue never filled and no load was answered RETRY.
The new rows also pass at seeds 1001 and 1002, from a list in the build folder
that copies their words with the seed replaced, and there the smallest counts
of a cache were 11,528 full cycles in the standard row, 623 reclaims and
1,840 untracked demand reads in the reclaim row, and 2,601 demand READ_L2 in
the Homeless-D2P row.
In the last CI run on a clean clone the rows passed under ``make coverage``
as well, and the five new cover points were hit.
