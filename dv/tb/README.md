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
| `nbf_trig_driver` | pulses `trig_i` in either cycle of a planned sample period, with a skip level per trigger on `trig_skip_i` (none, with the pulse, or only in the other cycle of the trigger's period) and `trig_skip_i` pulses of their own |
| `nbf_apb_driver` | APB4 reads and writes with byte strobes, checks `pslverr` |
| `nbf_axi_mem` | sparse 64-bit memory, in-order bursts with a read latency (64 cycles by default), SLVERR or DECERR on chosen words, hold-back of a chosen word to a plan index or an exact cycle, burst checks |
| `nbf_axis_sink` | stream sink that is always ready, randomly ready or stalls, and writes beats to a file |
| `nbf_model` | table encoder and parser with CRC-32, ingest events, line sequencing, stair-step delays, interpolation, apodization, gain and saturation, and `TX_SKIPPED` on the lines of marked triggers (left open on an unmarked line in a row of empty lines that holds a marked one, whose flags the line queue shares) |
| `nbf_scoreboard` | bit-exact data beats of clean lines, flags of every line, line order and the end-of-line bound, and either of two expectations of a line whose outcome the specification leaves open |
| `nbf_tau_monitor` | lane delays of `u_delay_gen.lane_tau_o` against the model during every compute period |

A hold in `nbf_axi_mem` applies to every read of its address. A fetch issues
up to four 64-beat bursts before its header arrives, which read up to 2 KB past
the table's base, so a table whose word is held must be placed at least 2 KB
after the table fetched before it. Otherwise that earlier fetch reads the held
word first, the in-order memory stalls on it, and the table's own word arrives
late.

The interfaces in `nbf_tb_if.sv` carry the AXI, stream and APB protocol
assertions. The delay monitor cannot see where the block's own sample periods
start, so it accepts any fixed offset from 0 to 7 cycles that matches the
whole test.

Sample periods are counted from the start of the plan (index 0). Before the
plan starts the ADC driver sends zeros with valid, which lets the block lock.
In `lock_needs_enable` it holds every valid low until the plan starts instead.
A line triggered at index `w0` is computed at `w0 + n + 504`, so every
expectation is written in plan indices.

## Skip qualifier in a plan

`plan_trigger(index, phase, skip)` takes the skip level of the trigger:
`SkipNone`, `SkipWith` (high in the cycles of the pulse) or `SkipOther` (high
only in the other cycle of the trigger's sample period). A counted trigger
with a skip level gives a line that ends with `TX_SKIPPED`, an ignored one
gives nothing. `plan_skip_pulse(index, phase)` puts a one-cycle `trig_skip_i`
pulse in a period without a trigger, which must change nothing. The model
treats `TX_SKIPPED` as a flag that leaves the data exact.

## ENABLE in a plan

`plan_disable` and `plan_enable` place `CTRL.ENABLE` writes at plan indices,
and the test writes them in that exact cycle. A clear planned at `d` lands in
period `d + 1`, so a trigger up to `d - 1` is counted and one from `d + 2` on
is ignored. After a set at `e` the ingest locks again at `e + 11` (write index
0), so a trigger up to `e + 8` is surely ignored. `plan_trigger` returns no
line for an ignored trigger, and the plan fails where a trigger or a
retirement would fall in the uncertain periods between. The frame outlasts a clear, so after a set without
a commit the line numbers and the table index carry on.

The watchdog count starts from zero at the new lock.
`plan_retire_due` places the next retirement where the watchdog rule puts it:
`WATCHDOG` periods after the last counted trigger, retirement or new lock, and
never sooner than `GAP` after a trigger. A trigger before the clear holds back
nothing after the new lock. The plan follows `WATCHDOG` through its planned
writes. A count that starts at a commit is not predicted, because the plan
does not fix the cycle in which a commit lands, so those tests still place
their retirements with `plan_retire`. For retirements planned after a set and
before any trigger, the test reads `CURRENT` from the new lock on. Its first
step must come 2 x `WATCHDOG` cycles after the first `STATUS` read with
`LOCKED`, and each further step as long after the one before, within 6 cycles
(one read for each value and a period either way for the lock's sample phase).

After each clear the test reads `STATUS` until `LOCKED` drops, logs each
change of it, and checks that the ingest stayed locked until the last
end-of-line beat of the lines triggered or retired before the clear had left
the block, and that `BUSY` stayed high while a line computed. The unlock must come within 64 periods of the later of
the clear and that last beat (a clear with a table fetch running allows the
fetch time as well), and no table burst may be outstanding at it. A test can
also require `BUSY` to drop within 64 periods of that beat while a fetch still
holds the lock (`enable_resume` does). Then `STATUS` (`FRAME_ACTIVE` unchanged, `BUSY` and `FETCH_BUSY` low), `CURRENT`, `CNT_LINES`, `LAST_STATUS`,
`LAST_INFO` and the interrupt bits of the beats since the clear must match, no
stream beat, interrupt or line number may follow while `ENABLE` stays clear,
and after the next set `LOCKED` must read 0 once and then 1 within 24 periods,
with `FRAME_ACTIVE` unchanged.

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
| `+PLANT` | in `enable_resume`, expects line 2 on table 0, retirements 25 periods after the lock for a count kept over the clear and 14 periods for a hold by the trigger before it, and an unlock before the fetch ends, so the test must fail on each |
| `+ADC_PARITY=p` | in `lock_needs_enable`, puts the ADC valids in the parity of the `ENABLE` write's access phase (0, the default) or in the other (1) |

## Tests

Each line of `dv/tests/top_tests.txt` names a test, its seed and any
plusargs. `cfg=reduced` selects the 16-channel, 2-beam build, which is used
where the test does not need the full array.

| Test | What it checks |
| --- | --- |
| `clean_b1`, `clean_b2`, `clean_b4` | two clean lines of random tables in 1, 2 and 4 beam modes |
| `aperture` | apertures of 16, 32 and 64 channels at first channels 0, 1, 15, 20, 31, 37 and 48 |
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
| `length_zero` | a frame committed with `FRAME_LENGTH` = 0 runs its lines with one output each, so four lines give four data beats and four end-of-line beats (before the commit clamped the length, no line ever ended) |
| `sw_disable_gain` | 16 channels disabled in `CH_ENABLE` are left out of the gain, then all 64 disabled give zeros and `NOCH` once channels have started |
| `lock_majority` | one channel off phase from before `ENABLE` does not move the lock, and it is excluded from the next line only (`LAST_EXCL`) |
| `fetch_time` | 4,866-word tables from a 512-byte aligned base, packed behind another table and from 0x0FF8 are each fetched in under 2,500 periods while a four-beam line of 2,600 samples runs |
| `regs_reset_access` | reset value and access type of every register, `PSLVERR` on unmapped offsets and read-only writes with nothing changed, every byte lane of every writable register, and accesses started during and in the first cycle after reset |
| `regs_irq_sources` | each interrupt status bit raised by its own event, `irq_o` against `IRQ_STATUS` and `IRQ_ENABLE`, write-one-to-clear, and clears placed from one cycle before to four cycles after a held end-of-line beat (a clear in the cycle of the beat must leave `LINE_DONE` set) |
| `regs_log_counters` | 19 damaged lines give 16 log entries in order, overflow and 3 lost, one pop per read, and the counters match the end-of-line beats until `COUNTER_CLEAR` clears each part |
| `regs_shadow_timing` | a frame written early is used only after `COMMIT` and not by a line already triggered, a coefficient bank written before a swap and committed after it reaches only the next line, and `OUT_SHIFT` and `CH_ENABLE` changed mid-line reach only the next line |
| `frame_lines_zero` | `FRAME_LINES` at 0 counts as one line, so four lines all take table 0 while a second table lies one stride on |
| `case` | a case directory shared with the Python companion |
| `reset_midline` | `rst_ni` asserted while a line's beats flow keeps AXI, stream, `pready_o` and `irq_o` low from the third cycle after its fall until the internal reset ends, an ID read held across the release completes in the first cycle after it, and the restarted lines are clean |
| `reset_midburst` | a reset with table bursts outstanding drops them in the memory as well, no read or beat follows until the next commit, and the restarted lines are clean |
| `reset_midstream` | a reset while the sink stalls a full output FIFO leaves no stale beat, and the restarted lines are clean |
| `reset_first_cycle` | a write held across the release completes in the first cycle after reset, a read follows with no wait state, and a trigger and all-valid ADC words in that cycle are ignored (line numbers restart at 0) |
| `fault_campaign` | random frames with one table word in 1,000 corrupted, saturating bursts on up to 8 channels and early triggers (see below) |
| `table_stream_2600` | largest tables (4,866 words) at a trigger period of 2,600 with one early trigger 1,500 periods after its predecessor: only the cut line (`ABORTED`) and the early line (`TABLE_NOT_READY`) are hit, and the later tables arrive in time |
| `midline_misaligned` | a channel off phase at `w0 + 200` of one line flags both lines whose windows hold it and is excluded from the line that swaps next only, and a valid dropped while a line computes is excluded from the next line, which stays clean |
| `skin_clip` | 150-sample clips at +8191, -8192 and with the over-range bit, with `STUCK_RUN` at 100, give `CHANNEL_SAT` and no exclusion, and a real stuck channel is excluded with gain correction from the lines after it (checked bit-exact on the clean ones) |
| `long_stall_48k` | a stall of 48,000 sample periods across the ends of 24 lines of 2,000 samples: eight records wait in the queue, 16 are merged with the OR of their flags, and each trigger gets one end-of-line beat |
| `sat_bursts` | saturating bursts on four channels inside and four outside a 32-channel aperture flag only the lines whose aperture holds them, exclude nothing and leave the data bit-exact |
| `window_edges` | channel events on the first and last index of a window, one index outside it, at the swap of an invalid line and on either side of a swap, each flagging and excluding exactly the lines the rules give (clean lines with an exclusion checked bit-exact) |
| `stall_merge_mix` | a stall across 15 line ends whose merged records hold truncated lines, a table that fails its CRC and an empty line, so each merged end-of-line beat carries the OR of all their flags and reports 0 beats |
| `abort_phases` | early triggers cut a line in its lag before and after the swap, mid-output, in its last 16 trigger periods, during the next table's fetch and during its CRC check, each at `w1 - w0 - 16` with `ABORTED` and exact data. A line emptied during its fetch issues no further bursts, drops an error response that arrives after the cancel, and never swaps, so a channel fault before its swap is charged to the next line. A cut to one output leaves the next table 17 periods, so that line is `TABLE_NOT_READY`, and a cut to none gives an empty line |
| `crc_crowded` | triggers in consecutive periods while table k+1 is in its CRC check cut line k, empty line k+1, and line k+2, whose table cannot arrive in `LAG - GAP` periods, is `TABLE_NOT_READY` and its fetch stops at the swap |
| `crc_edge` | the last table word arrives 3 periods before the swap (clean) or 2, 1 and 0 periods before and 1 after it (`TABLE_NOT_READY`), and a word held past the swap leaves bursts outstanding; every following line is clean |
| `late_first_trigger` | three distinct tables, the first trigger 6,000 periods after the commit, table 1 not requested before line 0's swap |
| `table_crc_words` | one flipped bit in the header, a parameter, a boundary, a stored code, an unused code word and the CRC word each give `TABLE_CRC`, and every following line is clean |
| `table_axi_bursts` | SLVERR and DECERR on the first, last and middle beats of the first, middle and last bursts give `TABLE_AXI`, error responses planted past the last word are never read, because no fetch requests them, and a table starting two words below a 512-byte boundary is checked too |
| `axi_large` | DECERR on the CRC word in the last burst and SLVERR in a middle burst of 2,338-word tables, each fetched while the previous line runs, with clean lines after them |
| `table_fields` | every header and field check at its limit (513 segments, word count off by one, beam count, half flag, first channel, width, tag, initial delay 7,696, units 0, 5 and 7, boundary 0, equal and decreasing, code 3), an error response on the beat of a field error or a CRC mismatch giving both flags, and the accepted limits (initial delays 0 and 7,695, code 3 in unused fields, boundary 16,383, start sample 16,383) |
| `fifo_backpressure` | a 28-period stall is absorbed, a 40-period stall truncates with exactly 32 beats delivered after it began, and a line whose samples are written during a long stall is clean |
| `clamp_sat` | delays stepping exactly to 0 and 7,695 are clean, one step past either end gives `DELAY_CLAMPED`, and a coefficient gain near 4 saturates the interpolator without saturating the beam (`OUTPUT_SAT`), all with exact data |
| `all_excluded` | all 64 channels excluded by misalignment and stuck runs give zeros with `NOCH` after the start samples, 20 excluded channels give a clean line with gain correction, and a 150-sample full-scale clip is not taken for a stuck channel |
| `watchdog_midline` | four lines retired by the watchdog while a 900-sample line runs take their end-of-line beats after it and leave it uncut, a large table whose line is retired mid-fetch issues no further bursts, and the next triggered line gets its own table |
| `abort_edges` | cuts in the period of the running line's swap, in its first output period and the one before, one period after its swap, and triggers exactly `L + 16` and `L + 15` periods apart, then a table that fails its CRC in the period its line is emptied (only `ABORTED` and `EMPTY`) |
| `rejected_prefetch` | a table rejected on its header long before its line is triggered starts the next table's fetch at once, so a following line with a 1,834-word table is clean |
| `rejected_chain` | tables 1 to 4 rejected on their headers, each fetch starting at once after the one before, fill the four descriptors of untriggered lines, so table 5 is requested only at line 1's trigger and its line is clean |
| `rejected_held` | two watchdog retirements while rejected tables wait ahead of a running fetch, which keeps going for the next triggered line, and both retired lines keep `TABLE_AXI`, then a commit while two rejected tables and a third fetch are held, after which the first line of the new frame is clean |
| `retired_runs` | three lines retired behind a long line with a rejected, a good and a rejected table all end with `MISSING_TRIGGER` alone, and two lines retired behind the next line with rejected tables both keep `TABLE_AXI` |
| `empty_rejected` | a line whose table was rejected before its trigger, and one whose table fails its CRC three periods after its trigger, are both emptied and carry only `ABORTED` and `EMPTY` |
| `random_errors` | 60 lines with random cuts, empty lines and lines left too little fetch time, and 40 percent of the tables damaged by a flipped bit, an error response (some past the last word) or a bad unit, with random backpressure |
| `soak` | random frames, table faults and error responses, read latency changes, early, late and missing triggers, stops and commits with new modes, masks and coefficients, channel events, stream stalls and register traffic in one run (see below) |
| `reset_all_ports` | a reset during a line, with its beats held by the sink and table bursts outstanding, then an APB write completing, `rready` high and a ready sink in the first cycle after it, with the trigger and ADC words of that cycle ignored |
| `enable_midline` | `ENABLE` cleared while line 1 computes, with its last beats and end-of-line beat held in the output FIFO by a stall of 400 periods: line 1 runs whole, three triggers after the clear and one during the new lock are ignored, the ingest stays locked until the held beats have left, and the two lines after `ENABLE` and a commit are clean (run at both sizes) |
| `enable_at_trigger` | a trigger that cuts line 0 one period before the clear is counted and one 3 periods after it is ignored, so line 1 runs whole on a table requested after the clear, then a clear between lines unlocks with nothing in flight, and the lines after each new lock and commit are clean |
| `enable_fetch` | a clear while line 1's 1,204-word table is still arriving (the line stays clean), and a clear while the table of an untriggered line is fetched after a commit, after which a commit gives table 0 of that frame to the next line |
| `enable_watchdog` | `WATCHDOG` at 50 with no triggers: a clear while line 0 computes with 11 retirements behind it, and a clear while only retirements run. No line is retired after either clear, the ingest unlocks, and with the watchdog off and a commit the next lines are clean |
| `skip_normal` | triggers with `trig_skip_i` high with the pulse in phase 0 and in phase 1, only in the other cycle of the period, and along a five-cycle level each give a line with `TX_SKIPPED` alone and bit-exact data, while qualifier levels in the cycles next to a trigger's period, alone between lines and in the period after a two-cycle pulse give clean lines. `CNT_TX_SKIPPED`, `CNT_DAMAGED`, the other counters, `LAST_STATUS`, the error log entries (flag 13 in bit 29) and `LINE_DAMAGED` with `irq_o` are checked after the run |
| `skip_cut` | a marked trigger that cuts a line mid-output leaves it `ABORTED` alone; a marked line emptied behind a queued line and an unmarked line emptied after it share `TX_SKIPPED` in that line's empty run; a marked trigger that cuts a line before its swap, one that empties an unmarked line with nothing queued before it, and a marked line emptied with nothing before it, all with exact data and statistics |
| `skip_ignored` | marked triggers before the first commit, while `ENABLE` is clear, while the lock settles and after a `STOP` give no line, and the line numbers, table indices and counters carry on as if they had not come |
| `skip_watchdog` | `WATCHDOG` retires lines behind marked lines, and the retired lines carry `MISSING_TRIGGER` alone; a marked trigger after them cuts the marked line before, and a marked line emptied behind a retired run goes out as the second record of the split entry with `TX_SKIPPED` |
| `skip_stream` | 50 lines with the qualifier on random triggers, random cuts and empty lines, random backpressure and a stall across about ten line ends that merges records in the line status queue |
| `trigger_edges` | triggers on both sides of each edge of their permission, each judged in the cycle of its rise: a clear, a STOP and a commit take effect in phase 1 of the period after the one they are planned in, and after a set every trigger up to write index 0 (11 periods on) is ignored while index 1 counts. Covered are the periods of a clear, a STOP and a commit and the one after, the lock window, write index 0 and 1 in either phase, a trigger in every period from a set on, and levels held over one and two periods, across a clear, a STOP, a commit, the lock and write index 0, which count once at their rise or not at all. Half the cases carry `trig_skip_i`. The line of write index 1 reads write index 0 through a cubic bank. The test watches the pins to make sure each CTRL write and each rise came in the planned cycle, checks that `STATUS.LOCKED` reads 0 up to the cycle before write index 0 and 1 from the cycle after it, with reads timed to both neighbours, and checks line numbers, flags, data, counters, `LAST_STATUS`, the error log and `CURRENT` (run at both sizes) |
| `trigger_wrap` | 65,536 periods after a lock the write index wraps to 0, where a trigger must count like any other: a trigger in every period from write index 65,533 to 2 after the wrap gives five empty lines and a marked line that is bit-exact across the wrap, beside a line whose taps precede the wrap and whose outputs follow it (run at both sizes) |
| `enable_resume` | `ENABLE` set again four times without a commit in a frame of 16 tables. A clear while line 1 computes, then lines 2 and 3 on tables 2 and 3, bit-exact. `WATCHDOG` at 100 retires lines 4 to 6 and the clear comes 75 periods into the next count, so lines 7 and 8 must be retired 100 and 200 periods after the new lock. `WATCHDOG` at 8 is written while `ENABLE` is clear after line 10, whose trigger came one period before the clear, so line 11 must be retired 8 periods after the lock. At the last clear the 1,204-word table of the untriggered line 13 is still arriving: the ingest must stay locked until its last word and `BUSY` must be low meanwhile, and line 13 is bit-exact on it after the next set. |
| `crc_pair_7`, `crc_pair_6` | one line on a two-segment table at a read latency of 4, whose last code word and CRC word are accepted in consecutive cycles, the CRC word 7 or 6 cycles before the first cycle of the swap period: the line must be clean and bit-exact |
| `crc_pair_5` | the same 5 cycles before, where the outcome is not specified: the line must be either clean and bit-exact or `TABLE_NOT_READY` without data |
| `crc_pair_4` | the same 4 cycles before: `TABLE_NOT_READY` |
| `crc_alone_6` | the CRC word alone 6 cycles before, long after the rest of the table: clean. Each `crc_` test checks that the held words were accepted in exactly the planned cycles |
| `fetch_under_triggers` | four-beam lines of 120 samples at first channel 16 and width 32, on 186-word tables at a read latency of 4: line A at `w0`, line B at `w0 + 160`, one-cycle triggers in phase 1 of every period from `w0 + 360` to `w0 + 599` across A's swap, each emptying the line before, and one at `w0 + 740`. B's table must be requested within 16 cycles of the start of A's swap period, and B must be bit-exact |
| `fetch_under_triggers_2` | the same with the triggers two periods apart |
| `fetch_under_retirements` | the same with `WATCHDOG` at 1 instead of the run of triggers, which retires a line in every period from `GAP` after B's trigger to the last trigger |
| `lock_needs_enable` | a commit with `ENABLE` clear starts the fetch of table 0 while the ADC valids are low. The ADC starts 300 cycles after the commit with every channel in one parity, and `ENABLE` is set 12 cycles later with its access phase in cycle A. `STATUS.LOCKED` must read 0 in every cycle up to A+18 and 1 from A+22, and two four-beam lines on tables of 978 words, triggered 8 and 1,208 periods after the lock, must be bit-exact with no flag. It runs with the valids in the parity of A and in the other |
| `current_after_stop` | table 0 arrives and waits with `CURRENT` at fetch state 2, then a `STOP` discards it, so 300 cycles later `CURRENT` must read line 0 and fetch state 0 with `STATUS` idle. Two lines of a new frame follow bit-exact |
| `current_after_empty` | a line waits with its table good, and triggers in the next 30 periods make it and every line after it empty but the last. No `CURRENT` read from the second period after the first of them to 10 periods after the last may give fetch state 2, and the last line and one after it are bit-exact |
| `current_after_retire` | table 1 fails its CRC, so table 2 arrives ahead and waits for its untriggered line. `WATCHDOG` at 1 retires that line 16 periods after line 1's trigger and 39 more until a trigger. No `CURRENT` read from the second period after the first retirement to 10 periods after the trigger may give fetch state 2, and the two lines after the retirements are bit-exact |
| `swaps_far_apart`, `swaps_after_retirements` | one line, then 32,800 lines in consecutive periods, made empty by the next trigger or retired by `WATCHDOG` at 1 until a trigger, so the two lines that swap are more than 32,767 line numbers apart. Every end-of-line beat is checked, and the first and last lines are bit-exact with the assertions of line control on |

## Fault campaign

`make faults` runs `dv/run_faults.sh` on the list `dv/tests/fault_campaign.txt`
(six reduced runs of 200 lines and one full-size run of 40 lines). Each run
draws two to four frames with one table per line, flips one bit in about one
table word in 1,000, puts full-scale and over-range bursts on up to 8
channels, and places early triggers of three kinds: a trigger within 16
periods that empties the line before, one that cuts the line before while the
next table is still in time, and one so soon after the line before that the
next table cannot arrive (`TABLE_NOT_READY`). Because the model does not time
the fetch, every trigger is placed so that the outcome is certain, with a
bound that allows for the four discarded bursts of a cancelled fetch.

Valid lines whose only flags are `ABORTED`, `CHANNEL_SAT` or `OUTPUT_SAT` are
compared beat by beat as well, because a cut line keeps its first outputs and
saturated samples are written unchanged. Each run prints a
`CAMPAIGN` line with the counts and a `FLAGS` line with the damaged lines per
flag, and the script sums them:

| Count | Meaning |
| --- | --- |
| `lines` | triggers, each of which must give one end-of-line beat |
| `damaged` | lines the model flags |
| `flagged` | damaged lines whose end-of-line beat carried exactly the expected flags |
| `clean` | lines the model leaves unflagged |
| `exact` | clean lines with every beat, `tuser` and end-of-line word equal to the model |
| `beats` | data beats compared |
| `mismatches` | every data, `tuser`, count or flag difference |
| `hangs`, `late`, `lost` | cycle watchdog trips, an end of line past its bound, lines without an end of line |

The script fails on any mismatch, hang, late or lost line, when `flagged` is
below `damaged` or `exact` below `clean`, when a count is missing or cannot be
read, and when no line of the whole campaign reached one of `TABLE_CRC`,
`TABLE_FORMAT`, `TABLE_NOT_READY`, `ABORTED`, `EMPTY` or `CHANNEL_SAT`. The
run with `+PLANT` changes one expected beat and one expected flag and must
fail with exactly two mismatches, which shows that the scoreboard compares.
`+LINES=n` sets the number of lines of a run, and `+CORRUPT_RATE=n` corrupts
one table word in n instead of one in 1,000.

## Soak

`soak` mixes the control events that the other tests apply one at a time, over
150 lines (reduced) or 40 lines (full) triggered and as many retired as the
watchdog gives. Each seed draws three to five frames of two to six tables,
which wrap. A quarter of the frames have tables of up to 2,400 words, the rest
up to 560. About one table in five is damaged by a flipped bit, a flipped CRC
word, a bad unit or initial delay, or an error response (some past the last
word). The read latency is drawn from a range and changed up to four times,
and `WATCHDOG` is 0, 40 to 300 or 300 to 3,000 periods. Triggers come in five
kinds: normal, one that empties the line before, one that cuts it, one too
early for its own table (`TABLE_NOT_READY`) and one after a long gap in which
the watchdog retires lines. Commits between frames change the mode, and often
`CH_ENABLE`, `OUT_SHIFT` and the coefficient bank. Some frames end with a
`STOP` followed by triggers that must be ignored. The ADC carries saturating
bursts, dead channels beside saturating ones on the same lines and a few
misaligned valids. The sink stalls or drops to 10 to 50 percent ready in one to
five windows on top of its base mode, and a background process reads status,
interrupt, log and counter registers and writes `IRQ_STATUS` and `IRQ_ENABLE`
throughout. `ENABLE` is never cleared.

As in the fault campaign, every trigger is placed so that its table is
certainly in time or certainly late, with the slowest latency of the run in
the bound. No trigger, stop or commit comes within 6 periods of a retirement,
and a commit is allowed 24 periods to land, so the order of lines is certain.

The model does not time the stream, so two rules are relaxed for the lines
that a stream window or a burst of end-of-line beats can reach. Such a valid
line may be `TRUNCATED`, in which case it must have delivered fewer beats than
its length and those beats must match the model. Such lines may also be
merged. A run of merged lines reports 0 beats and one set of flags, which must
hold every flag of each line of the run and none that no line of the run can
have.

The model expects the table flags of a retired line only when the test marks
its table as rejected before the retirement. Otherwise those flags are left
open, because the model does not time the fetch. The soak test marks a
retirement when its table is damaged and the slowest fetch, counted from the
latest start of that table's fetch, ends at least 6 periods before it.
Consecutive retired lines can share one set of table flags in the line queue,
so the model checks their table flags exactly only when all of them are known
and agree.

After the run, every counter must equal its count of the end-of-line beats
seen, `LAST_STATUS` and `LAST_INFO` must describe the last one, every error log
entry popped during the run must match a damaged line in increasing line
order, a clear of every interrupt bit must leave `IRQ_STATUS` at 0 and
`STATUS.BUSY` must be low. During the run `CNT_LINES` must lie between the
end-of-line beats seen before and after each read. Each run prints a `SOAK`
line with its counts and a `FLAGS` line with the damaged lines per flag.
`+LINES=n` sets the number of triggered lines, `+DAMAGE=p` damages p percent
of the tables instead of 20, `+WINDOWS=n` allows up to n stream windows instead
of 5, `+SKIPS=p` marks p percent of the triggers, counted and ignored, with
`trig_skip_i` (0 by default, drawn from a source of their own so that a seed
without it plans what it always did), and `+PLANT` plants the two wrong
expectations of the fault campaign (the run must then fail).

`WATCHDOG` is raised, when needed, above the slowest fetch of the run less the
lag, so that every line can be triggered in time between two retirements.

A few seeds run in `dv/tests/top_tests.txt`. Before a release, the 50 seeds of
`dv/tests/soak_seeds.txt` are run with
`dv/run_top.sh build/top dv/tests/soak_seeds.txt`.

## Cover points

`nbf_cover` watches the ports and the model's plan and raises one cover
property per point of the test plan. Verilator writes the hits to the coverage
data file, which `make coverage` reads (see below). Settings and delay shapes
count only on a clean line, that is a line the plan calls valid that ended
with no flag and delivered every beat, so a hit means the case ran and was
checked bit-exact. Plan indices are the sample periods of the ADC driver.

| Cover points | Hit when |
| --- | --- |
| `C_Beams1`, `C_Beams2`, `C_Beams4` | a clean line in 1, 2 or 4 beam mode |
| `C_FullTable`, `C_HalfTable`, `C_HalfBeams1`, `C_HalfMirrorBeams` | a clean line with a full table, a half table, a half table of one beam, a half table of 2 or 4 beams |
| `C_Width16First0`, `C_Width16FirstLow`, `C_Width16FirstHigh` | a clean line with a 16-channel aperture at first channel 0, 1 to 31, 32 or above |
| `C_WidthBetweenFirst0`, `C_WidthBetweenFirstOther`, `C_Width64` | a clean line with an aperture of 17 to 63 channels at first channel 0 or above 0, and of 64 channels |
| `C_Length1`, `C_LengthShort`, `C_LengthLong`, `C_LengthMax` | a clean line of 1, 2 to 64, 1,024 to 16,383 and 16,384 samples |
| `C_Flag...` (14 points) | an end-of-line beat with that line flag |
| `C_BeatSat`, `C_BeatNoch` | a data beat with `SAT` or `NOCH` in `tuser` |
| `C_Irq...` (7 points), `C_IrqPin` | an APB read of `IRQ_STATUS` that returns that bit set, and `irq_o` high |
| `C_ConsecutiveBoundaries` | a clean line with boundaries on outputs n and n+1 of one beam, both inside the line and both with a nonzero code |
| `C_CoarseStepAtPhaseWrap` | a clean line in which a lane delay changes its coarse part and wraps its phase on the same output |
| `C_SteeredOuterGrow` | a clean line whose aperture ends start from different delays and both grow along the line |
| `C_AllChannelsExcluded` | a 64-channel line with every channel disabled or excluded that ends with `NO_CHANNELS` |
| `C_TriggerDuringCrc` | an empty line whose table's CRC word arrived within two periods of its trigger, followed one period later by a clean line |
| `C_CrcBeforeSwapClean`, `C_CrcAfterSwapNotReady` | a line's CRC word arrives in the 8 periods before its swap and the line is clean, or after its swap and before its first output and the line is `TABLE_NOT_READY` |
| `C_LateFirstTrigger` | the first line after a commit comes 4,000 or more periods after it and is clean |
| `C_StatusQueueMerge` | 9 or more end-of-line beats on consecutive cycles right after a stall of 64 cycles or more, which the 8-entry status queue can only give through its merge counter |
| `C_NoChannelStarted` | a clean line in which no channel has started at output 0 |
| `C_LargestTableUnaligned` | a clean line whose table of 4,866 words or more starts off a 512-byte boundary |
| `C_CancelledFetch`, `C_CancelNextTableKept` | a `TABLE_NOT_READY` line whose CRC word never arrived by its trigger is followed by a clean line, and that line's table was requested before the cancelled line's swap |
| `C_OutputSatNoWrap` | a `SAT` data beat with a beam at 0x7FFF or 0x8000 |
| `C_MidLineMisalign` | a `CHANNEL_FAULT` line with a planned valid fault on an aperture channel after its swap |
| `C_LongClip` | a `CHANNEL_SAT` line without `CHANNEL_FAULT` in which an aperture channel clipped for longer than `STUCK_RUN` |
| `C_CommitBetweenLines` | a commit while a valid line runs, and the next line is clean with the table at the new `FRAME_BASE`, requested after the commit |
| `C_TriggerPhase1` | a clean line triggered in phase 1 of its period |
| `C_TruncatedNoBeat` | a valid line ends `TRUNCATED` with no beat delivered |
| `C_SwDisabledGain` | a clean line with aperture channels disabled in `CH_ENABLE` |
| `C_LockMajority` | a clean line that excludes a channel which was off phase when the block locked |
| `C_TxSkippedCut` | a line with `TX_SKIPPED` whose trigger cut or emptied the line before, which ended `ABORTED` without `TX_SKIPPED` |
| `C_TxSkippedExact` | a valid line whose only flag is `TX_SKIPPED`, compared bit-exact with every beat delivered |

The design review cases map to these points as follows: `crc_timing` to
`C_CrcBeforeSwapClean` and `C_CrcAfterSwapNotReady`, `late_trigger` to
`C_LateFirstTrigger`, `trigger_during_crc` to `C_TriggerDuringCrc`,
`long_stall` to `C_StatusQueueMerge`, `dynamic_aperture` to
`C_NoChannelStarted` and `C_AllChannelsExcluded`, `half_full` to
`C_HalfMirrorBeams`, `boundary_runs` to `C_ConsecutiveBoundaries`,
`fetch_time` to `C_LargestTableUnaligned`, `cancel_at_trigger` to
`C_CancelledFetch` and `C_CancelNextTableKept`, `coherent_sat` to
`C_OutputSatNoWrap`, `adc_faults` to `C_MidLineMisalign`, `skin_clip` and
`sat_bursts` to `C_LongClip`, `commit_between_lines` to
`C_CommitBetweenLines`, `trigger_phase` to `C_TriggerPhase1`, `skip_cut` to
`C_TxSkippedCut`, `skip_normal` to `C_TxSkippedExact`,
`stall_release` to `C_TruncatedNoBeat`, `sw_disable_gain` to
`C_SwDisabledGain` and `lock_majority` to `C_LockMajority`. The accuracy
case is a property of the table format and is measured by `make accuracy`, not
by a cover point.

## Coverage

`make coverage` builds both sizes with `--coverage-line --coverage-user`, runs
`dv/tests/top_tests.txt` and merges the data files with `verilator_coverage`.
`dv/coverage/check.py` then counts the line and branch points of `rtl/`,
summed over instances, and fails when either is under 90 %, when a cover point
is missed without a waiver, when a data file is missing or when a line of the
data cannot be parsed. Exclusions and cover-point waivers are kept, each with
its reason, in `dv/coverage/exclusions.txt`. The annotated sources are written
to `build/coverage/annotate`.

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
