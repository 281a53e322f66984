# Pairing testbench

This testbench runs the transmit beamformer `nbf_tx_top` and the receive
beamformer `nbf_top` side by side on one 96 MHz clock, with `rx_trig_o` on
`trig_i` and `rx_skip_o` on `trig_skip_i`, as they sit together in the probe.
Every transmit slot whose event has the receive-trigger flag sends one
trigger, so the receive block must end exactly one line per slot, in slot
order, and mark with `TX_SKIPPED` the lines whose slot did not fire. We check
that this holds through inhibits, an abort clamp that skips a slot for `BUSY`,
bad descriptors, late and missing syncs, a commit of both blocks and a `STOP`,
and we check every line against the receive beamformer's reference model.

The receive block is built with 16 channels and 2 beams. The transmit block
has 16 elements, or 64 in the runs marked `cfg=tx64` in the test list. Each
block has its own APB driver and AXI memory (`nbf_apb_driver`
and `nbf_axi_mem` of the receive testbench, 64 cycles of read latency). The
receive ADC driver plays noise on every channel, and `sample_i` is channel 0's
valid, so the transmit block sees the receive block's sample grid.

## Scenario

`pair_frame` plans two transmit frames from its seed, and the receive block is
committed with one table per event of each, so that receive line numbers follow
transmit event numbers.

| Part | Transmit block | Receive block |
| --- | --- | --- |
| first frame | internal mode, 5 to 7 events, repeated until the commit, `ALIGN` on half the seeds | `FRAME_LINES` equal to the event count, lines of 900 to 1,100 samples |
| damage | one descriptor with a wrong CRC and one with `SLVERR` on word 7, both in every repeat | none |
| inhibit | `inhibit_i` high over 2 or 3 slots, rising mid-interval or, on half the seeds, while the event before them is in flight (from one cycle before its slot start) | none |
| busy | before the commit, away from the inhibit, one event whose last element is delayed to end 16 cycles before the next slot, the latest the format rules allow. A 4-cycle `inhibit_i` pulse aborts it in a cycle of that element's waveform, and with `ABORT_CLAMP` 63 the clamp runs into the next slot, which is skipped with `BUSY` | the aborted slot's line is clean, the `BUSY` slot's line has `TX_SKIPPED` |
| commit | both blocks committed one after the other, anywhere from the trigger to 150 cycles before the slot boundary | the next trigger takes table 0 of the new frame |
| second frame | external mode, 5 or 6 events, `SYNC_TIMEOUT` 1,000, played once on the seeds that abort, and otherwise repeated until a `STOP` written in its last planned slot, which must end it at that slot's boundary | lines of 800 to 1,000 samples |
| syncs | on time (0 to 40 cycles after the due cycle), one late (400 to 900 cycles), one missing, one early sync, and on half the seeds a descriptor whose interval fails the format rules | none |
| abort | on some seeds `CTRL.ABORT` is written after the last event has ended and before its trigger, which must still come | the last line is clean |
| late descriptor | on half the seeds event 0 of the external frame is held in memory until 300 cycles after `FALLBACK_INTERVAL`, so its slot begins not ready at the fallback interval | the skipped line takes table 0 |

Event intervals lie between 2,400 and 2,800 cycles (even with `ALIGN`),
`FALLBACK_INTERVAL` is 2,600 and `T0_OFFSET` lies between 0 and 400, so every
line and its 16-period gap end before the next trigger. The receive watchdog
and the stuck check are off.

The test follows the slots through the triggers it sees. From each slot start
it places the inhibit edges, the commit and the next sync, and it works out the
cycle in which the next slot must begin, which it then checks. The first slot
of each frame is the exception: its start depends on the descriptor fetch, so
only the first slot of the external frame is pinned, by a sync 400 cycles after
its frame starts or, when its descriptor is held, by the fallback interval.
Both error logs are popped every 600 cycles.

## Checks

