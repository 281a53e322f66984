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
retiming flop of the units, so the model and the checks leave reset on the
third edge after `rst_ni` rises, as the block does.

## Cycle numbering

Cycle `c` starts with rising edge `c`. A driver acts in cycle `c` by driving
just after edge `c`, and the monitor reads the values of cycle `c` at edge
`c + 1`. The model steps cycle `c` in three parts: the decisions of the cycle
(CTRL actions of a write in `c - 1`, aborts applied in `c`, the slot start),
then the outputs of the cycle, then the inputs seen in the cycle. Everything
the specification times from an input therefore counts from the cycle the
testbench drove it in.

## Register timing

The specification lets the register file show a record up to 3 cycles after
the slot ends, and it leaves open a cycle or two in the status bits, the early
sync count and the interrupt sources. The model applies each of these in the
cycle the specification names and keeps every register value with the cycle
it took effect. A read whose setup phase is in cycle `s` must return a value
that held in some cycle from `s - 3` to `s + 1`, and `irq_o` in cycle `c` must
equal the model's interrupt line at some cycle from `c - 3` to `c + 1`. Shadow
registers, `CTRL` and the other registers that only APB writes change are
compared exactly. `CURRENT` is not compared after a frame ends, and
`ERRLOG_HEAD` is not compared while the log is empty, because the
specification leaves both open there.

Tests that put a counter clear, a log pop or an interrupt clear in the same
cycle as an event check the same-cycle rule separately, because the lag above
would otherwise let two orders pass. `regs_same_cycle` and
`counter_saturation` print one `SAME_CYCLE` line per trial. An access up to
the record's own slot end must leave the record's effect, one more than 3
cycles after it must win, and in between either is allowed.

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
| `regs_same_cycle` | counter clear, interrupt clear, log clear and a pop of a full log from two cycles before to five cycles after a record |
| `regs_counter_clear` | counter clear and log clear each leave the other alone, clears without lane 0 do nothing, `COUNTER_CLEAR` reads 0, and a counter clear at a record and 4 cycles after one |
| `regs_ctrl_strobes` | `ENABLE`, `COMMIT`, `STOP` and `ABORT` act only with lane 0 written, and shadow registers take only the strobed lanes |
| `random_frames` | random frames as in the fault campaign but without damage |
| `counter_saturation` | a frame in which every counter steps at least once per round of eight slots: after one and after three rounds every counter reads exactly the model's count, at least one per round, with no `COUNTER_SAT`, then a counter clear one cycle before, in, one cycle after and four cycles after a record that steps `CNT_SKIPPED`, and the counts again two rounds after the last clear |
| `ext_waiting_ctrl` | `COMMIT` and `STOP` acting at due - 1, due, due + 1, one cycle before the sync timeout and at it, each with no sync or a sync allowing the cycle before, the cycle of or the cycle after the action |
| `frame_end_regs` | `STATUS`, `IRQ_STATUS` (`FRAME_DONE`), the record registers and a counter read 4 cycles after a frame end: last repeat in both modes, `STOP` in a slot and before the first slot, `ABORT` in flight and in the final slot, and a switch to a committed frame |
| `external_random` | random external frames with syncs on time, late, early, at and one before the timeout, missing, in bursts and as long levels, and inhibits in slots and across slot starts |

`frame_end_regs` and `ext_waiting_ctrl` place their reads so that the setup
phase falls 4 cycles after the frame end, where only the value after the end
is accepted. `CURRENT` is read in the final slot, because the specification
leaves it open once the frame has ended.

## Counter saturation

A counter cannot be brought near 0xFFFFFFFF by events in a test of sensible
length, and the testbench never reaches into the design, so no test sees a
counter saturate or `COUNTER_SAT` rise. The proof `tx_counters` carries that
claim on the register file at full width: every counter steps by one with its
event, holds at the top without wrapping and raises `COUNTER_SAT` only on the
step onto it. `counter_saturation` checks the counts below the top.

## Frame number wrap

A frame number wrap needs 65,537 slots of at least 256 cycles, about 16.8
million cycles. The testbench runs roughly 12,000 cycles a second in either
size, which would make it a test of over 20 minutes, so no test covers the wrap.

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

