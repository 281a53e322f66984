# Nagoya-BF

Nagoya-BF is beamformer IP for the probe chip of a wireless handheld
ultrasound probe, in hand-written SystemVerilog for IHP SG13G2 with one
96 MHz clock. It holds three blocks, each usable alone: the receive
beamformer, the transmit beamformer, which drives the pulsers and gives the
receive beamformer its trigger, and the I/Q and color-flow processor, which
turns beamformed lines into decimated baseband I/Q and color-flow estimates.

## Receive beamformer

The receive beamformer takes 64 channels of 14-bit echo samples at 48 MS/s,
writes them into a 512-sample ring per channel, reads every channel back at up
to four dynamically focused delays with 1/16-sample resolution, and streams
the beam samples out over AXI4-Stream. The focusing delays come from
compressed bounded-error tables that the block fetches over AXI4 for every
line.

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

### Features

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

The receive beamformer is feature complete, and every target has been
measured with the make target named in the results below. It is not released,
because `make pnr` does not pass yet: line control has not been laid out on
its current RTL (see Layout in the known issues). The product-size synthesis met 96 MHz on commit
`24a1a1f`, before the last line control change. The gate-level check passed
on commit `a4011f8` and has not run since several units changed for layout
timing (see Measured results). No known
issue is a hang or a line whose data is wrong without a flag. The one listed
way to lose end-of-line beats with no gap in the line numbers is a stream
stall across more than 2^24 - 1 line ends that loses a multiple of 65,536 of
them (see Merge counter width). The accuracy of the steered lines with the
scatterers on the array axis misses its target and is listed with its figures.

## Transmit beamformer

The transmit beamformer drives the 64 high-voltage pulser channels of the
probe. For every transmit event each enabled element plays the event's
waveform after its own delay, and the block pulses the receive beamformer's
trigger, also for events it had to skip, with a qualifier that marks them. The
events of a frame are described in memory, one 22-word descriptor per event,
which the block fetches over AXI4 and checks (CRC-32, tag, event index, burst
framing, waveform and timing rules) before anything may drive. It is a block
of its own with the top `nbf_tx_top`, the file list `rtl/nbf_tx.f`, the
specification `doc/tx_interface.rst`, the design page `doc/tx_design.rst` and
the C header `sw/nbf_tx_regs.h`. It shares only the CRC-32, FIFO, the reset
synchronizer and retiming flop and the level synchronizers with the receive
beamformer.

```
  APB4 ---> registers ---(committed frame, CTRL)---> sequencer ---(fire, abort)---> channel array ---> tx_pos/neg/clamp x 64
              ^   irq                               |   ^   \                          ^
              +-------------(event records)---------+   |    +--> rx_trig, rx_skip      |
                                                        |                               |
  AXI4 read <---> descriptor fetch (CRC-32, checks, 2 entries) --(head entry)-----------+
  sync_i, inhibit_i ---> synchronizers ---> sequencer          sample_i ---> sequencer (ALIGN)
```

### Features

- 64 elements, each with a 13-bit delay (0 to 8,191 cycles), playing a shared
  waveform of up to 32 steps (off, positive, negative or clamp, each held 1 to
  63 cycles), with invert per event. An element shows its first level exactly
  `FireLatency + delay` cycles after its slot starts (`FireLatency` is 4).
- Event intervals of 256 to 2^24 - 1 cycles, frames of up to 65,535 events,
  repeated a set number of times or until stopped, internal timing or slots at
  an external sync with a timeout, and `ALIGN` to keep every slot on the ADC
  sample grid.
- Output stage with an interlock: positive and negative never together and
  never in consecutive cycles, every output from a flop, low as soon as
  `rst_ni` falls.
- Inhibit, `ABORT` and `ENABLE` cleared stop every element within 4 cycles
  (an abort clamp of up to 63 cycles for the elements that were playing), and
  the sequencer never fires into an array that still clamps.
- A receive trigger for every slot with the receive flag, fired or skipped,
  `FireLatency + T0_OFFSET` after the slot starts, and exactly one event record
  per slot in order.
- APB4 register file with shadowed frame settings taken at a commit (at once
  or at the next slot boundary), interrupts, a 16-entry error log and eleven
  saturating counters.

## I/Q and color-flow processor

The I/Q and color-flow processor turns beamformed RF lines, such as the
receive beamformer's output stream, into what the radio link carries. Every
line is mixed down to baseband and low-pass filtered with decimation by 2, 4
or 8. A B-mode line leaves as its decimated I/Q samples. A color-flow line is
one member of an ensemble fired at one position, and from the whole ensemble
the block gives, per depth of a color window, the lag-one autocorrelation
estimate (Kasai): the Doppler phase, the log2 of the power and the log2 of the
lag-one magnitude. It is a block of its own with the top `nbf_flow_top`, the
file list `rtl/nbf_flow.f`, the specification `doc/flow_interface.rst`, the
design page `doc/flow_design.rst` and the C header `sw/nbf_flow_regs.h`. It
shares only the FIFO, the one-port SRAM wrapper and the reset synchronizer
and retiming flop with the other blocks.

