# Transmit testbench

The testbench drives `nbf_tx_top` through its ports and compares every output
in every cycle against a cycle model written from the transmit interface
specification. The model is a set of plain classes. It takes the APB accesses,
the sync, inhibit and sample inputs and the AXI handshakes as the monitor sees
them, and it predicts the level of every element, `rx_trig_o`, `rx_skip_o`,
`irq_o`, every slot record and every register value. The AXI slave's timing is
an input to the model, so the model does not predict when a beat arrives, but
it does check that each read address is the descriptor the specification
calls for and that it is issued on time.

## Components

| Class | Job |
| --- | --- |
| `nbf_tx_desc` | descriptor fields as software writes them, the 22-word encoding and random waveforms and delays |
| `nbf_tx_crc` | byte-table CRC-32 (zlib), checked against the value of "123456789" at start-up |
| `nbf_tx_desc_info` | the model's decode of a fetched descriptor and its outcome, first match as specified |
| `nbf_tx_model` | frames, slots, sync, ALIGN, the two-entry fetch buffer, aborts, receive triggers and records |
| `nbf_tx_array_model` | delays, waveforms and abort clamps of each element |
| `nbf_tx_regs_model` | settings, commit, counters, error log, interrupt status, with a history of register values |
| `nbf_tx_axi_mem` | AXI4 read slave: latency, rvalid gaps, arready delay or no answer, error responses and held beats by address, rlast on a chosen beat |
| `nbf_tx_apb_driver` | APB4 master that can place an access phase in a chosen cycle |
| `nbf_tx_pin_driver` | sample grid with a random phase, and sync and inhibit changes in chosen cycles |
| `nbf_tx_monitor` | samples every port once a cycle and steps the model and the scoreboard |
| `nbf_tx_scoreboard` | element levels, triggers and `irq_o` every cycle, and every APB read and `pslverr` |

The interface `nbf_tx_if` carries the APB and AXI protocol assertions, the
reset behaviour of the outputs and the pulser interlock (one control per
element, never one polarity straight after the other). It models the internal
reset with three flops of its own, the two of the synchronizer and the
retiming flop of the units, so the model and the checks enter and leave reset
on the third edge after `rst_ni` falls or rises, as the block does. The pulser
outputs are checked low from the fall of `rst_ni` itself, also 1 ps after it.

## Cycle numbering

Cycle `c` starts with rising edge `c`. A driver acts in cycle `c` by driving
just after edge `c`, and the monitor reads the values of cycle `c` at edge
`c + 1`. The model steps cycle `c` in three parts: the decisions of the cycle
(CTRL actions of a write in `c - 1`, aborts applied in `c`, the slot start),
then the outputs of the cycle, then the inputs seen in the cycle. Everything
the specification times from an input therefore counts from the cycle the
testbench drove it in.

## Register timing

The model keeps each register value with the cycles it held in, and it makes
every change in the cycle given under Register timing in the transmit
interface specification. A record or a frame end of cycle `X` reaches the
model's register file in `X + 1` and shows from `X + 2`, an early sync that
allows cycle `e` shows from `e + 2`, and `STATUS` and `CURRENT` are taken from
the sequencer state that the cycle begins with. `FETCH_BUSY` follows the
`m_axi_arvalid_o` the monitor sees, because the specification times the fetch
only to within 2 cycles, and the model checks that rise separately.

The scoreboard compares every read with the value of its setup phase and
`irq_o` with the model's interrupt line in every cycle, with no tolerance.
`CURRENT` is not compared after a frame ends, and `ERRLOG_HEAD` is not
compared while the log is empty, because the specification leaves both open
there. The same-cycle rules (a clear or a pop meeting a record) are part of
the model, so the tests that place such accesses are compared like any other,
and they check the outcome of each trial against the rule as well.

`regs_timing` reads every register that follows the sequencer with its setup
phase in the cycle before a change and in its first cycle. It also requires
the model to show a change in that very cycle, so a probe cannot drift off the
change it is meant for. A lag of one cycle in `LAST_EVENT` or in `STATUS`
fails it.

## Running

```
dv/run_tx.sh build/tx dv/tests/tx_tests.txt
```

builds the 64-element and the 16-element testbench (`cfg=reduced`) once and
runs the list with `JOBS` runs at once (3 by default). A test passes when it
prints `TEST PASSED`. One that prints `TEST FAILED` and is named in
`dv/tests/tx_known_failures.txt` is counted as a known failure. A crash, a
time-out or a missing verdict always fails. A single test runs from the build
folder as `Vnbf_txtb +TEST=normal_frame +SEED=1 +verilator+rand+reset+2`.
With `NBF_GLS` defined the testbench takes a synthesized netlist of
`nbf_tx_top` with its size built in, which `make gls` uses to run
`normal_frame` on the 16-element netlist.

