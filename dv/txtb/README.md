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
element, never one polarity straight after the other).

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
would otherwise let two orders pass.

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

| Plusarg | Effect |
| --- | --- |
| `+VERBOSE` | logs every decision of the model and every burst of the slave |
| `+ERROR_LIMIT=n` | prints up to n errors (30 by default) |

Every test ends with a summary of what it compared (cycles, element checks,
driven element cycles, records, register reads) and fails when it compared
no driven element, no record or no register read, unless it is a test in
which nothing may drive.
