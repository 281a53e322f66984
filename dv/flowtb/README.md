# Flow testbench

The testbench drives `nbf_flow_top` through its ports and compares every output
beat, in order and bit for bit, against a transaction model written from the
I/Q and color-flow processor interface specification. The model is a set of
plain classes. It takes every beat handshaken at `s_axis`, every APB access and
every reset as the monitor sees it take hold (on the third edge after `rst_ni`
falls), and it gives the output beats of every
line, the register events each line causes and the values of every register.
It does not predict cycles inside the block, so the tests keep control writes
well away from line boundaries, where the specification leaves the outcome to
a cycle the testbench cannot see.

## Components

| Class | Job |
| --- | --- |
| `nbf_flow_cfg` | frame settings and FIR bank, as written or as committed |
| `nbf_flow_dsp` | sine, log2 and arctangent tables built from their formulas, mixer, decimator and estimator |
| `nbf_flow_model` | alignment, positions, gaps, roles, packets and their ensemble memory, discards, idle, commits, output beats |
| `nbf_flow_regs_model` | shadow registers, commit rules, status, counters, error log, interrupts, with one view of the registers per cycle |
| `nbf_flow_source` | input lines with gaps before a line, beat spacing and random pauses; junk in unused lanes, `tuser` bits 7:1 and `tlast` |
| `nbf_flow_sink` | `tready` high, random, or low in scheduled stalls |
| `nbf_flow_apb_driver` | APB4 master with an access placed in a chosen cycle, or right after the previous one |
| `nbf_flow_monitor` | samples every port once a cycle, steps the model and the scoreboard, counts input hold cycles against an ideal input FIFO |
| `nbf_flow_scoreboard` | output beats against the model, register reads, `pslverr` and `irq_o` |
| `nbf_flow_stim` | the stimulus file of `file_stim` |

The interface `nbf_flow_if` carries the stream and APB checks and the reset
behaviour of the outputs.

## Comparisons

The model gives the beats of an I/Q line and of a flow line as soon as the
input beat that completes them has been taken, so a block reset can check that
the beats that left before it are the start of what was expected. Beats seen
at `m_axis` wait for the model when they come first. A test fails on any
mismatch, on beats the model does not give, and on expected beats that never
leave before the cycle watchdog (`+LIMIT`, 3,000,000 cycles) or the drain
time-out of a test ends it.

The register file takes an output end-of-line beat at its handshake and shows
its effect from the second cycle after, so counters of output lines, `LAST_*`,
the log and the interrupt bits of output lines are compared in the exact
cycle. Input-side values (input, discard, gap and lost-packet counters,
`ALIGNED`, `COMMIT_PENDING`, `CURRENT` and their interrupt bits) trail the
`s_axis` handshake by the input FIFO, so a read may return any value the model
held from a bound cycle up to the setup cycle. The bound comes from the last 11
input beats (the FIFO holds 8), the last output line that left and, with the
output ready for 600 cycles, 600 cycles back. `IDLE`, `RUNNING` and the `IDLE`
interrupt are compared once the block has settled (600 cycles without a beat
or a `CTRL` write), when every field is compared exactly and `irq_o` is checked
in every cycle. Each read of `IRQ_STATUS` also checks `irq_o` in its setup
cycle against the value read.

The position in `CURRENT` is not compared while the block is stopped, because
the next line's position is only found at the next alignment. `RUNNING` is
taken as set from the `ENABLE` write until the block stops.

## Input hold

The monitor counts the cycles in which a beat is offered and not taken. With
`ideal_on` set it also plays an ideal input FIFO of 8 beats that takes a beat
at most every 2 cycles, and the first beat of a processed line no earlier than
32 cycles after the previous end-of-line take, an `ENABLE` change or an idle
commit. A beat offered while the ideal FIFO is full at the start of the cycle
counts as held. `throughput` requires no hold at all with the output ready.
`back_to_back` and `f3_short_member` allow the ideal FIFO's hold and 2 cycles
a line. `f4_order` only prints it, because the ideal FIFO has no output
credits, and at 4 beams and decimation 2 (4 output beats for every input beat)
the credits of beats in flight can hold an end-of-line beat.

## Running

```
dv/run_flow.sh build/flowtb dv/tests/flow_tests.txt
dv/run_flow.sh build/flowtb dv/tests/flow_fault_campaign.txt
```

build the 4-beam and the 2-beam testbench (`cfg=reduced`) once and run the
list with `JOBS` runs at once (1 by default). A test passes when it prints
`TEST PASSED`. One that prints `TEST FAILED` and is named in
`dv/tests/flow_known_failures.txt` is counted as a known failure. A crash, a
time-out or a missing verdict always fails. A single test runs from a build
folder as `Vnbf_flowtb +TEST=mixed_frames +SEED=5 +verilator+rand+reset+2`.