| Plusarg | Effect |
| --- | --- |
| `+VERBOSE` | logs every decision of the model and every burst of the slave |
| `+ERROR_LIMIT=n` | prints up to n errors (30 by default) |
| `+SLOTS=n` | slots to play in `random_frames` and `fault_campaign` |
| `+PLANT` | in `fault_campaign`, expects element 0 off in one cycle where it drives, so the run must fail with exactly one mismatch |

The testbench's own interface drives change on stable class members only,
because Verilator may evaluate the right-hand side of a clocking-block drive
at the output skew rather than at the statement.

Every test ends with a summary of what it compared (cycles, element checks,
driven element cycles, records, register reads) and fails when it compared
no driven element, no record or no register read, unless it is a test in
which nothing may drive.

## Tests

Each line of `dv/tests/tx_tests.txt` names a test, its seed and any plusargs.
`cfg=reduced` selects the 16-element build.

| Test | What it checks |
| --- | --- |
| `normal_frame` | four random events played twice |
| `min_interval` | 64 slots of 256 cycles at a read latency of 64 cycles, with the count of `NOT_READY` reported and required to be 0 |
| `longest_delay` | delay 8191 on the first and the last element |
| `longest_wave` | 32 steps of 63, with and without invert |
| `invert` | alternate events inverted |
| `format_rules` | each format rule alone, each with its passing neighbour (span and drive time one under, dead time exactly met, steps past the count, an element past `NCH`), and `T0_OFFSET` against the interval |
| `align_odd` | an odd interval fails with `ALIGN` and passes without it |
| `crc_errors` | wrong CRC words, a data bit flipped in memory, CRC ahead of a format error |
| `axi_errors` | SLVERR and DECERR on each of the 22 beats, EXOKAY as no error |
| `rlast_framing` | `rlast` on beats 1, 11, 21, 23, 26 and 31, and an error response on a late beat |
| `external_sync` | syncs on time, late, early, at the timeout, one cycle before it and missing, and syncs while the first slot is not due |
| `internal_sync_ignored` | syncs in internal mode change nothing and are not counted |
| `align_grid` | `ALIGN` with an odd fallback interval in internal and external mode |
| `first_slot_fallback` | the slave never takes the address, so every slot is `NOT_READY` from `F + FALLBACK_INTERVAL` |
| `desc_ready_edge` | the last beat two cycles and one cycle before a slot, and at the first slot's fallback limit |
| `frame_repeat` | three frames of three events, with `CURRENT` and `LAST_EVENT` read in every slot |
| `repeat_forever_stop` | `FRAME_REPEAT` 0 ended by `STOP` |
| `commit_running` | a commit while a frame runs starts the new frame at the next boundary |
| `axi_stress` | rvalid gaps, arready delays and latency changes between 1 and 250 cycles |
| `first_slot_after_trigger` | a new frame right after `ABORT` waits for the old frame's receive trigger |
| `late_first_after_trigger` | as above in external mode, with descriptor 0 ready after `F + FALLBACK_INTERVAL` but before the old trigger, so slot 0 begins in the cycle after the trigger without a sync and fires |
| `stop_waiting` | `STOP` before the first slot |
| `inhibit_idle` | inhibit with no frame, between events, and across slot starts |
| `inhibit_mid_event` | inhibit rising from three cycles before a slot to the last cycle of its event, with every pulser cycle after the abort counted |
| `abort_clamp_busy` | interval 256, `ABORT_CLAMP` 63 and an inhibit late in the event make the next slot `BUSY` |
| `clamp_ends_at_slot` | interval 256 and `ABORT_CLAMP` 20, with inhibits placed so that the clamp ends two cycles and one cycle before the next slot start (the slot fires) and in its cycle (`BUSY`) |
| `ctrl_at_slot` | `COMMIT`, `STOP` and `ABORT` acting from two cycles before to two cycles after a slot start, checked against the meeting table |
| `ctrl_mid_burst` | the same writes while a burst is held half delivered |
| `reset_midburst` | `rst_ni` with a burst half delivered and `inhibit_i` held high across it, a read held over the release that must complete in the first cycle after it (the third edge after `rst_ni` rises), `INHIBIT` raised by the held inhibit, and a clean frame after |
| `random_state` | register values out of reset twice, the second time in mid-frame |
| `regs_access` | reset values, unmapped offsets, read-only writes, every byte lane and address bits 1:0 |
| `regs_effective` | `FRAME_EVENTS`, `DEAD_TIME`, `FALLBACK_INTERVAL`, `SYNC_TIMEOUT` and `ABORT_CLAMP` at their special values |
| `regs_irq` | each interrupt source under each enable, and write-one-to-clear |
| `regs_log_overflow` | 19 flagged records into a log of 16, read out in order |
| `regs_same_cycle` | counter clear, interrupt clear, log clear and a pop of a full log from two cycles before to five cycles after a slot end |
| `regs_counter_clear` | counter clear and log clear each leave the other alone, clears without lane 0 do nothing, `COUNTER_CLEAR` reads 0, and a counter clear in the cycle a record is counted and in the cycle after |
| `regs_ctrl_strobes` | `ENABLE`, `COMMIT`, `STOP` and `ABORT` act only with lane 0 written, and shadow registers take only the strobed lanes |
| `random_frames` | random frames as in the fault campaign but without damage |
| `counter_saturation` | a frame in which every counter steps at least once per round of eight slots: after one and after three rounds every counter reads exactly the model's count, at least one per round, with no `COUNTER_SAT`, then a counter clear one cycle before, in, one and two cycles after and four cycles after a record that steps `CNT_SKIPPED`, and the counts again two rounds after the last clear |
| `ext_waiting_ctrl` | `COMMIT` and `STOP` acting at due - 1, due, due + 1, one cycle before the sync timeout and at it, each with no sync or a sync allowing the cycle before, the cycle of or the cycle after the action |
| `frame_end_regs` | `STATUS`, `IRQ_STATUS` (`FRAME_DONE`), the record registers and a counter read from 4 cycles after a frame end: last repeat in both modes, `STOP` in a slot and before the first slot, `ABORT` in flight and in the final slot, and a switch to a committed frame |
| `regs_timing` | the cycle before and the first cycle of each register change: a record in `LAST_EVENT`, `LAST_STATUS`, a counter, `ERRLOG_STATUS` and `IRQ_STATUS`, a slot start in `STATUS` and `CURRENT`, the end of an event and of a burst in `STATUS`, a commit, a frame start and a frame end, an inhibit edge and an early sync |
| `external_random` | random external frames with syncs on time, late, early, at and one before the timeout, missing, in bursts and as long levels, and inhibits in slots and across slot starts |

