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

| Target | Figure | Make target |
| --- | --- | --- |
| Lint | Verilator `-Wall` and slang clean at 64 x 4 and 16 x 2 | `make lint` |
| Elaboration | no latch, loop, undriven or multiply driven net | `make elab` |
| Top-level tests | 33 of 33 pass (directed and random, fixed seeds) | `make test` |
| Unit tests | sample memory 6 runs, delay generator 8 seeds, all pass | `make test` |
| Delay accuracy | worst stair-step error 0.21875 sample against a limit of 0.21875 (bound 3/16 plus 1/32) | `make delays` |

## Known issues

| Item | Reason |
| --- | --- |
| See the closing list below | |