| Check | Expected |
| --- | --- |
| slot starts | every start after the first, from the previous start and interval, the sync and the sample grid |
| triggers | one per slot, `rx_skip_o` exactly on the slots the plan skips, and low for an event aborted in flight, which fired |
| end-of-line beats | one per trigger, line numbers 0, 1, 2 and so on, no flag but `TX_SKIPPED`, which is set exactly when the trigger had `rx_skip_o` |
| pulsers | some element drives between the start of a fired slot and the next start, none in a skipped slot (an event aborted in flight is not checked) |
| receive lines | the receive model (`nbf_model` of the receive testbench) evaluates one line per trigger, with `w0` and the phase from the trigger's cycle, `TX_SKIPPED` from `rx_skip_o`, and the table and length from the trigger's slot. Every end-of-line word must equal the model's, and every line, skipped or not, must be clean apart from `TX_SKIPPED` and bit-exact in data and `tuser`, through the receive scoreboard |
| transmit error log | one entry per flagged slot in slot order, with its frame, event, flags and fired bit, and the line of the same index carries `TX_SKIPPED` when the slot did not fire |
| receive error log | one entry per skipped slot, in order, with the slot's index as line number and `TX_SKIPPED` as its only flag |
| counters | each transmit counter against the plan, receive `CNT_LINES` equal to the slots, `CNT_DAMAGED` and `CNT_TX_SKIPPED` equal to the skipped slots, both `ERRLOG_STATUS` empty with nothing lost |
| stop | the frame still runs after the `STOP` write and no longer 4 cycles after the boundary |
| end | `FRAME_DONE` set, no frame running, receive block idle |

A run with no end-of-line beat, no flagged slot or no error log entry fails.
The interface `nbf_pair_if` also asserts that `rx_skip_o` is never high
without `rx_trig_o` and that the trigger lasts one cycle, and the testbench
asserts that no element drives both polarities.

## Reset of the transmit block alone

The transmit block has a reset of its own, which follows the receive block's
at the start, and its AXI memory is reset with it. In `tx_reset` the
transmit block plays a clean internal-mode frame of 4 to 6 events, repeated,
while the receive block takes one line per trigger. After 2 to 7 triggers its
`rst_ni` falls 1.5 to 4.5 or 6 to 9.5 ns after a clock edge, away from the
APB drives 1 ns after the edge: in the cycle of the next trigger or up to two
cycles around it, in a cycle in which an element of the next event drives, or
anywhere in the slot before that trigger. It stays low for 4 to 20 cycles.
Once the receive line in flight has ended, the transmit block is set up again
and plays the frame once. An error log is popped every 600 cycles throughout,
so APB accesses also meet the reset.

A zero-delay simulation shows an output that follows an asynchronous reset as
a change between clock edges, which is what tears a neighbour's flops in
silicon. The interface `nbf_edge_if` therefore records every change of the
transmit outputs that clocked logic samples (`rx_trig_o`, `rx_skip_o`, the
APB outputs and the AXI read master's outputs) and fails the run on any that
does not fall on a rising clock edge. APB read data and `pslverr_o` may also
change with the APB inputs.

| Check | Expected |
| --- | --- |
| edges | no transmit output change between clock edges, from the end of the first reset to the end of the run |
| pulsers | low 1 ps after the fall of `rst_ni` and in every cycle until the block leaves reset |
| reset timing | `pready_o` and `m_axi_rready_o` high in the two cycles after the fall, and from the third every sampled output low until the third cycle after the rise |
| triggers | none while the block is in reset, every one without `rx_skip_o`, and the frame's events once after the restart |
| receive lines | one clean line per trigger, in order, each bit-exact against the receive model with table `i mod` the event count |
| counters | transmit `CNT_FIRED` equal to the events after the restart, receive `CNT_LINES` equal to the triggers, nothing damaged or logged |

## Running

```
make test-pair
dv/run_pair.sh build/pair dv/tests/pair_tests.txt
```

Each size named in the list is built once. A single test runs from
`build/pair/logs` as `../reduced/Vnbf_pair_tb +TEST=pair_frame +SEED=1`, or
with `../tx64/Vnbf_pair_tb` at 64 transmit elements. `+VERBOSE` logs every
trigger and end-of-line beat. The plan is printed at the start of each run.
`+PLANT` expects slot 0 to be skipped for an inhibit that is never driven, so
the run must fail. `+TEST=tx_reset` runs the reset of the transmit block
alone.
The runner lets a failing RTL assertion log its error and carry on, so that
the run still reaches its checks, and then counts the test as failed. Tests
that fail against the design are listed with their reasons in
`dv/tests/pair_known_failures.txt`. `NBF_RTL_F` and `NBF_TX_RTL_F` replace
the file lists of the two blocks.