| Plusarg | Effect |
| --- | --- |
| `+VERBOSE` | logs every decision of the model |
| `+TRACE_IN` | logs every input handshake, APB cycle and, with the ideal FIFO on, its fill |
| `+ERROR_LIMIT=n` | prints up to n errors (30 by default) |
| `+LIMIT=n` | cycle watchdog |
| `+LINES=n` | input lines of `fault_campaign` |
| `+PLANT` | in `fault_campaign`, one expected beat is changed, so the run must fail with exactly one mismatch |
| `+STIM=file`, `+DUMP=file` | stimulus and output dump of `file_stim` |

`dv/flowtb/model_check.sh <folder> [seeds]` checks the model alone: its tables
and arithmetic against known values, two packet cases of line gaps, and
random clean frames against `flow_numpy.py`, a NumPy model of the same
arithmetic written separately.

## Tests

| Test | What it checks |
| --- | --- |
| `bmode_frames` | I/Q frames at every decimation and beam count |
| `flow_ensembles` | ensembles of 2 and 16, wall filters of 1, 2 and 3 taps, range averages of 1 to 8, windows at the start and at the end of the line |
| `mixed_frames` | random frames of I/Q lines and packets, some members short |
| `output_stalls` | `tready` stalls of every length from 1 to 64 cycles and of 100 to 3000, then random `tready` |
| `back_to_back` | lines of 0, 1 and a few beats at one beat a cycle with no gap, windows of one depth, input hold against the ideal FIFO |
| `long_lines` | lines of 16,384 data beats and more as I/Q lines and members, windows ending at sample 8192 |
| `invalid_members` | upstream flags inside and outside `INVALID_MASK` on members and I/Q lines |
| `line_gaps` | missing lines inside packets, across packets and frames, and long gaps |
| `numbers_unchecked` | `CHECK_NUMBERS` clear, the first line at position 0 and no gap found |
| `commits` | a commit while idle read in the next cycles, a commit while running applied at the frame start, shadow and FIR writes refused and a second `COMMIT` ignored while pending, `COMMIT` with `ENABLE` |
| `illegal_commits` | each commit rule broken once, the old settings running after, `COMMIT_ERROR` cleared by a legal commit |
| `enable_toggle` | `ENABLE` cleared inside an I/Q line and inside a packet, set inside a line, and set with `CHECK_NUMBERS` clear |
| `reset_mid_line` | block resets inside a member and inside an I/Q line, an access held over the release and one set up in the first cycle out of reset, realignment |
| `random_state` | register values out of a random start, a reset under an output stall |
| `regs_access` | reset values, unmapped and read-only addresses, byte lanes, address bits 1:0, fields that hold more than the legal values |
| `regs_irq_log` | every interrupt source, write-one-to-clear, the log past 8 entries, counter and log clears |
| `credit_stalls` | windows ending with every member, so an end-of-line beat owes its 4 last outputs, short I/Q lines right behind, `tready` low half the time and long stalls |
| `extremes` | full-scale inputs and coefficients, saturating decimators in both directions, zero sums, opposite members (a half-turn phase) and the largest power sums |
| `regs_same_cycle` | an output line's end-of-line beat held and taken in a chosen cycle, with a counter clear, an interrupt clear, a log clear and a pop of a full log from two cycles before to three cycles after its event cycle |
| `throughput` | the build's beams at decimation 2 and a 512-depth window, lines as the receive beamformer sends them, no input hold |
| `f1_gap_packets` | line 3 of packets A and B lost: A ends with line 4, B starts afresh at its second member; lines 2 to 5 lost: A is lost and counted |
| `f2_reset_align` | a 128-line frame with a block reset released at beat 400 of line 70, roles of every line after it |
| `f3_short_member` | a 512-depth window with 3 wall taps and a member cut at 100 depths, last or not, and a last member of no beats |
| `f4_order` | windows ending with the last member and the next frame's first I/Q line right behind |
| `f5_disable_commit` | `ENABLE` cleared at beat 300 of an I/Q line, then decimation 4 and a new FIR bank committed; `ENABLE` cleared inside a packet |
| `fault_campaign` | random frames with invalid, short and long lines, line gaps and output stalls |
| `file_stim` | a stimulus file, with every output beat written to a dump |

## Fault campaign

`make flow-faults` runs `dv/tests/flow_fault_campaign.txt`. The campaign
follows the frame positions by the specification's rules itself, so it knows
which output line carries which damage without the model. It fails on any
mismatch, hang or dropped beat, any damaged output line without a flag, or a
clean line that is not bit-exact, and the runner prints the totals.

## File stimulus

`file_stim` reads `+STIM=<file>`, one item a line: `W <addr> <data>` (APB
write), `R <addr>` (APB read, printed as `READ`), `D <tdata>` (data beat),
`E <tdata>` (end-of-line beat) and `I <cycles>` (idle before the next line or
access). Writes and reads wait until the source has sent every line before
them and the output has drained. With `+DUMP=<file>` every output beat is
written as `<tuser> <tlast> <tdata>` in hex. Every beat is still compared
against the model.
