# Nagoya-BF

Nagoya-BF is a 64-channel digital receive beamformer for the receive ASIC of a
handheld ultrasound probe. It writes 14-bit echo samples at 48 MS/s into a
512-sample ring per channel, reads every channel back at up to four
dynamically focused delays with 1/16-sample resolution, and streams the beam
samples out over AXI4-Stream. The focusing delays come from compressed
bounded-error tables that the block fetches over AXI4 for every line. The RTL
is hand-written SystemVerilog for IHP SG13G2 with one 96 MHz clock.

```
  ADC 64 x 16 bit ---> ingest ---> sample memory ---> interpolators ---> 2 sum ---> stream out ---> AXI4-Stream
  trigger --------+    (phase,      (64 x 2P SRAM,     (128 engines,      trees     (status queue,    beams + status
                  |     health)      lane readers)      4 taps, weight)   + gain     32-beat FIFO)
                  v                      ^                  ^
            line control ------------> delay generator <--- table fetch <---> AXI4 read (tables)
            (timing, queue,            (boundaries,        (CRC-32, parser,
             watchdog)                  accumulators)       ping-pong buffers)
                  ^
  APB4 ------> registers ---> irq
```

## Features

- 64 channels, 1, 2 or 4 parallel receive lines, apertures of 16 to 64
  channels, lines of 1 to 16,384 samples, half or full tables, chosen per
  frame and applied at line boundaries.
- Stair-step delays with up to 512 segment boundaries per beam, 2-bit codes
  per channel and segment, per-channel direction and approximation unit,
  clamping with a flag.
- 4-tap, 16-phase interpolation with a programmable coefficient bank,
  apodization, dynamic aperture and gain correction for excluded channels.
- Table fetch with 64-beat bursts aligned to 512 bytes, four outstanding,
  CRC-32 and a full parser. Tables belong to their line, and a bad or late
  table invalidates only its own line.
- Saturation, over-range, misalignment and stuck detection per channel, with
  a health mask per line and majority phase lock.
- Every trigger gives exactly one end-of-line beat with the line status, also
  under output backpressure, early triggers and missing triggers.
- A skip qualifier beside the trigger marks the event slots that the
  companion transmit beamformer had to skip. Their lines run as usual and end
  with `TX_SKIPPED`, so receive line numbers follow transmit event numbers.
- APB4 register file with shadowed frame settings, interrupts, an error log
  and counters. The C header is `sw/nbf_regs.h`.

The interface specification is `doc/interface.rst`. The design, the review of
the plan and the accuracy study are in `doc/`.

This is release 1.0. Every feature of the specification is in the RTL, and
every target has been measured with the make target named in the results
below. No known issue is a hang or a line whose data is wrong without a flag.
The one listed way to lose end-of-line beats with no gap in the line numbers
is a stream stall across more than 2^24 - 1 line ends that loses a multiple of
65,536 of them (see Merge counter width). Targets that were missed after two
attempts are listed in the known issues with their best figures: the layouts
of line control, the register file, the interpolator and the table fetch, and
the accuracy of the steered lines with the scatterers on the array axis.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, `nbf.f` file list, assertion macros, lint waivers |
| `dv/tb/` | class-based top-level testbench, reference model, scoreboard, cover points |
| `dv/unit/` | unit testbenches of the sample memory and the delay generator |
| `dv/py/` | NumPy and SciPy companion: tables, coefficients, bit-exact model, accuracy |
| `dv/tests/` | test list, fault campaign list, known failures, table and coefficient cases |
| `dv/formal/` | SymbiYosys proofs and their harnesses |
| `dv/coverage/` | coverage exclusions and cover-point waivers with their reasons, and the checker |
| `dv/mutants/` | deliberate test bugs, their runner and the equivalence proofs |
| `dv/gls/` | gate-level reset check and SRAM models for the netlist |
| `doc/` | specification and design documents |
| `syn/` | OpenROAD flow configuration, constraints, synthesis, layout and timing scripts |
| `sw/` | register header |

## Running

