# Mutants

Every row of `mutants.tsv` plants one bug in one line of the RTL. `make mutants`
runs `run.sh`, which copies `rtl/` and `dv/` under `build/mutants/<id>/`,
applies the row to the copy and runs the row's catching test there. The line is
found by its old text in the named file, so rows follow lines that other edits
have moved. A row whose text is gone is reported as `line-gone` and fails the
target.

Rows that left: m07 when the fetch start of line control was rewritten (a
second draw, seed `kobe`, added m31 and m32), and m08 when the line control
constants `Gap`, `Lag` and `MaxLen` became the parameters `GAP`, `LAG` and
`MAX_LEN` and its line in `nbf_line_timing.sv` was renamed (a third draw, seed
`sendai`, added m33 and m34), and m10 when the register file's write decode
moved into registers made in the APB setup phase and its line was gone (a
fourth draw, seed `nara`, added m35 and m36).

The catching test is the one drawn into the table, or the later one given in
`retest.txt`. We use the later test when the drawn one cannot reach the line,
or when a test of the reduced build (16 channels, 2 beams) catches the row just
as well and builds faster. Before any mutant runs, each catching test must pass
on the unmutated copy.

## Verdicts

| Verdict | Meaning | Target |
| --- | --- | --- |
| `killed` | the test fails with a scoreboard or checker error, an assertion or the testbench's cycle watchdog | passes |
| `proved` | eqy proves the mutated unit equivalent to the original, with the proof named in `equivalent.txt` | passes |
| `waived` | the test passes and `waived.txt` gives the reason (at most two rows) | passes |
| `survived` | the test passes and there is no proof or waiver | fails |
| `no-build`, `time-out`, `crashed` | the copy did not build, ran past five baseline run times (at least five minutes) or stopped without a verdict | fails |
| `not-proved`, `proof-time-out` | the eqy run failed, could not decide or ran too long | fails |
| `line-gone`, `not-measurable` | the old text is gone, or the catching test fails on the unmutated copy | fails |

The proof files in `eqy/` name the gold and gate RTL folders as `@GOLD@` and
`@GATE@`, which the runner fills in with the unmutated snapshot and the
mutated copy.

## Run time

The unmutated testbench is built once per size, and ccache then gives every
copy the objects of the files the mutation leaves alone. For this the copies
are built with `--output-groups 0`, because Verilator otherwise joins the C++
files into as many groups as build jobs and one changed line recompiles a whole
group. A copy starts to build as soon as the unmutated build of its size has
filled the cache, and its test runs once the baseline has run that test.
`MUTANT_JOBS` sets how many rows run at once (default `JOBS`) and
`MUTANT_BUILD_JOBS` the build jobs of each row (default 2). A mutation that
changes the members of the model, as a signal tied to a constant can, still
recompiles every file of its copy. The rows of the full size (m04 and m13)
take longest, so they start first and build with half of `JOBS`. The cache
lives in `build/mutants/ccache` unless `MUTANT_CCACHE` names a folder kept
between runs, which saves the cold build of the unmutated testbench.
`run.sh m09 m21` runs only the rows named. The verdicts are collected in
`build/mutants/summary.tsv`.

## Transmit block

The transmit beamformer keeps its own table, `tx_mutants.tsv`, with ids `t01`
upwards, so that no id can clash with a receive row. It was drawn with
`MUTANT_BLOCK=tx draw.sh atsuta` from the transmit units (`rtl/nbf_tx_*.sv`
without the package and the top), with its catching tests taken from
`dv/tests/tx_tests.txt`. Element delays, waveform steps and levels, the CRC,
descriptor fields and counters count as datapath. A drawn test is the reduced
entry of its name in the list where there is one, because that build takes a
quarter of the time.

`MUTANT_BLOCK=tx run.sh` runs the table under `build/mutants/tx/` with the
same verdicts as above. Its later tests, waivers and proofs are in
`tx_retest.txt`, `tx_waived.txt` and `tx_equivalent.txt`, again with at most
two waivers. Catching tests are named `tx:<name>:<seed>`. Every copy builds
and runs through `dv/run_tx.sh` with a list of its one test, so the build limit
and the test limit add up to one wall-clock limit.

When the transmit register file moved its write decode into registers made in
the APB setup phase, rows t11, t12, t26 and t31 kept their faults and moved to
the lines that now do their jobs. In t31 the counter range check, which the
fault made always true, became the check that no counter is selected, which
the fault now makes always false.

## Flow block

The I/Q and color-flow processor has its own table too, `flow_mutants.tsv`,
with ids `f01` upwards. It was drawn with `MUTANT_BLOCK=flow draw.sh tokoname`
from the flow units, which are `rtl/nbf_flow_*.sv` without the package, the
top and the generated sine table `nbf_flow_sincos.sv`. The receive draw leaves
the flow units out, as it does the transmit ones. Samples, phases,
coefficients, products, sums, estimates, register values and counters count as
datapath. The catching tests come from `dv/tests/flow_tests.txt`, and as in
the transmit block a drawn test is the reduced entry (2 beams) of its name.

`MUTANT_BLOCK=flow run.sh` runs the table under `build/mutants/flow/` with the
verdicts above, and its later tests, waivers and proofs are in
`flow_retest.txt`, `flow_waived.txt` and `flow_equivalent.txt`. Catching tests
are named `flow:<name>:<seed>`. Every copy builds and runs through
`dv/run_flow.sh` with a list of its one test. That runner reports a run that
stops on a design assertion as broken, so the mutant runner looks for the
assertion in the test log and counts the row as killed, as it does for the
other blocks.

`make mutants` runs the receive, transmit and flow tables in turn and fails if
any of them fails.