```
  s_axis ---> framer ---> mixer ---> decimator --+--> I/Q delay (36 cycles) ----------------+--> output FIFO ---> m_axis
  (RF lines)  (FIFO,      (NCO,      (8D-tap     |                                          |    (64 beats)      (I/Q and
              roles,      sin/cos    polyphase   +--> autocorrelator --> estimator ---------+                     flow lines)
              credits)    table)     FIR)             (wall filter,      (range average,
                 ^                                     R0/R1 in 16        CORDIC, log2)
                 |                                     512x64 macros)
  APB4 ---> registers (shadowed frame settings, FIR bank, status, log, counters) ---> irq
```

### Features

- 1, 2 or 4 beams per input beat (`NBEAM` 4, reduced builds 1 or 2), one
  input beat every 2 cycles sustained, lines of up to 16,384 samples.
- Mixer with a 24-bit NCO whose phase starts at 0 on every line, so every
  member of an ensemble sees the same oscillator phase at each depth, and a
  quarter-wave table of 1,025 entries addressed by a rounded 12-bit phase.
- Transposed polyphase low-pass FIR of 8 D taps for D = 2, 4 and 8 from a
  programmable 64-entry bank, 8 multipliers per beam lane, exact 37-bit sums,
  rounding and saturation to 16-bit I and Q.
- Color window of 1 to 512 depths anywhere in the line, ensembles of 2 to 16
  lines, wall filter of 1 to 3 taps with programmable 3-bit coefficients,
  R0 and R1 kept per depth and beam in the ensemble memory (16 one-port macros
  of 512 x 64 at four beams), one shared datapath of six multipliers.
- Range average of 1, 2, 4 or 8 depths, a 14-iteration CORDIC for the phase of
  R1 (16 bits, a full turn is 2^16), log2 of R0 and of the magnitude in 8.8,
  and a power threshold flag. No divider anywhere.
- Frames of I/Q lines and packets, with the frame position aligned from the
  input line numbers and `FRAME_ORIGIN` by a sequential remainder unit after a
  reset or an enable, line gaps that damage every packet they touch, short
  members that shorten the flow line instead of holding the input, and lost
  packets counted.
- Credit-based flow control: the pipeline never stalls, an input beat is taken
  only when the output FIFO can hold every beat it will cause, and with the
  output ready the input is held only by the 32-cycle gap at a line start.
- APB4 register file with shadowed frame settings and FIR bank taken at a
  commit (at once when idle, otherwise at the next frame start), a legality
  check that rejects an illegal commit whole, interrupts, the last output
  line's status, an 8-entry error log and eight saturating counters.

Every unit is in RTL and runs at the top level with its reference model,
tests, fault campaign, pairing test and mutants in CI, and the I/Q and flow
accuracy targets are met (see the results below). The block is not released:
it has no layout, coverage, formal proof or gate-level check yet (see its
known issues).

## Repository

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL of the three blocks, the file lists `nbf.f`, `nbf_tx.f` and `nbf_flow.f`, assertion macros, lint waivers, the generated sine table of the processor's mixer |
| `dv/tb/` | class-based top-level testbench, reference model, scoreboard, cover points |
| `dv/unit/` | unit testbenches of the sample memory and the delay generator |
| `dv/txtb/` | class-based testbench of the transmit beamformer, its cycle model and scoreboard |
| `dv/pair/` | pairing testbench, the transmit beamformer driving the receive trigger |
| `dv/flowtb/` | class-based testbench of the I/Q and color-flow processor, its reference model and scoreboard |
| `dv/flowpair/` | pairing testbench, the receive beamformer's stream feeding the I/Q and color-flow processor |
| `dv/py/` | NumPy and SciPy companion: tables, coefficients, bit-exact models of the receive beamformer and the processor, accuracy, the generator of the sine table |
| `dv/tests/` | test list, fault campaign list, known failures, table and coefficient cases |
| `dv/formal/` | SymbiYosys proofs and their harnesses |
| `dv/coverage/` | coverage exclusions and cover-point waivers with their reasons, and the checker |
| `dv/mutants/` | deliberate test bugs, their runner and the equivalence proofs |
| `dv/gls/` | gate-level reset checks of both blocks and SRAM models for the netlist |
| `doc/` | specification and design documents |
| `syn/` | OpenROAD flow configuration, constraints, synthesis, layout and timing scripts |
| `sw/` | register headers of the three blocks |

## Running

The test command is `make ci`, which `.ci/run` calls after installing ccache
and the Python packages. It starts `make formal` at once and runs `make lint`
and `make elab` beside it, and `make test`, `make coverage` and `make mutants`
one after the other, also beside the proofs.
`make lint`, `make elab`, `make test` and `make mutants` cover the three
blocks, and `make coverage` and `make formal` the receive and transmit
beamformers. `make test` includes the fault campaigns (`make faults`,
`make tx-faults`, `make flow-faults`), the transmit and processor tests
(`make test-tx`, `make test-flow`) and the pairing tests of the transmit and
receive beamformers (`make test-pair`) and of the receive beamformer and the
processor (`make test-flow-pair`).
Verilator 5, slang, Yosys, SymbiYosys, eqy and Python 3.11 come with the
machine image and are checked, not installed. The targets outside CI are
`make accuracy`, `make delays`, `make flow-accuracy`, `make soak`,
`make synth`, `make pnr`, `make pnr-report` and `make gls`.

