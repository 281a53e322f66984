# Top-level testbench

The testbench drives `nbf_top` through its ports and checks every beat it
sends against a reference model written from the interface specification. It
is class based and runs on Verilator with `--timing`. The model plans each
test before the samples start: it encodes the tables, works out which lines
are valid, which flags they carry and every data beat they give, and the
scoreboard then compares what comes out of the stream.

## Components

| Class | Job |
| --- | --- |
| `nbf_adc_driver` | plays the sample plan, one valid per channel every other cycle, with per-channel faults (off phase, missing valid, both phases, stuck values, full-scale bursts, over-range bit) |
| `nbf_trig_driver` | pulses `trig_i` in either cycle of a planned sample period |
| `nbf_apb_driver` | APB4 reads and writes with byte strobes, checks `pslverr` |
| `nbf_axi_mem` | sparse 64-bit memory, in-order bursts with a read latency (64 cycles by default), SLVERR or DECERR on chosen words, hold-back of a chosen word, burst checks |
| `nbf_axis_sink` | stream sink that is always ready, randomly ready or stalls, and writes beats to a file |
| `nbf_model` | table encoder and parser with CRC-32, ingest events, line sequencing, stair-step delays, interpolation, apodization, gain and saturation |
| `nbf_scoreboard` | bit-exact data beats of clean lines, flags of every line, line order and the end-of-line bound |
| `nbf_tau_monitor` | lane delays of `u_delay_gen.lane_tau_o` against the model during every compute period |

The interfaces in `nbf_tb_if.sv` carry the AXI, stream and APB protocol
assertions. The delay monitor cannot see where the block's own sample periods
start, so it accepts any fixed offset from 0 to 7 cycles that matches the
whole test.

Sample periods are counted from the start of the plan (index 0). Before the
plan starts the ADC driver sends zeros with valid, which lets the block lock.
A line triggered at index `w0` is computed at `w0 + n + 504`, so every
expectation is written in plan indices.

## Running

The integration script builds both sizes and runs the list:

```
dv/run_top.sh build/top dv/tests/top_tests.txt
```

A single test runs from the build folder as
`Vnbf_tb +TEST=clean_b4 +SEED=1 +verilator+rand+reset+2`. A failing test
prints one line per mismatch (test, seed, line, index, beam, expected, seen)
and a register dump. These plusargs help with debugging:

| Plusarg | Effect |
| --- | --- |
| `+VERBOSE` | logs the planned lines, triggers, bursts, end-of-line beats and table fetch times |
| `+ERROR_LIMIT=n` | prints up to n errors (30 by default) |
| `+TRIG_PHASE=p` | pulses every trigger in phase p of its sample period |
| `+CRC_LEAD=n` | in `crc_timing`, sends the first CRC word n periods before the swap (3 by default) |

## Tests

Each line of `dv/tests/top_tests.txt` names a test, its seed and any
plusargs. `cfg=reduced` selects the 16-channel, 2-beam build, which is used
where the test does not need the full array.