`frame_end_regs` and `ext_waiting_ctrl` place their reads from 4 cycles after
the frame end, where every register shows it. `CURRENT` is read in the final
slot, because the specification leaves it open once the frame has ended.

## Counter saturation

A counter cannot be brought near 0xFFFFFFFF by events in a test of sensible
length, and the testbench never reaches into the design, so no test sees a
counter saturate or `COUNTER_SAT` rise. The proof `tx_counters` carries that
claim on the register file at full width: every counter steps by one with its
event, holds at the top without wrapping and raises `COUNTER_SAT` only on the
step onto it. `counter_saturation` checks the counts below the top.

## Frame number wrap

`regs_same_cycle` prints one `SAME_CYCLE` line per trial. An access phase up
to one cycle after the slot end, where the register file takes the record,
must leave the record's effect, and a later one must win.

## Frame number wrap

The frame number wraps after 65,536 frames, and a frame takes at least one
slot of 256 cycles, so no setting reaches the wrap in fewer than 16.8 million
cycles. `frame_wrap` plays one event of 256 cycles per frame with
`FRAME_REPEAT` 0 for 65,540 slots and then stops the frame. In the eight slots
around the wrap it reads `CURRENT`, `LAST_EVENT`, `LAST_STATUS` and
`ERRLOG_STATUS`, and it inhibits the slots of frames 0xFFFF and 0 so that
their records also reach the error log, which is read out at the end. The
model checks every read address as in any test, and the test requires the
model's records around the wrap to carry frame numbers 0xFFFC to 3 and every
descriptor there to be read from the frame base. At 16 elements two runs on a
loaded machine took 686 s and 794 s of CPU time (15 to 18 minutes), far too
long for `make test-tx`, so `make soak` runs it from
`dv/tests/tx_soak_tests.txt`.

## Fault campaign

`make tx-faults` runs `dv/run_tx_faults.sh` over
`dv/tests/tx_fault_campaign.txt`. Each run plays random frames (settings,
external or internal mode, `ALIGN`, latency and stalls) with one descriptor
word in 1,000 corrupted in memory, an error response on about one descriptor in
50, inhibit pulses in 4 % of the slots, early syncs and the odd `STOP` or
`ABORT`. The campaign keeps its own list of the addresses it damaged, so the
damaged events are known without the model. It fails on any hang, any
mismatch, any pulser cycle driven where the model expects off, any damaged
event that fired or carries no flag, or a clean event that is not bit-exact.
The `+PLANT` run must fail with exactly one mismatch.

