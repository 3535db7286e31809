# Meadowlands-L1D

Meadowlands-L1D is a 48 KB, 12-way, 64-byte-line coherent level-one data cache
with three load ports, two store ports and a 16-entry MSHR file whose prefetch
entries can be reclaimed by demand misses. It is written in SystemVerilog for
ASAP7 at 400 MHz.

```
      load ports (3)      store ports (2)                  APB4
            |                   |                            |
   TLB <--> +-------------------+------------------+    +---------+
            | mdl_pipe: lanes, bank arbitration,   |    | mdl_csr |
            | replay                               |    +---------+
            +------+-------------+-------------+---+
                   |             |             |
              +----+----+   +----+-----+   +---+----+
              | mdl_arr |   | mdl_mshr |   | mdl_rq |
              +---------+   +----+-----+   +--------+
                                 |
       mdl_ufill   mdl_wb   mdl_snp   mdl_pf   mdl_amo   mdl_ras
                                 |
                           +-----+----+
                           | mdl_link | <--> home node: request, response,
                           +----------+      snoop and snoop response
```

## Features

## Measured results

Each figure is measured by the make target in its row.

| Result | Target | Measured | Make target |
| --- | --- | --- | --- |
| Load-to-use latency on a hit | 5 cycles | | `make test` |
| Loads per cycle to different banks | 3 | | `make test` |
| Demand allocation with every entry held by prefetches | 2 cycles | | `make test` |
| Fill channel busy on a strided stream | 90% | | `make test` |
| TSO store stream committing as write hits | all after warm-up | | `make test` |
| Extra load latency on a correctable error | 2 cycles | | `make test` |
| Line and branch coverage | 90% | | `make coverage` |
| Mutants killed | 30, at most 2 waived | | `make mutants` |
| Worst setup slack at 400 MHz, slow corner | 0 ps or more | | `make synth` |
| Cells and area | | | `make synth` |
| Setup and hold slack after routing, both corners | 0 ps or more | | `make pnr` |
| Routed netlist equal to the RTL | proved | | `make pnr` |

## Running the tests

```
make test
```

runs every line of `dv/tests.list` in the simulator, each in its own folder
under `build/test`, and ends with a line such as `42 passed, 0 failed`. A line
of the list names a test and then its words: plusargs (the bench test and its
seed, as in `+TEST=hit_latency +SEED=3`), top parameters (`-GMSHR_ENTRIES=8`),
`random_start=N` for a random initial state of the design, and for a unit
bench its own file list and top (`-F dv/unit/secded/tb_secded.f --top
tb_secded`). Lines without a file list run the top-level bench of
`dv/tb/mdl_tb.f`. A simulation compiles once for all lines that share their
parameters and file lists.

The other targets are `make lint` (Verilator and slang on each shipped
parameter set, with the waivers in `lint/`), `make elab` (synthesis reads the
whole design and refuses latches, combinational loops and undriven or
multiply driven nets), `make synth` (full-size synthesis with reports in
`build/synth`), `make mutants`, `make pnr` (synthesis, place and route and
an equivalence proof of the routed netlist, at the top parameters given in
`PNR_PARAMS`), `make model` (the Murphi models, which need the Debian package
rumur) and `make clean`. CI runs `.ci/run`, which covers lint, test, elab and
the mutants that have joined.

## Known issues

`dv/known_issues.list` lists the tests that fail and stay in the suite, one a
line with its reason. They are run and reported by `make test` but do not fail
it.

## Mutation testing

`dv/mutants.tsv` holds one-line faults that are applied to copies of `rtl/`
under `build/mutants`, each run against the test named in its row. A fault
that the test does not catch fails `make mutants`. The rows were drawn once by
`scripts/draw_mutants.py`, and later draws only add rows.

## Tools

The flow tools, their versions and the step that each one runs are described
in `tools/README.rst`.