`make synth` synthesizes and times each block at its full size
(`make synth-rx`, `make synth-tx` and `make synth-flow`, 64 channels and
elements and 4 beams) and fails when setup misses at the slow corner. Every
block is past the 40,000 cells that a whole layout may have, so `make pnr`
lays out the receive beamformer and the I/Q and color-flow processor unit by
unit, each unit at its smallest size, and the transmit beamformer whole at 16
elements (the unit `tx`), all from `syn/config.mk` and `syn/constraint.sdc`.
It runs two units at once by default (`PNR_JOBS`), and its summary fails the
target when any unit misses. `make pnr UNIT="<unit> ..."` lays out the units
named. The units and their sizes are listed in `doc/synthesis.rst`.

## Measured results

Each figure was measured with the make target named beside it. The figures
of the CI targets come from runs of those targets on the tree as merged.

### Receive beamformer

| Target | Figure | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean at 64 x 4 and 16 x 2 | `make lint` |
| Elaboration | no latch, combinational loop, undriven or multiply driven net | `make elab` |
| Top-level tests | 118 runs, directed and random on fixed seeds, with random initial state and assertions on, all pass. `trigger_edges` and `trigger_wrap` take triggers at the edges of the lock, `ENABLE`, `STOP`, a commit and the write index wrap. `lock_needs_enable` starts the ADC after a commit with `ENABLE` clear, `crc_pair_7` to `crc_pair_4` and `crc_alone_6` place the last table words in exact cycles before the swap, `fetch_under_triggers` and `fetch_under_retirements` run a trigger or a retirement in every sample period across a swap, `current_after_stop`, `current_after_empty` and `current_after_retire` read `CURRENT` after a good table is given up, and `swaps_far_apart` and `swaps_after_retirements` put 32,800 lines between two swaps | `make test-top` |
| Unit tests | sample memory (4 x 4 and 4 x 2, 6 runs) and delay generator (8 seeds) pass | `make test` |
| Table fetch time, largest table (4,866 words) at 64-cycle read latency | 2,464 sample periods from an aligned base, from 0x0FF8 and with a packed stride, and 2,467 right after two lines with the smallest tables (target under 2,500), four beams on every sample meanwhile | `make test` (`fetch_time`, `fetch_after_small`) |
| Fault campaign: one table word in 1,000 corrupted, saturating bursts on up to 8 channels, early triggers | 1,240 lines on 7 fixed seeds (six reduced runs of 200 lines, one full-size run of 40): 626 damaged, all flagged, 614 clean, all bit-exact, 600,952 beats compared, 0 mismatches, 0 hangs | `make faults` |
| Largest tables at a trigger period of 2,600 with one early trigger 1,500 periods into a line, the period restarting there | only the cut line and the early line are hit | `make test` (`table_stream_2600`) |
| Soak: random frames, table damage and error responses, read latency changes, early, late and missing triggers, stops and commits with new modes, masks and coefficients, channel events, stream stalls and register traffic in one run | 50 seeds (25 at 16 x 2, 25 at 64 x 4), all pass with no hang on commit `810b5cd` (70 min with two jobs), and again on `fe6f192` with the table flags of retired lines checked. On an earlier tree, before the fetch pick of line control was registered, the same seeds gave 8,524 lines, 1.68 million beats compared, 186 truncated lines and 56 merged runs. Three seeds run in `make test` | `make soak` |
| Line queue worst case (watchdog 1, triggers at the shortest spacing, longest line, stream stalled) | 752 lines, 752 end-of-line beats in order, queue peak 30 of 32 (bound 30) | `make test` (`queue_worst`) |
| Coverage of the receive RTL | 99.5 % of lines (390 of 392) and 98.9 % of branches (718 of 726) over the 118 top-level runs (target 90 %), 63 of 64 cover points hit, `C_IrqCounterSat` waived for the `regs_counters` proof | `make coverage` |
| Formal proofs | 14 of 15 proofs pass: register counters saturate and never wrap, interrupt clear race, frame and coefficient commit, no fetch start in a commit cycle, fetch beat and burst accounting (unbounded), fetch line tags (bounded at 16 cycles with two bursts outstanding), output FIFO, status queue and merge counter lose and duplicate nothing, every trigger and retirement gets exactly one record in order (at product size, split by queue slot into `line_records_0` to `line_records_3`, each assuming that all invariants of the four held in the cycle before), the line queue bound and the time from a trigger or retirement to its record at `GAP` 2, `LAG` 7, `MAX_LEN` 6 and a queue of 4 entries (`line_queue_small`: at most 4 entries, every record within 16 periods), sample memory writes and reads (bounded at 80 cycles). `line_queue`, the same bound (30) and record time at product size, has no verdict and is listed in `dv/formal/known_failures.txt` | `make formal` |
| Mutants, all 33 rows | 29 killed, 2 proved equivalent by eqy (m24 at 2 x 4, m26 at 16 x 2), 2 waived with reasons (m01, m15). m07 left the table when the fetch start of line control was rewritten and its line was gone, and a second draw (seed `kobe`) added m31 and m32, both killed. m08 left when the constant `Gap` of line control became the parameter `GAP` and its line was gone, and a third draw (seed `sendai`) added m33 and m34, both killed. m10 left when the register file's write decode moved into registers made in the setup phase and its line was gone, and a fourth draw (seed `nara`) added m35 and m36, both killed | `make mutants` |
| Accuracy, 0 degree line, four beams, full and half table | 0.662 % PRD of the RTL output against a double-precision delay-and-sum (target 1 %) | `make accuracy` |
| Accuracy, lines steered at -20 and +20 degrees, scatterers on the array axis | 16.4 % and 5.39 % PRD (target 1 %, missed) | `make accuracy` |
| Accuracy, lines steered at -20 and +20 degrees, scatterers on the steered axis | 0.705 % and 0.710 % PRD | `make accuracy` |
| Delay accuracy | worst stair-step error 0.21875 sample, limit 0.21875 (bound 3/16 plus 1/32) | `make delays` |
| Synthesis, product size (64 channels, 4 beams) | 1,990,826 cells after fanout repair, 29.3 mm2 of cells plus 9.0 mm2 of SRAM (80 macros), setup slack +2.342 ns at the slow corner at 96 MHz, 0 failing endpoints (worst path `penable_i` to `prdata_o`), 1,131 s for synthesis and about 2 hours with timing at two threads beside two layouts, on commit `24a1a1f`, before the line control change of `3adca65`. Hold is -0.503 ns at the fast corner before clock tree synthesis | `make synth-rx` |
| Synthesis, reduced build (16 channels, 2 beams) | 317,401 cells after fanout repair, 5.03 mm2 of cells plus 2.23 mm2 of SRAM, setup slack +2.395 ns at the slow corner at 96 MHz, 0 failing endpoints, 1,422 s for synthesis and 38 min with timing on a machine loaded about twofold, on commit `a4011f8`, before the register file, line control, table fetch reader and reset retiming changes of `86772a8`, `7082c3c`, `13abafe` and `36256b8`. Hold is -0.503 ns at the fast corner before clock tree synthesis. The constraints then had no port drive or load | `make synth NBF_NCH=16 NBF_NBEAM=2` |
| Gate-level check of the reduced netlist | reset from X in Icarus: every control output known at all 215 checks, ID reads 0x4E42_4631. Scoreboard tests `clean_b2` and `clean_b1` on the netlist in Verilator: 2 lines and 768 beats each, all match. Netlist of commit `a4011f8`, 14 min | `make gls` |
| Layout, stream output | 22,136 cells, every net routed, no DRC violation, setup +1.830 ns (slow) and +2.817 ns (fast), hold +0.393 ns (slow) and +0.157 ns (fast) at 96 MHz, on commit `29204d7` | `make pnr UNIT=stream_out` |
| Layout, ingest (2 channels) | 2,728 cells, every net routed, no DRC violation, setup +1.306 ns (slow) and +2.805 ns (fast), hold +0.447 ns (slow) and +0.178 ns (fast), on commit `29204d7` | `make pnr UNIT=ingest` |
| Layout, table fetch (16 channels, 2 beams, 8 macros) | 17,337 cells, every net routed, no DRC violation, setup +0.769 ns (slow) and +2.286 ns (fast), hold +0.576 ns (slow) and +0.192 ns (fast), on commit `a3ab7b9` | `make pnr UNIT=table_fetch` |
| Layout, line control (2 channels, 2 beams) | not laid out on the current RTL, see Layout in the known issues | `make pnr UNIT=line_ctrl` |
| Layout, register file (2 channels) | 21,118 cells, every net routed, no DRC violation, setup +0.651 ns (slow) and +2.368 ns (fast), hold +0.368 ns (slow) and +0.139 ns (fast), on commit `801b1b7` | `make pnr UNIT=regs` |
| Layout, interpolator (2 channels, 2 beams) | 31,839 cells, every net routed, no DRC violation, setup +0.420 ns (slow) and +2.861 ns (fast), hold +0.371 ns (slow) and +0.080 ns (fast), on commit `2451661` with the floorplan settings of main | `make pnr UNIT=interp` |
| Layout, delay generator (2 channels, 2 beams) | 3,225 cells, every net routed, no DRC violation, setup +1.346 ns (slow) and +2.439 ns (fast), hold +0.419 ns (slow) and +0.176 ns (fast), on commit `29204d7` | `make pnr UNIT=delay_gen` |
| Layout, summation (2 channels, 2 beams) | 7,870 cells, every net routed, no DRC violation, setup +1.238 ns (slow) and +2.799 ns (fast), hold +0.392 ns (slow) and +0.168 ns (fast), on commit `29204d7` | `make pnr UNIT=sum` |
| Layout, sample memory (2 channels, 2 beams, two 2P macros) | 9,019 cells, every net routed, no DRC violation, setup +0.512 ns (slow) and +2.970 ns (fast), hold +0.344 ns (slow) and +0.127 ns (fast), on commit `4251fdd`. The power check was not read for this run | `make pnr UNIT=sample_mem` |