The test command is `make ci`, which `.ci/run` calls after installing ccache
and the Python packages. It starts `make formal` at once and runs `make lint`
and `make elab` beside it, and `make test`, `make coverage` and `make mutants`
one after the other, also beside the proofs.
`make test` includes the fault campaign (`make faults`). Verilator 5, slang,
Yosys, SymbiYosys, eqy and Python 3.11 come with the machine image and are
checked, not installed. The targets outside CI are `make accuracy`,
`make delays`, `make soak`, `make synth`, `make pnr UNIT=<unit>` with `make pnr-report`,
and `make gls`.

## Measured results

Each figure was measured with the make target named beside it. The figures
of the CI targets come from runs of those targets on the tree as merged.

| Target | Figure | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean at 64 x 4 and 16 x 2 | `make lint` |
| Elaboration | no latch, combinational loop, undriven or multiply driven net | `make elab` |
| Top-level tests | 99 runs, directed and random on fixed seeds, with random initial state and assertions on, all pass (on `02cae76`, with the skip qualifier tests) | `make test-top` |
| Unit tests | sample memory (4 x 4 and 4 x 2, 6 runs) and delay generator (8 seeds) pass | `make test` |
| Table fetch time, largest table (4,866 words) at 64-cycle read latency | 2,464 sample periods from an aligned base, from 0x0FF8 and with a packed stride, and 2,467 right after two lines with the smallest tables (target under 2,500), four beams on every sample meanwhile | `make test` (`fetch_time`, `fetch_after_small`) |
| Fault campaign: one table word in 1,000 corrupted, saturating bursts on up to 8 channels, early triggers | 1,240 lines on 7 fixed seeds (six reduced runs of 200 lines, one full-size run of 40): 626 damaged, all flagged, 614 clean, all bit-exact, 600,952 beats compared, 0 mismatches, 0 hangs | `make faults` |
| Largest tables at a trigger period of 2,600 with one early trigger | only the cut line and the early line are hit | `make test` (`table_stream_2600`) |
| Soak: random frames, table damage and error responses, read latency changes, early, late and missing triggers, stops and commits with new modes, masks and coefficients, channel events, stream stalls and register traffic in one run | 50 seeds (25 at 16 x 2, 25 at 64 x 4), all pass with no hang on commit `810b5cd` (70 min with two jobs), and again on `fe6f192` with the table flags of retired lines checked. On an earlier tree, before the fetch pick of line control was registered, the same seeds gave 8,524 lines, 1.68 million beats compared, 186 truncated lines and 56 merged runs. Three seeds run in `make test` | `make soak` |
| Line queue worst case (watchdog 1, triggers at the shortest spacing, longest line, stream stalled) | 752 lines, 752 end-of-line beats in order, queue peak 30 of 32 (bound 30) | `make test` (`queue_worst`) |
| Coverage of `rtl/` | 99.5 % of lines (383 of 385) and 99.0 % of branches (691 of 698) over the 99 top-level runs (target 90 %), 63 of 64 cover points hit, `C_IrqCounterSat` waived for the `regs_counters` proof (on `02cae76`) | `make coverage` |
| Formal proofs | 10 of 11 proofs pass: register counters saturate and never wrap, interrupt clear race, frame and coefficient commit, no fetch start in a commit cycle, fetch beat and burst accounting (unbounded), fetch line tags (bounded at 16 cycles with two bursts outstanding), output FIFO, status queue and merge counter lose and duplicate nothing, every trigger and retirement gets exactly one record in order, sample memory writes and reads (bounded at 80 cycles). `line_queue` (the line queue bound of 30 and the time from a trigger to its record) has no verdict and is listed in `dv/formal/known_failures.txt` | `make formal` |
| Mutants, all 31 rows | 27 killed, 2 proved equivalent by eqy (m24 at 2 x 4, m26 at 16 x 2), 2 waived with reasons (m01, m15). m07 left the table when the fetch start of line control was rewritten and its line was gone, and a second draw (seed `kobe`) added m31 and m32, both killed | `make mutants` |
| Accuracy, 0 degree line, four beams, full and half table | 0.662 % PRD of the RTL output against a double-precision delay-and-sum (target 1 %) | `make accuracy` |
| Accuracy, lines steered at -20 and +20 degrees, scatterers on the array axis | 16.4 % and 5.39 % PRD (target 1 %, missed) | `make accuracy` |
| Accuracy, lines steered at -20 and +20 degrees, scatterers on the steered axis | 0.705 % and 0.710 % PRD | `make accuracy` |
| Delay accuracy | worst stair-step error 0.21875 sample, limit 0.21875 (bound 3/16 plus 1/32) | `make delays` |
| Synthesis, product size (64 channels, 4 beams) | 1,987,885 cells after fanout repair, 29.2 mm2 of cells plus 9.0 mm2 of SRAM (80 macros), setup slack +1.151 ns at the slow corner at 96 MHz, 0 failing endpoints, 115 min for synthesis and timing | `make synth` |
| Synthesis, reduced build (16 channels, 2 beams) | 316,077 cells after fanout repair, 5.01 mm2 of cells plus 2.23 mm2 of SRAM, setup slack +2.366 ns at the slow corner at 96 MHz, 0 failing endpoints, 33 min for synthesis and timing, on commit `810b5cd` | `make synth NBF_NCH=16 NBF_NBEAM=2` |
| Gate-level check of the reduced netlist | reset from X in Icarus: every control output known at all 215 checks, ID reads 0x4E42_4631. Scoreboard tests `clean_b2` and `clean_b1` on the netlist in Verilator: 2 lines and 768 beats each, all match. Netlist of commit `810b5cd` | `make gls` |
| Layout, stream output | 22,052 cells, every net routed, no DRC violation, setup +2.055 ns (slow) and +5.126 ns (fast), hold +0.356 ns (slow) and +0.154 ns (fast) at 96 MHz, on commit `ad009fe` | `make pnr UNIT=stream_out` |
| Layout, ingest (2 channels) | 2,762 cells, every net routed, no DRC violation, setup +2.941 ns (slow) and +5.170 ns (fast), hold +0.392 ns (slow) and +0.176 ns (fast), on commit `c47dd3c` | `make pnr UNIT=ingest` |
| Layout, register file (2 channels) | 18,996 cells, every net routed, no DRC violation, setup -0.425 ns (slow, missed) and +1.679 ns (fast), hold +0.359 ns and +0.172 ns, on commit `b768dc6`, before the APB read path was registered. The second run, with the registered read path, had -0.020 ns after global routing and was stopped | `make pnr UNIT=regs` |
| Layout, delay generator (2 channels, 2 beams) | 3,262 cells, every net routed, no DRC violation, setup +1.430 ns (slow) and +2.468 ns (fast), hold +0.386 ns (slow) and +0.182 ns (fast), on commit `8743ff3` | `make pnr UNIT=delay_gen` |
| Layout, summation (2 channels, 2 beams) | 7,797 cells, every net routed, no DRC violation, setup +0.722 ns (slow) and +4.298 ns (fast), hold +0.379 ns (slow) and +0.162 ns (fast), on commit `810b5cd` | `make pnr UNIT=sum` |
| Layout, sample memory (2 channels, 2 beams, two 2P macros) | 9,003 cells, every net routed, no DRC violation, setup +0.757 ns (slow) and +4.283 ns (fast), hold +0.303 ns (slow) and +0.118 ns (fast), every shape of `VDD` and `VSS` connected, worst IR drop 2.85 mV, on commit `8743ff3` | `make pnr UNIT=sample_mem` |

