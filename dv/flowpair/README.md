# Receive and processor pairing testbench

This testbench runs the receive beamformer `nbf_top` and the I/Q and color-flow
processor `nbf_flow_top` on one 96 MHz clock, with the receive output stream
`m_axis_*` wired straight to the processor's `s_axis_*`, as the two blocks
sit together in the scanner. The processor's reset follows the receive
block's, except in the tests that reset one block alone. Both are built small: 16 receive
channels with 2 beams, and a processor with `NBEAM` 2.

The receive block is driven by the environment of its own testbench
(`nbf_env`, with the ADC driver, the AXI table memory, the APB driver and the
table and frame helpers of `nbf_tests`). Its reference model plans every line,
and its scoreboard checks every beat that crosses the link. The processor is
driven by the parts of the flow testbench: its APB driver, its output sink, and
its monitor, which feeds the processor's reference model (`nbf_flow_model`)
with the beats taken on the link, so that its scoreboard compares every output
beat bit for bit.

## Checks

A monitor on the link records each receive line (its number, its flags and the
data beats counted on the stream) and each output line of the processor. At
the end we work out from the framing rules of the processor which output line
each receive line calls for, and compare them in order.

| Check | Expected |
| --- | --- |
| first link line | discarded, and its number aligns the next line at `((n + 1 - FRAME_ORIGIN) mod 65536) mod F` |
| I/Q line | the receive line's number and flags, `ceil(B/2) * ceil(L/D)` data beats |
| flow line | one per packet, with the last member's number, the OR of the members' flags and `B * K` data beats, where `K` is the smallest number of depths a member covers |
| block flags | `MEMBER_INVALID`, `SHORT_MEMBER` and `PACKET_DAMAGED` as the members give them, no `LINE_GAP` or `LONG_LINE`, nothing above bit 6, and no flow flag on an I/Q line (the saturation flags are left to the model) |
| order | output lines in the order of the receive lines, none missing and none extra |
| output stream | every data beat of a line has the line's kind, and the end-of-line count equals the data beats sent |
| data | every output beat equal to the processor's reference model fed with the link |
| receive lines | every beat on the link equal to the receive model, and each end-of-line count equal to the beats seen |
| counters | `CNT_INPUT_LINES`, `CNT_IQ_LINES`, `CNT_FLOW_LINES`, `CNT_GAPS`, `CNT_DISCARDED`, `CNT_LOST_PACKETS` and `CNT_REJECTED` against the link lines, and every register read against the processor's register model |

## Tests

Each test draws its settings from its seed. Receive lines have their own table
each. They follow one another at the line length plus `GAP` (16 periods), or
at the table fetch time when that is longer, and three lines in four come 1 to
60 periods later still. A run covers three frames of the processor and up to
three lines more, so that at least two frames are complete whatever position
the first processed line takes.

| Test | Scenario |
| --- | --- |
| `iq_frame` | 4 to 10 I/Q lines per frame and no packets, 1 or 2 beams, `D` of 2, 4 or 8, lines of 150 to 400 samples, or on a third of the seeds of 1 to 40 samples, whose outputs are all completed by the end-of-line beat. Every frame line must come out clean. |
| `packet_frame` | 1 to 3 I/Q lines and 2 or 3 packets of ensemble 4, 1 or 2 beams, `D` of 2, 4 or 8, 1 to 3 wall filter taps, a range average of 1, 2 or 4, and a color window that ends inside the line. `FRAME_ORIGIN` is drawn, so the first processed line often lands inside a packet, which then gives a `PACKET_DAMAGED` flow line. A clean flow line and a clean I/Q line are required. |
| `damaged_member` | as `packet_frame`, with the table CRC of a middle member of a packet in the second frame and of an I/Q line of the first frame broken. Both receive lines end with `TABLE_CRC` and no data, so the I/Q line passes the flag on with no data beat, and the packet's flow line carries `TABLE_CRC` with `MEMBER_INVALID` and `SHORT_MEMBER` and no depth. |
| `output_backpressure` | as `packet_frame` with 2 beams, `D` of 2 or 4 and flow lines of at least 80 beats. The output is ready 35 to 60 % of the cycles, and four stall windows are placed, two of them across the whole output of a packet's last member, whose flow line does not fit in the output FIFO. The processor must then hold the link, and the run fails when it never does. A hold longer than the receive FIFO can cover makes the receive block cut its line (`TRUNCATED`), which the receive checks allow here, and that line is a short member for the processor. |
| `flow_reset` | as `packet_frame`, and the processor's `rst_ni` falls alone inside a link line of the second frame, after 1 to L/2 of its data beats, 1.5 to 4.5 or 6 to 9.5 ns after a clock edge, for 4 to 20 cycles. The processor is then set up and enabled again as at the start. The receive line held meanwhile may be cut (`TRUNCATED`). The line mapping does not follow the lines lost in the reset, so this test leaves the output lines to the processor model, and requires output lines after the reset and a beat offered on the link while the processor was in reset. |
| `rx_reset` | as `packet_frame`, and the receive block's `rst_ni` falls alone in the same way. The receive block stays idle after it, so the link lines are those that ended before the reset, and the line cut by it never ends. The mapping, the counters and the model check the processor on those lines. |

In both reset tests the processor's `rst_ni` is driven by the test, and the
interface `nbf_edge_if` records every change of the outputs of each block
that the other block or an APB master samples (the stream handshakes and
data, the APB outputs and, for the receive block, the AXI read master). A
zero-delay simulation shows an output that follows an asynchronous reset as a
change between clock edges, so the run fails on any change that does not
fall on a rising clock edge. APB read data and `pslverr_o` may also change
with the APB inputs. The test also checks, in the middle of every cycle, that
the block in reset runs on in the two cycles after the fall of its `rst_ni`
and that its sampled outputs are low from the third until the third cycle
after the rise, and the testbench asserts that no beat crosses the link while
either block is in reset.

## Running

```
make test-flow-pair
dv/run_flow_pair.sh build/flowpair dv/tests/flow_pair_tests.txt
```

The script merges the two file lists, dropping the lines they share, builds
once and runs the list one test at a time (`JOBS` sets more). A single test
runs from `build/flowpair/logs` as
`../reduced/Vnbf_flowpair_tb +TEST=packet_frame +SEED=3`, and `+VERBOSE` logs
every link line, every output line and the steps of both models. An RTL
assertion logs its error and the run goes on to its checks, and the script
then counts the test as failed.

`+PLANT` changes the number of one expected output line and one bit of the
first beat the processor model compares. The planted run must fail with
exactly one mismatch in each (`PLANT map=1 model=1`), which shows that both
comparisons can fail. Tests that fail against the design are listed, with
their reasons, in `dv/flowpair/known_failures.txt`.