| Test | What it checks |
| --- | --- |
| `clean_b1`, `clean_b2`, `clean_b4` | two clean lines of random tables in 1, 2 and 4 beam modes |
| `aperture` | apertures of 16, 32 and 64 channels at first channels 0, 20, 37 and 48 |
| `half_full` | half tables in every beam mode, and a four-beam half table whose output must equal its full table on periodic samples |
| `steered` | linear steering, then a focus whose outer delays grow |
| `length_extremes` | lines of one sample and a line of 16,384 samples |
| `segments_512` | 512 boundaries on every beam of a 4,866-word table |
| `boundary_runs` | boundaries on consecutive samples, alone and in runs |
| `coarse_wrap` | delay steps that change the coarse sample and wrap the phase together |
| `back_to_back` | lines exactly the length plus 16 apart, then one a period sooner (aborted) |
| `late_trigger` | a first trigger 6,000 periods after the commit |
| `crc_timing` | the CRC word arrives three periods before the swap (clean), then one period after it (`TABLE_NOT_READY`) |
| `dynamic_aperture` | start samples that grow with distance from the centre |
| `coherent_sat` | 64 identical channels, full weights and a gain near 3 at phase 8, so the beam saturates (`OUTPUT_SAT`, no wrap) |
| `random_mix` | random frames, modes, apertures, lengths, latencies and backpressure |
| `table_parser` | the model's parser against the shared table files and their manifest |
| `table_errors` | rejected tables and error responses give invalid lines without data |
| `abort_empty` | triggers in consecutive periods give empty lines, a later one cuts a line short |
| `adc_faults` | channel events flag their line and exclude the channels from the next one |
| `truncation` | a long stall of the stream drops the rest of a line |
| `watchdog` | missing triggers retire pending lines until a trigger comes |
| `registers` | reset values, access errors, byte strobes, line status and the interrupt |
| `trigger_phase` | one-cycle triggers in phase 0 and phase 1, a pulse split in two within one period, and levels held over two and five cycles each start exactly one line |
| `commit_between_lines` | a commit while a line runs and the next table is good gives table 0 of the new frame to the next trigger, and a line triggered before a commit keeps its frame |
| `trigger_during_crc` | two triggers in consecutive periods around the CRC check of the next table give an empty line and a clean line with its own table |
| `cancel_at_trigger` | a 2,338-word table still far from complete at its trigger is cancelled (`TABLE_NOT_READY`), and the next table is requested within two read latencies and arrives in time |
| `long_stall` | a stall across 14 line ends fills and merges the line status queue, and each trigger still gets one end-of-line beat in order |
| `stall_release` | the stream is released a few cycles before a line's first beat while records wait, so that line is `TRUNCATED` with no beat delivered |
| `queue_worst` | `WATCHDOG` = 1 while a 16,384-sample line runs, then triggers in consecutive periods, 34 lines at the shortest non-empty spacing and 30 lines that each carry a retired and an empty line, with the stream stalled: 752 lines each get one end-of-line beat in order, and the line queue peaks between 28 and 30 entries |
| `sw_disable_gain` | 16 channels disabled in `CH_ENABLE` are left out of the gain, then all 64 disabled give zeros and `NOCH` once channels have started |
| `lock_majority` | one channel off phase from before `ENABLE` does not move the lock, and it is excluded from the next line only (`LAST_EXCL`) |
| `fetch_time` | 4,866-word tables from a 512-byte aligned base, packed behind another table and from 0x0FF8 are each fetched in under 2,500 periods while a four-beam line of 2,600 samples runs |
| `regs_reset_access` | reset value and access type of every register, `PSLVERR` on unmapped offsets and read-only writes with nothing changed, every byte lane of every writable register, and accesses started during and in the first cycle after reset |
| `regs_irq_sources` | each interrupt status bit raised by its own event, `irq_o` against `IRQ_STATUS` and `IRQ_ENABLE`, write-one-to-clear, and clears placed from one cycle before to four cycles after a held end-of-line beat (a clear in the cycle of the beat must leave `LINE_DONE` set) |
| `regs_log_counters` | 19 damaged lines give 16 log entries in order, overflow and 3 lost, one pop per read, and the counters match the end-of-line beats until `COUNTER_CLEAR` clears each part |
| `regs_shadow_timing` | a frame written early is used only after `COMMIT` and not by a line already triggered, a coefficient bank written before a swap and committed after it reaches only the next line, and `OUT_SHIFT` and `CH_ENABLE` changed mid-line reach only the next line |
| `case` | a case directory shared with the Python companion |
| `reset_midline` | `rst_ni` asserted while a line's beats flow keeps AXI, stream, `pready_o` and `irq_o` low until the internal reset ends, an ID read held across the release completes in the first cycle after it, and the restarted lines are clean |
| `reset_midburst` | a reset with table bursts outstanding drops them in the memory as well, no read or beat follows until the next commit, and the restarted lines are clean |
| `reset_midstream` | a reset while the sink stalls a full output FIFO leaves no stale beat, and the restarted lines are clean |
| `reset_first_cycle` | a write held across the release completes in the first cycle after reset, a read follows with no wait state, and a trigger and all-valid ADC words in that cycle are ignored (line numbers restart at 0) |

## Shared cases

`+TEST=case +CASE=dir +OUT=file` runs a case directory in the format agreed
with the Python companion, and `+MODEL_ONLY=1` writes the model's beats
without running the block. Output lines are `D <line> <n> <b0> <b1> <b2> <b3>
<tuser>` with decimal values and `E <line> <delivered> <flags>` with the flags
in four hex digits.

A few conventions are not in the case file. Tables are placed from
0x0001_0000, one stride apart (the largest table rounded to 8 bytes when the
case gives no stride). The watchdog is off and triggers are pulsed in phase 0.
Samples before the first row of `adc.hex` are zeros, a few of them are
written after the lock, and rows past the end of the file are zeros as well.
The model treats the lead-in as 16 zero samples when it runs alone.

Case directories written by hand for this testbench are folders in
`dv/tests/cases`, beside the companion's generated files.
