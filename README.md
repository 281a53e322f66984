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
- APB4 register file with shadowed frame settings, interrupts, an error log
  and counters. The C header is `sw/nbf_regs.h`.

The interface specification is `doc/interface.rst`. The design, the review of
the plan and the accuracy study are in `doc/`.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | the RTL, `nbf.f` file list, assertion macros, lint waivers |
| `dv/tb/` | class-based top-level testbench, reference model, scoreboard |
| `dv/unit/` | unit testbenches of the sample memory and the delay generator |
| `dv/py/` | NumPy and SciPy companion: tables, coefficients, bit-exact model, accuracy |
| `dv/tests/` | test list, known failures, table and coefficient cases |
| `dv/mutants/` | deliberate test bugs and their runner |
| `doc/` | specification and design documents |
| `syn/` | OpenROAD flow configuration, constraints and timing script |
| `sw/` | register header |

## Running

The test command is `make ci`, which `.ci/run` calls after installing the
Python packages. It runs `make lint`, `make elab`, `make test` and
`make mutants`. Verilator 5, slang, Yosys and Python 3.11 come with the
machine image and are checked, not installed. The other targets are
`make accuracy`, `make delays` and `make synth`.

## Measured results

Each figure was measured on this tree with the make target named beside it.

| Target | Figure | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean at 64 x 4 and 16 x 2 | `make lint` |
| Elaboration | no latch, combinational loop, undriven or multiply driven net | `make elab` |
| Top-level tests | all listed tests pass, directed and random on fixed seeds, with random initial state and assertions on | `make test` |
| Unit tests | sample memory (4 x 4 and 4 x 2, 6 runs) and delay generator (8 seeds) pass | `make test` |
| Table fetch time, largest table (4,866 words) at 64-cycle read latency | 2,464 sample periods from an aligned base, from 0x0FF8 and with a packed stride (target under 2,500), four beams on every sample meanwhile | `make test` (`fetch_time`) |
| Accuracy, 0 degree line, four beams, full and half table | 0.662 % PRD of the RTL output against a double-precision delay-and-sum (target 1 %) | `make accuracy` |
| Accuracy, lines steered at -20 and +20 degrees, scatterers on the array axis | 16.4 % and 5.39 % PRD (target 1 %, missed) | `make accuracy` |
| Accuracy, lines steered at -20 and +20 degrees, scatterers on the steered axis | 0.705 % and 0.710 % PRD | `make accuracy` |
| Delay accuracy | worst stair-step error 0.21875 sample, limit 0.21875 (bound 3/16 plus 1/32) | `make delays` |
| Mutants of the units with their own testbenches | 6 of 8 killed, 1 proved equivalent by eqy, 1 waived with a reason | `make mutants` |
| Synthesis, reduced build (16 channels, 2 beams) | 296,922 cells after fanout repair, 4.71 mm2 of cells plus 2.23 mm2 of SRAM, setup slack +1.31 ns at the slow corner at 96 MHz | `make synth NBF_NCH=16 NBF_NBEAM=2` |

The accuracy study, its scenario and the segment counts are in
`doc/accuracy.rst`. The tables of the scenario need 373 to 396 segments per
beam at a bound of 3/16 sample.

## Known issues

| Item | Reason |
| --- | --- |
| Steered accuracy lines miss 1 % PRD | With the scatterers on the array axis, the lines steered at 20 degrees pass beside them and carry only sidelobe energy, and the 1/16-sample delay rounding alone gives 11.7 % and 3.6 %. The target and the 512-segment limit stand. |
| Full-size synthesis not timed | Synthesis of the 64 x 4 build did not finish in 54 minutes (synthesis of the reduced build took 33 minutes). Only the reduced build has a timing figure. |
| Hold at the fast corner after synthesis | 25,576 endpoints fail hold by up to 0.50 ns before clock tree synthesis and hold repair, which run only in the layout flow. No layout has been run (`make pnr` does not exist yet). |
| Mutants of the top-level units not in CI | Their 22 rows were run once with `dv/mutants/run.sh` (rows m03 to m30, with the later catching tests of `dv/mutants/retest.txt` for m04, m12, m13 and m14): 16 killed and 6 survived (m07, m15, m21, m25, m26, m27). The survivors still need a test or a proof. Each row needs a full testbench build of about five minutes, so these rows are not in `make mutants` yet. |
| Fault campaign not built | There is no make target yet for the random campaign with corrupted table words, saturating bursts and early triggers. |
| Register tests incomplete | Counter saturation at 0xFFFFFFFF cannot be reached in simulation and is not tested. |
| Review case not run | The stream of largest tables at a 2,600-period trigger period with one early trigger is not run. A clip longer than the stuck run is not tested at the top level. |
| Formal proofs | No SymbiYosys proof exists yet. |
| Line queue overflow | The 32-entry line queue can overflow under a contrived mix of a very small `WATCHDOG` and bursts of triggers. Only an assertion catches it. |
| Fetch right after a small table | Up to four 64-beat bursts are issued before a table's header arrives, so a largest table started right after a small one waits for those discards and took 5,045 cycles in a unit run, over the 5,000-cycle budget. At a swap the earlier fetch is long finished. |
| Lane parameter flops | The next-line and active parameter sets of the 256 lanes are about 20,000 flops, because all lanes must switch in one cycle at the swap. |