The accuracy study, its scenario and the segment counts are in
`doc/accuracy.rst`. The tables of the scenario need 373 to 396 segments per
beam at a bound of 3/16 sample. The accuracy and delay figures were measured
again on commit `0f8d678` with the same figures
as on `810b5cd`. The synthesis at both sizes and the gate-level check ran
on `a4011f8`. The register file, line control, the table fetch reader and the
reset retiming flop changed after it (commits `86772a8`, `7082c3c`, `13abafe`
and `36256b8`), and so did the ingest, the table fetch, line control and the
reset of every unit later, and neither synthesis nor the gate-level check has
run on that RTL. The layouts ran on the commits named in their rows, with the
port drive and load of `syn/constraint.sdc`.

### Transmit beamformer

| Target | Figure | Make target |
| --- | --- | --- |
| Lint and elaboration | Verilator `-Wall` and slang clean at 64 and 16 elements, no latch, loop, undriven or multiply driven net | `make lint`, `make elab` |
| Transmit tests | 64 runs, directed and random on fixed seeds at 64 and 16 elements, with random initial state and assertions on, every element compared in every cycle, and every register read and `irq_o` compared in its exact cycle (`regs_timing` reads each register in the cycle before and the first cycle of every kind of change), all pass | `make test-tx` |
| Shortest interval at 64-cycle read latency | 0 `NOT_READY` in 64 slots of 256 cycles (target: every event fires at its interval) | `make test-tx` (`min_interval`) |
| First level at `FireLatency + delay`, receive trigger at `FireLatency + T0_OFFSET` | exact in every cycle of every test, delays 0 to 8,191 and waveforms up to 32 steps of 63 cycles | `make test-tx` (`longest_delay`, `longest_wave`) |
| Fault campaign: one descriptor word in 1,000 corrupted, AXI error responses, random inhibits and early syncs | 2,463 events on 6 fixed seeds: 108 damaged, all skipped and flagged, 1,984 clean, all bit-exact, 0 mismatches, 0 hangs, no element driven from a damaged descriptor. A seventh run with a planted expectation fails as it should | `make tx-faults` |
| Pairing with the receive beamformer: inhibits, bad descriptors, late, missing and early syncs, a commit of both blocks, a slot skipped for `BUSY`, a `STOP`, and a reset of the transmit block alone with `rst_ni` falling between clock edges | 15 runs (13 at 16 elements, two at 64), every receive line maps to its event, `TX_SKIPPED` on exactly the lines of skipped slots, no line lost or duplicated, every end-of-line beat exact and every line's data bit-exact against the receive beamformer's reference model. In every run no transmit output that clocked logic samples changes between clock edges, and the reset runs assert `rst_ni` in mid-period, which is how a zero-delay simulation shows a reset tearing its neighbour. No reset-domain check was run | `make test-pair` |
| Coverage of `rtl/nbf_tx_*.sv` | 100.0 % of lines (166 of 166) and 98.9 % of branches (271 of 274) over the 64 transmit runs (target 90 %), with three exclusions, each with its reason in `dv/coverage/tx_exclusions.txt`, and all 31 cover points of the transmit test plan hit | `make coverage` |
| Formal proofs | `tx_channel` unbounded (interlock, no drive before `FireLatency + delay`, only the clamp after an abort), `tx_counters` unbounded (the eleven counters and the lost count of the error log step by one with their events, saturate and never wrap, `COUNTER_SAT` only on the step to the top), `tx_seq` unbounded by k-induction for any effective frame settings (one record per slot in order, fire only with a good head entry of the slot's own event and never into a clamping array, one trigger per slot with the receive flag, progress), `tx_fetch` unbounded at 2 elements (fetch order, one burst, beat accounting, two entries, ready head), all pass (`tx_seq` 285 s and `tx_fetch` 64 s on a loaded machine) | `make formal` |
| Frame number wrap at the shortest interval | `frame_wrap` at 16 elements: 65,540 slots of 256 cycles through the 16-bit wrap of the frame number, records and descriptor addresses checked on both sides of it, passes (686 s and 794 s of CPU time in two runs) | `make soak` |
| Mutants, all 30 rows | 30 killed, t11, t12 and t31 by the later tests `regs_counter_clear`, `regs_ctrl_strobes` and `regs_access`. t06, t07, t15 and t23 left the table when the fetch and sequencer were reworked and their lines were gone, and a second draw (seed `ise`) added t31 to t34 | `make mutants` |
| Synthesis, 64 elements | 51,569 cells after fanout repair, 1.05 mm2, setup slack +2.109 ns at the slow corner at 96 MHz, 0 failing endpoints, 963 s for synthesis, on commit `24a1a1f`. Hold is -0.127 ns at the fast corner before clock tree synthesis | `make synth-tx` |
| Layout, whole block at 16 elements | 36,940 cells, every net routed, no DRC violation, setup +0.320 ns (slow) and +2.104 ns (fast), hold +0.621 ns (slow) and +0.142 ns (fast), on commit `24a1a1f` | `make pnr UNIT=tx` |
| Gate-level check of the 16-element netlist | reset from X in Icarus: every output known and every pulser and trigger output low at all 215 checks, `pready_o` and `m_axi_rready_o` high from the third edge after the release, ID reads 0x4E42_5458. `normal_frame` seed 2 on the netlist in Verilator: 4,285 cycles, 68,432 element checks (2,594 driven), no mismatch. Netlist of commit `d0f0323` (31,476 cells, setup +1.795 ns at the slow corner), 2 min 19 s for the transmit part | `make gls` |

### I/Q and color-flow processor

| Target | Figure | Make target |
| --- | --- | --- |
| Lint and elaboration | Verilator `-Wall` and slang clean at 4 and 2 beams, no latch, loop, undriven or multiply driven net | `make lint`, `make elab` |
| Top-level tests | 54 runs, directed and random on fixed seeds at 4 and 2 beams, with random initial state and assertions on, every output beat compared bit-exact with the reference model, every register read and `irq_o` compared: B-mode frames at each decimation and beam count, ensembles of 2 and 16 with each wall filter length and range average, windows at the start and end of the line, mixed frames, output stalls, back-to-back, empty and one-beat lines, long lines, invalid members, line gaps, commits while running and while disabled, illegal commits, `ENABLE` cleared mid-line, a reset of the block alone mid-line with an APB access in the first cycle after it, and one test for each review finding F1 to F5, all pass | `make test-flow` |
| Full rate at four beams | `throughput`: 40 lines, 44,059 input beats at one beat every 2 cycles with the output ready, the input held 0 cycles beyond the 2-cycle rate and the stated line-start cost | `make test-flow` (`throughput`) |
| Fault campaign: invalid, short and long lines, line gaps, random output stalls | 4 fixed seeds at 4 and 2 beams, 1,101 output lines: 417 made damaged by a fault, all flagged, 653 with no flag, all bit-exact, the other 31 flagged although no fault was aimed at them, every beat of every line matching the model (0 mismatches), 0 hangs, 0 beats dropped. A fifth run with a planted expectation fails with exactly one mismatch, as it should | `make flow-faults` |
| I/Q accuracy: PRD against a double-precision demodulator and filter with the same coefficients | full-scale tone 0.0155 %, 0.0151 % and 0.0157 % and echo line 0.0594 %, 0.0581 % and 0.0590 % at D = 2, 4 and 8 (target 0.1 %) | `make flow-accuracy` |
| Flow accuracy on moving scatterers with noise, ensembles of 8 and 16, each wall filter, range average 1 and 4 | worst phase error of R1 0.0000278 turn (target 2^-10 = 0.000977), worst error of log2 R0 0.0231 (target 1/16) and of log2 \|R1\| 0.0222, over 12 settings and the estimates above 2^-20 of full scale | `make flow-accuracy` |
| Pairing with the receive beamformer (16 channels, 2 beams into 2 beams) | 13 runs: I/Q frames, packets with an ensemble of 4, a damaged member, output backpressure, a reset of the processor alone and of the receive block alone inside a line with `rst_ni` falling between clock edges, and a planted-error run that must fail. Every output line maps to its receive line, with the number, flags and beat count the specification gives (except across the processor's own reset, where the model alone checks), every output beat matches the model, and no output of either block that the other or an APB master samples changes between clock edges, with `rst_ni` asserted in mid-period in the reset runs. No reset-domain check was run | `make test-flow-pair` |
| Mutants, all 30 rows | 26 killed, 2 proved equivalent by eqy (f01, f20), 2 waived with reasons (f05, f18) | `make mutants` |
| Layout, framer (1 beam) | 7,148 cells, every net routed, no DRC violation, setup +0.541 ns (slow) and +2.487 ns (fast), hold +0.385 ns (slow) and +0.139 ns (fast), on commit `a3ab7b9` | `make pnr UNIT=flow_framer` |
| Synthesis, 4 beams | 215,981 cells after fanout repair, 3.37 mm2 of cells plus 2.40 mm2 of SRAM (16 macros of 512 x 64), setup slack +1.504 ns at the slow corner at 96 MHz, 0 failing endpoints, worst paths from the decimator's tail flag into its accumulators at 35 cell levels, 1,276 s for synthesis, on commit `24a1a1f`. Hold is -0.462 ns at the fast corner before clock tree synthesis | `make synth-flow` |

The figures of the CI targets are from `.ci/run` on commit `712e665`, and the
accuracy figures from `make flow-accuracy` on commit `6924700`.

## Known issues

### Receive beamformer

| Item | Reason |
| --- | --- |
| Layout | `make pnr` fails for the receive beamformer, because line control has not been laid out since its fetch cycle was worked out with and without a fetch result (`3adca65`), and no run of it has finished detailed routing. At floorplan the path from `tf_result_i` into `fetch_ptr_q`, which missed by -0.78 ns after global routing in its last run, now has +4.58 ns, and the worst path of the unit +1.99 ns. The other eight units pass to the end of the flow (see Measured results and `doc/synthesis.rst`). The table fetch repairs hold to a 0.7 ns margin, because after routing the clock reaches its macros later than global routing estimated: at 0.5 ns its macro inputs ended at -0.078 ns of hold (`24a1a1f`). |
| Hold repair | Hold repair in the layout flow adds about 25 % buffers per unit, because the 0.25 ns clock uncertainty also applies to hold. |
| Buffer writes before activation | The good verdict of the table fetch does not wait for the buffer writes. The last row write lands in the cycle before the earliest activation that line control can give, with no cycle to spare. The assertions `GoodWritesEnd` and `NoActivateWhileWriting` check it in every test, but no proof covers it (`fetch_tags` replaces the buffers by a stub), and a shorter path from result to activation in line control would break it. |
| Port latency figures | The latencies that the specification gives from a compute period to its data beat at the port (20 cycles, 19 at 16 x 2) and to an end-of-line beat (21 and 20) were measured with a monitor outside the testbench on the RTL before the fixes of the lock start, the table deadline, the fetch pick and the reset, and no test checks them. |
| `CURRENT` after a give-up | The specification gives no cycle in which the fetch state in `CURRENT` returns to 0 after a good table is given up. `current_after_empty` and `current_after_retire` read it from the second period after the give-up on. |
| Steered accuracy lines miss 1 % PRD | With the scatterers on the array axis, the lines steered at 20 degrees pass beside them and carry only sidelobe energy, and the 1/16-sample delay rounding alone gives 11.7 % and 3.6 %. The target and the 512-segment limit stand. |
| Line queue proof undecided at product size | `line_queue` states the line queue bound of 30 and the time from a trigger to its end-of-line record as induction invariants of line control with the real line timing, without assuming the bound. Its helper invariants tie the registered fetch pick, write index, cut, trigger permission and swap test, the copies of the newest triggered line's `w0` and length and the phase copy that selects the shared read ports to the state they were taken from. Its base case passes, but bitwuzla was still running after 42 minutes of CPU time on the induction step (76 minutes on a loaded machine, no limit), so `make formal` stops it after 10 minutes. Checked one assertion at a time on an earlier harness, 42 of 51 closed within 150 s each and none gave a counterexample. The nine that did not are the age and position bounds over all 32 queue slots. The same harness passes at `GAP` 2, `LAG` 7, `MAX_LEN` 6 and a queue of 4 entries (`line_queue_small`), the smallest line timing at which triggers, retirements, empty lines and cuts still meet, with the bound derived the same way (4) and every record within `LAG + MAX_LEN + 3` = 16 periods. `LAG`, `GAP`, `MAX_LEN` and the queue depth are parameters of line control for this, with the package values as defaults. Until the product proof closes, its bound rests on the derivation in `doc/design.rst`, on the small proof, on `queue_worst` and on the assertions `QueueWithinBound` and `LineRecordInTime` in every test. |
| Swap test of line control | Each queue entry tests in phase 0 whether its `w0` is the one write index that swaps at the next tick (`period - (LAG - GAP - 1)`), which takes one subtractor instead of one per entry. A pending line therefore swaps at exactly that tick. If it ever missed it, the line would never swap and would hold the queue until reset, where the age compare it replaced would only have swapped late. The line timing makes the miss impossible at the product values, which `line_queue_small` proves at small values, and the assertion `SwapOnTime` checks at every swap in every test. Line control does not check at elaboration that `GAP` is at least 2, `LAG` at least `2 GAP + 2` and the queue depth a power of two that holds the bound, which the argument needs when the parameters are set away from the package values (only the proofs do that). |
| Equivalence of the line control changes | The fetch schedule of line control moved into `nbf_line_fetch`, and the token delay of the interpolator and the summation into `nbf_token_delay`, with no intended change of behaviour. The top-level tests and the `line_records` proof pass on both. An equivalence check with eqy proved the interpolator at 2 x 2, and for the summation at 16 x 2 it proved 1,493 partitions and stopped at its 20-minute limit with the rest open. For line control at 2 channels, every partition but the next state of the line queue was proved, and that one ran out of memory at 12 GB (and out of time at a queue depth of 4), so the check is incomplete. The fetch pointer carried both ways through the tick was checked the same way (2,829 of 2,830 partitions, the same one open, stopped at 10.5 GB). |
| Formal proofs not built | The datapath between line control and the stream output is in no proof, so the time to the end-of-line beat at the port is checked by the scoreboard only. That a fetch delayed by a commit reads table 0 of the new frame is tested (`regs_commit_fetch`), not proved. |
| Bounded proofs | `fetch_tags` is bounded at 16 cycles with two outstanding bursts, and `sample_mem` at 80 cycles from a full ring. The k-induction of the sample memory did not finish in 40 minutes. |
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
| CI run time | `.ci/run` on a clean clone with an empty HOME took 31 minutes 23 seconds (commit `712e665`, all three blocks) on an eight-core machine that was running three layouts of four threads beside it, a little over the half hour that `make ci` aims at. The proofs start at once. The longest is `line_queue`, which its own limit stops after 10 minutes. The mutants of the three blocks took 278 s, 201 s and 163 s. |

### Transmit beamformer

| Item | Reason |
| --- | --- |
| Proof scope | `tx_seq` and `tx_fetch` are unbounded proofs by k-induction for any effective frame settings, but the sequencer's harness assumes what the format check guarantees (an interval above `FireLatency + T0_OFFSET` and a span above `FireLatency` within the interval), and `tx_fetch` runs at 2 elements with the descriptor checker replaced by a free outcome and frames at base 0 and stride 256. |
| Frame number wrap | `frame_wrap` takes the frame number through its 16-bit wrap (65,540 slots of 256 cycles, 16.8 million cycles, 16 elements) in `make soak` only. Two runs on a loaded machine took 686 s and 794 s of CPU time (15 to 18 minutes), so `make test-tx` never reaches the wrap. |
| Counter saturation | The counters saturating at 0xFFFFFFFF and `COUNTER_SAT` are shown by the `tx_counters` proof only, because no simulation reaches the top. `counter_saturation` checks the counts below it. |
| Pairing test scope | The pairing test builds the receive block at 16 channels and 2 beams only, and it runs the transmit block at 64 elements in two of its 15 runs. |
| Mutant t10 | Its old text (`if (log_held) begin`) appears twice in `nbf_tx_regs.sv`. The lines added for the reset retiming flop moved the drawn `ERRLOG_POP` line, and the runner, which takes the nearest line with the same text, now mutates the `ERRLOG_HEAD` copy instead. That mutant is killed too (by the assertion `EmptyLogReadsZero`), but it is no longer the drawn one. |
| Assertions in the mutant kills | 12 of the 30 transmit mutants are killed by assertions in the RTL rather than by the scoreboard. |
| Input paths into the slot decision | `sample_i` (for `ALIGN`) and the array's combinational `clamp_pending_o` reach the fire decision in the same cycle, and the fire fans out to about 2,500 flops. Synthesis meets 96 MHz on these paths with +2.5 ns, before layout. |
| APB read data | As in the receive block, `prdata_o` and `pslverr_o` are gated by `psel_i`, `penable_i` and `pwrite_i`, the only paths from an input straight to an output. |

### I/Q and color-flow processor

| Item | Reason |
| --- | --- |
| Layout, coverage, proofs and gate-level check | Of the seven layout units only the framer has been laid out (it passes), so `make pnr` fails for the block. The other six ran to floorplan only, with the figures in `doc/synthesis.rst`. The block has not been through `make coverage`, `make formal` or `make gls`. Its invariants are concurrent assertions in the RTL, run in every test: the credit rule (`PushWasOwed`, `CreditsCoverFifo`, `OweBounded`), the hazard rule (`NoReadInFlight`, `NoPortCollision`, `StartOnEmptyPipeline`), no overflow of the output FIFO or the I/Q delay (`NoFifoOverflow`, `NoQueueOverflow`) the fixed unit latencies, and at the top that no output line leaves without its processed input line or packet, none is lost by the time the block is idle and no more are in flight than the output FIFO can hold (`NoLineWithoutInput`, `NoLineLostAtIdle`, `LinesInFlightBounded`). The order of the output lines is checked by the scoreboard, not by an assertion. |
| Input hold with lines faster than the receive beamformer's | At four beams and D = 2, short I/Q lines sent at one beat per cycle right behind a flow line (`f4_order` seed 41) are held 2,204 cycles in all, against 1,580 for an ideal 8-beat input FIFO taking one beat every 2 cycles, because the beats owed for the 36-cycle I/Q delay and the line tails fill the credit count. With the receive beamformer's timing (`throughput`) and at 1 or 2 beams the input is held exactly as the ideal FIFO is. The specification does not state a bound for this case. |
| I/Q accuracy margin | On the echo line about 0.055 % of the 0.059 % PRD comes from rounding the output to 16 bits and about 0.015 % from the 12-bit phase of the sine table, so an echo line about 4.5 dB quieter (baseband RMS below about 440 LSB) would miss 0.1 %. The target is met on the scenario of `make flow-accuracy` only. |
| Power floor of the flow target | The target's power floor (2^-20 of full scale) is taken as the mean \|y\|^2 per term of R0, averaged over the range average, relative to 2^30, the power of a complex sample of magnitude 2^15. |
| Mutant kill of f16 | f16 (the CORDIC's pre-rotation taken at a real part of 0 as well) differs only where the real part of R1 is exactly 0 after normalization, and `flow_ensembles` kills it only because one of its random settings happens to give that case. A directed test with a Doppler shift of exactly a quarter turn per line would kill it on purpose and is not written yet. |
| Mutants waived | f05 (the estimator copies its line descriptor one cycle late outside a start) and f18 (the wall coefficient at index `WALL_TAPS` reaches the filter) are equivalent only through facts that hold across units (the descriptor is read only while sums of a last member arrive; the register file commits unused wall coefficients as zero), which eqy cannot see at a unit boundary, so they are waived, not proved. |
| Pairing test scope | The pairing test never sees a gap in the receive line numbers or a line over 16,384 samples, and it has no `ENABLE` change or commit in mid-stream. A reset of either block alone runs in mid-stream, but the receive block is not started again after its own. Output stalls make the receive beamformer truncate lines, which the test accepts because the receive specification requires it. |
| One-cycle meetings | The meetings of the specification (a commit waiting for the frame start, `ENABLE` set or cleared in the cycle an end-of-line beat is taken) are driven by the tests only as the testbench can place them from the ports, because the cycle in which the block takes a line's first beat is inside the block. |
| Line start cost | The framer passes the first beat of a line no earlier than 32 cycles after the previous end-of-line beat. The receive beamformer's stream never waits for it, but a run of empty lines (end-of-line beats only) is taken at one line per 32 cycles. |
| Memory limit of the flow | The sine table (1,025 x 15 bits, read as a ROM by synthesis) and the 64-beat output FIFO (64 x 66 flops) exceed the layout flow's 4,096-bit limit for inferred memories, so `syn/config.mk` raises it for this block alone. The ensemble memory is in SRAM macros. |