The accuracy study, its scenario and the segment counts are in
`doc/accuracy.rst`. The tables of the scenario need 373 to 396 segments per
beam at a bound of 3/16 sample. The accuracy and delay figures, the reduced
synthesis and the gate-level check were measured again on commit `810b5cd`,
with the same accuracy and delay figures as before. The product-size synthesis
ran on commit `b768dc6`, before the watchdog, frame length, stream output
input, APB read and line control changes. None of these targets has run on
the line control changes made after `810b5cd`. The targets of `make ci` ran on
commit `b7d7ac2`, which has them.

## Known issues

| Item | Reason |
| --- | --- |
| Layout | Six of the nine units have been through the flow to the end. The stream output, the ingest, the delay generator, the sample memory (with its two 2P macros and their power grid) and the summation pass. The register file misses setup after two attempts, best -0.020 ns after global routing (reset recovery at the coefficient outputs, where placement drove the unit's reset input through a chain of 16 buffers) and -0.425 ns at the end of the first run (APB read path, since registered). Line control has no run that reached the end of the flow. Its best figure is -0.081 ns of setup slack at one endpoint after global routing and timing repair (commit `6f8810f`, `make pnr UNIT=line_ctrl`), on a path from `period_i` through the trigger permission of `nbf_line_trigger` into the queue entries. That run was in detailed routing when the results were written down. The earlier runs showed the failing paths that the swap test, the cut copies and the fetch pointer changes of `6f8810f` removed. At 41,915 cells after synthesis the unit is also above the 40,000 cells of a layout unit. Since then (`02cae76`) the trigger permission takes the write index from a register made in phase 0, so no path runs from `period_i` into the queue entries, and the queue has four read ports instead of eight, which brings the unit to 39,004 cells after synthesis. No layout run has been made on those changes (floorplan figures in `doc/synthesis.rst`). The interpolator (36,178 cells after synthesis at 2 channels and 2 beams) met setup (+0.275 ns) and hold (+0.201 ns) after global routing in both of its runs, but detailed routing did not finish in either (30,524 violations after the first iteration of the second run). The table fetch failed global routing with congestion next to its eight 1P macros at the platform's placement density, and its second run at a density of 0.40 was stopped in global routing at a weighted congestion of 1.77, so it has no timing figure after placement. These misses are listed after two or more attempts each. The figures are in `doc/synthesis.rst`. |
| Hold repair | Hold repair in the layout flow adds about 25 % buffers per unit, because the 0.25 ns clock uncertainty also applies to hold. |
| Steered accuracy lines miss 1 % PRD | With the scatterers on the array axis, the lines steered at 20 degrees pass beside them and carry only sidelobe energy, and the 1/16-sample delay rounding alone gives 11.7 % and 3.6 %. The target and the 512-segment limit stand. |
| Line queue proof undecided | `line_queue` states the line queue bound of 30 and the time from a trigger to its end-of-line record as induction invariants of line control with the real line timing, without assuming the bound, but its induction step does not finish within the 30 minutes that `make formal` allows. Its helper invariants tie the registered fetch pick, write index and cut of line control to the state they were taken from, and with them bitwuzla was still running after 28 minutes of the induction step when the limit stopped it (`make formal`). abc pdr proved 2 of the 705 assertion outputs in 10 minutes. Checked one assertion at a time, with all of them assumed in the cycle before, 42 of the 51 close within 150 seconds each and none gives a counterexample. The nine that do not are the age and position bounds over all 32 queue slots, and the record age bound alone was still open after 10 minutes. Since line control keeps copies of the newest triggered line's `w0` and length and a registered swap test per entry, the induction step fails after about 2 minutes at the neighbour bound on age and length (`.ci/run` on `b7d7ac2`, 448 s, base case passed), because the harness has no helper invariant for those registers yet. It is listed in `dv/formal/known_failures.txt`, so `make formal` prints its verdict and does not fail on it. Until it closes, the bound rests on its derivation in `doc/design.rst`, on `queue_worst` and on the assertions `QueueWithinBound` and `LineRecordInTime` in every test. |
| Product-size synthesis | The product-size figure is from commit `b768dc6`. A run on `8743ff3` finished synthesis in 65 minutes, but its timing had not finished after 2 hours 10 minutes on a loaded machine and was stopped. The reduced build and the layouts of the units are from later commits, as their rows say. |
| Equivalence of the line control changes | The fetch schedule of line control moved into `nbf_line_fetch`, and the token delay of the interpolator and the summation into `nbf_token_delay`, with no intended change of behaviour. The top-level tests and the `line_records` proof pass on both. An equivalence check with eqy proved the interpolator at 2 x 2, and for the summation at 16 x 2 it proved 1,493 partitions and stopped at its 20-minute limit with the rest open. For line control at 2 channels, every partition but the next state of the line queue was proved, and that one ran out of memory at 12 GB (and out of time at a queue depth of 4), so the check is incomplete. The fetch pointer carried both ways through the tick was checked the same way (2,829 of 2,830 partitions, the same one open, stopped at 10.5 GB). |
| Formal proofs not built | The datapath between line control and the stream output is in no proof, so the time to the end-of-line beat at the port is checked by the scoreboard only. That a fetch delayed by a commit reads table 0 of the new frame is tested (`regs_commit_fetch`), not proved. |
| Bounded proofs | `fetch_tags` is bounded at 16 cycles with two outstanding bursts, and `sample_mem` at 80 cycles from a full ring. The k-induction of the sample memory did not finish in 40 minutes. `line_records` takes about 13 minutes. |
| Mutants waived | m01 (delay generator run flag) and m15 (boundary record after a fetch kill) hold only under the block's legal use and are waived, not proved. m26 is proved equivalent at the reduced size only. |
| Fault campaign limits | Triggers are placed only where the table timing is certain, campaign tables are capped at 560 words, and the campaign's faults never reach `TABLE_AXI`, `CHANNEL_FAULT`, `OUTPUT_SAT`, `TRUNCATED`, `DELAY_CLAMPED`, `NO_CHANNELS` or `MISSING_TRIGGER`. Directed tests cover those flags. |
| Counter saturation | `COUNTER_SAT` is shown by the `regs_counters` proof only, because no simulation reaches 0xFFFFFFFF. |
| Merge counter width | The 24-bit merge counter of the stream output holds 2^24 - 1 lines, so a stall of the stream across more line ends than that (about 0.35 s at one retirement per sample period) loses the end-of-line beats past that count. The counter saturates there, and the gap shows in the 16-bit line numbers of the beats that follow unless the count lost is a multiple of 65,536. The specification states this limit, and an assertion catches it in simulation. |
| Fetch after a cancelled fetch | The next fetch waits behind up to four bursts of discarded beats, because the read port has one ID and in-order data. Tables with segments take at least two read latencies, because only the smallest table is requested before the header is checked. |
| Watchdog below GAP | A retirement waits until 16 periods after the last trigger, so with `WATCHDOG` below 16 the first retirement after a trigger comes at `w0 + 16`. |
| Out-of-range frame length | A commit clamps `FRAME_LENGTH` 0 to 1 and values over 16,384 to 16,384 (`length_zero`), and the register reads back as written. |
| Table flags of retired runs | Lines retired behind one line share a single set of table flags in the line queue, so when their tables ended differently, each reports only the flags they all have (see Watchdog in the specification). Keeping each line's flags would take an entry per retired line, and behind a long line a short `WATCHDOG` retires more lines than the 32 entries can hold. |
| Records draining into the FIFO | A data beat is dropped while end-of-line records wait to enter the output FIFO, also while they drain into a FIFO that has room. The soak test's model does not time the stream, so it accepts truncated and merged lines near stall windows and bursts of end-of-line beats and checks them with looser rules (fewer beats than the line length, matching the model, one set of flags per merged run). |
| Lane parameter flops | The next-line and active parameter sets of the 256 lanes are about 20,000 flops, because all lanes must switch in one cycle at the swap. |
| CI run time | `.ci/run` on a clean clone with an empty HOME took 25 minutes 52 seconds (commit `b7d7ac2`) on an eight-core machine that was running two layouts beside it, within the half hour that `make ci` aims at. The proofs start at once, and `line_records` took 1,541 s of that run, so it sets the run time. Its limit in `run.sh` is 1,800 s, so a busier machine can time it out. The testbench builds of both sizes run at once, the coverage build is optimized, and the product-size mutant copies of m04 and m13 start first. Most of the mutants' time goes to eight rows (m04, m05, m08, m12, m13, m14, m19 and m30) that recompile almost every file. |
