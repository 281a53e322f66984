Design review
=============

The plan was reviewed before the RTL was written by reviewers who had no part
in it. They worked concrete cases through it and reported only faults they
could show. A second reading of the plan found six more cases. Each finding is
listed here with the fix that went into the specification and the test or run
that covers it. The status column gives the result of the latest run of ``make test``
(or of the named make target).

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 18 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - A table passes its CRC a few periods before its line's first output,
       after the swap has already loaded the old parameters, and the line is
       called valid.
     - critical
     - Parameter words stream into the next-line set as they arrive and the
       set is marked good at the CRC. A line is valid only if its own table
       was good before its swap.
     - ``crc_timing`` (last word 3 periods before the swap, then 1 period after it),
       ``crc_edge`` (2, 1 and 0 periods before the swap, and a word held past it)
     - passes
   * - Tables 0 and 1 are fetched long before the first trigger, and table 1
       overwrites the next-line set that line 0 still needs.
     - critical
     - One table is pending at a time, and the next fetch starts only at the
       swap, at a rejection, at a cancel or at a retirement.
     - ``late_trigger``, ``late_first_trigger`` (three distinct tables, and
       table 1 is not requested before line 0's swap)
     - passes
   * - Triggers in consecutive periods while table k+1 is in its CRC check.
       Line k+1 is empty, yet line k+2 runs with table k+1 and is called
       clean.
     - critical
     - A table belongs to its line (tagged by line number). An empty line
       cancels its fetch, and its end of line goes through the queue in
       trigger order.
     - ``trigger_during_crc``, ``crc_crowded`` (line k+2, whose table cannot
       arrive in time, is ``TABLE_NOT_READY``)
     - passes
   * - The stream stalls across 24 line ends and a fixed FIFO reserve loses
       an end-of-line beat.
     - major
     - A line status queue with a merge counter behind it. End-of-line beats
       are never dropped and go before later data.
     - ``long_stall``, ``long_stall_48k`` (48,000 periods across 24 line
       ends of 2,000 samples)
     - passes
   * - With an F-number 1.5 dynamic aperture no channel has started for the
       first outputs, so every line would be flagged as having no channels.
     - major
     - Output zero without a flag while no channel is active. The flag is
       raised only when channels are active and none is included.
     - ``dynamic_aperture``, ``sw_disable_gain`` (all 64 channels disabled),
       ``all_excluded`` (all 64 channels excluded by their own faults)
     - passes
   * - Four unsteered parallel beams with a per-channel mirror give channels
       0 and 63 of one beam the same delay.
     - major
     - In a half table channel i of beam b takes the values of channel A-1-i
       of beam B-1-b.
     - ``half_full``
     - passes
   * - Boundaries on outputs n and n+1: the entry for n+1 arrives one cycle
       late.
     - major
     - Two segment entries per beam are kept ready and one is refilled per
       sample period.
     - ``boundary_runs`` and the delay generator unit testbench
     - passes
   * - The largest table fetched from base 0x0FF8 with 256-beat bursts idles
       the bus at each 4 KB crossing and takes about 2,750 periods.
     - major
     - Bursts of up to 64 beats aligned to 512 bytes, four outstanding,
       RREADY held high.
     - ``fetch_time`` (2,464 periods from 0x0FF8, aligned and packed)
     - passes
   * - Trigger period 2,600 with the largest tables and one early trigger: the
       cancelled fetch drains before the next one starts, so every later table
       misses.
     - major
     - A fetch that cannot finish is cancelled at its line's trigger and the
       next bursts are issued at once behind the discarded beats.
     - ``cancel_at_trigger``, ``table_stream_2600``
     - passes
   * - A tight bound needs about 1,000 boundaries per beam for the accuracy
       scenario, and widening it to fit 512 could cost accuracy.
     - major
     - The companion runs the scenario's segmentation and PRD before the
       format is frozen. A miss is listed, and the limit and target stand.
     - ``make accuracy``
     - 0 degree lines pass at 0.662 %, the steered lines miss (see README)
   * - A coefficient set with a gain of 1.275 and an inter-sample peak on 64
       coherent channels wraps a tree with six guard bits.
     - major
     - The interpolator saturates one bit above full scale and flags it, and
       the trees carry guard bits for 64 such inputs.
     - ``coherent_sat``
     - passes
   * - A channel goes misaligned mid-line and the fault is charged to the next
       line. A long clip at the skin line is taken for a stuck channel.
     - major
     - An event flags every line whose window contains it, the health mask is
       sampled at the swap, and the stuck run restarts on full-scale and
       over-range samples.
     - ``adc_faults``, ``midline_misaligned``, ``skin_clip``, ``all_excluded``
     - passes

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 18 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - A commit between lines pairs every following echo with the previous
       line's table, and no line is flagged.
     - critical
     - A commit discards the table of a line that has not been triggered, so
       the first line triggered after it gets table 0 of the new frame.
     - ``commit_between_lines``
     - passes
   * - After a fetch is cancelled at its trigger, the line's swap cancels or
       takes the next line's table.
     - critical
     - Fetches are tagged with their line. A swap acts only on its own
       line's table.
     - ``cancel_at_trigger``
     - passes
   * - A one-cycle trigger in the cycle that is not sampled is lost.
     - major
     - A trigger is captured in either cycle of the sample period. Two
       pulses in one period are one trigger.
     - ``trigger_phase``
     - passes
   * - Beats held behind waiting end-of-line records are lost without a flag,
       and the line comes out shifted by one sample.
     - major
     - A due beat that cannot be pushed, whether the FIFO is full or records
       wait, truncates the line and flags it.
     - ``stall_release``
     - passes
   * - Channels disabled by software get no gain correction, and disabling
       all of them is not flagged.
     - major
     - Active means inside the aperture and started. A software disable is an
       exclusion, so it lowers the included count and can raise the
       no-channels flag.
     - ``sw_disable_gain``
     - passes
   * - One off-phase channel sets the sample phase and all healthy channels
       are excluded.
     - major
     - The phase is chosen by a majority of the enabled channels' valids over
       eight sample periods.
     - ``lock_majority``
     - passes

Later findings
--------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 18 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - Short lines with tiny tables, then a line with the largest table. The
       tiny table's fetch issued four 64-beat bursts before its header
       arrived, and the largest table's fetch waited behind the discarded
       beats and took 5,045 cycles in a unit run.
     - major
     - Until the header has passed its checks, the fetch requests only the
       smallest table of the line's settings, and after it only up to
       ``WORDS``, so a good table leaves no beat in flight.
     - ``fetch_after_small``, proofs ``fetch_reader`` and ``fetch_tags``
     - passes
   * - ``WATCHDOG`` set to a few periods while a long line runs, then
       triggers in bursts. Each retirement after a trigger keeps the next
       empty line from joining the entry before it, so retired and empty
       lines take an entry each behind a line whose window is still open.
       The 32-entry line queue overflows, and a trigger loses its end of line
       or a record carries another line's number.
     - critical
     - An entry counts a run of retired lines and then a run of empty lines
       after its own line, and a retirement waits until ``GAP`` periods
       after the last trigger. Only non-empty lines take entries, at most 30.
     - ``queue_worst`` (peak 30 entries, 752 end-of-line beats for 752
       lines), assertions ``QueueWithinBound`` and ``LineRecordInTime`` in
       every test, proofs ``line_queue`` and ``line_queue_small``
     - test passes, proof at product size undecided, proof at small line
       timing (4 entries) passes
   * - Line control had grown to about 726 lines of logic in one module, past
       the size at which a module is split.
     - minor
     - The trigger, frame and watchdog (``nbf_line_trigger``) and the records
       (``nbf_line_records``) are modules of their own, connected by name,
       with no change of behaviour.
     - every top-level test, and the mutant runner finds the line of every
       row
     - passes
   * - ``FRAME_LENGTH`` written as 0. A valid line of length 0 never closed
       its window, so its entry never left the line queue and no later line
       got its end of line.
     - critical
     - A commit clamps the frame length to 1 to 16,384.
     - ``length_zero``
     - passes
   * - ``CTRL.ENABLE`` cleared in an active frame with a short ``WATCHDOG``.
       The watchdog kept retiring lines, so line control stayed busy and the
       ingest never unlocked.
     - major
     - The watchdog stops with ``ENABLE``, like the trigger.
     - ``enable_watchdog``
     - passes
   * - A table rejected on its header long before its line's trigger. Line
       control kept one descriptor for the untriggered line, and the rejected
       table held it until the trigger, so the next table (1,834 words) was
       requested 440 periods late and its line ended ``TABLE_NOT_READY``.
     - major
     - Line control holds up to four descriptors of untriggered lines, oldest
       first. Only the newest can be running or good, and each trigger or
       retirement takes the oldest, so the next fetch starts as soon as a
       table is rejected.
     - ``rejected_prefetch``, ``rejected_chain``, ``rejected_held``,
       ``empty_rejected``
     - passes
   * - ``WATCHDOG`` at 0 (off) for more than 2^24 periods of an active
       frame, then set to 100. The watchdog count had stopped at its top
       value, and the retirement test added one to it in 24 bits, which
       wrapped to 0, so no line was retired until the next trigger.
     - major
     - The count is compared with ``WATCHDOG`` minus one, which cannot wrap
       because a zero ``WATCHDOG`` retires nothing.
     - no kept test, because the case needs about 33 million cycles at the
       top level. A run of the trigger unit alone, not kept, gave no
       retirement in 1,000 periods before the fix and 10 after it
     - passes in that run
   * - The companion transmit beamformer skips an event for an inhibit or a
       late sync and gives no trigger for it. Every later receive line then
       takes a line number one lower than its transmit event, and nothing at
       the receive side shows where the two counts parted.
     - major
     - The transmit side pulses ``trig_i`` for every event slot and marks
       the skipped ones with the new input ``trig_skip_i``, taken exactly
       like ``trig_i``. A marked line is processed as usual and ends with
       ``TX_SKIPPED`` (flag 13), which the end-of-line beat, ``LAST_STATUS``,
       the error log, ``CNT_TX_SKIPPED`` (0x0CC) and ``LINE_DAMAGED`` show.
       The flag belongs to the marked trigger's own line only, an ignored
       trigger gives nothing, a retired line never carries it, and lines
       made empty in one run share it.
     - ``skip_normal``, ``skip_cut``, ``skip_ignored``, ``skip_watchdog``,
       ``skip_stream``, ``soak`` with ``+SKIPS=30``, cover points
       ``C_FlagTxSkipped``, ``C_TxSkippedCut`` and ``C_TxSkippedExact``
     - passes
   * - The front end starts 300 cycles after a commit with ``ENABLE``
       clear, and ``ENABLE`` is set 12 cycles later. The running table fetch
       had already kept the ingest enabled, so it locked on a tie with no
       valids, and every line after it was zero with ``NO_CHANNELS`` when the
       ADC's parity was the other one.
     - critical
     - Only the write that sets ``ENABLE`` starts a phase lock. The work left
       after a clear only keeps a lock that exists, and a write that sets
       ``ENABLE`` while the ingest is still locked keeps that lock.
     - ``lock_needs_enable`` in both parities, assertions
       ``WindowFromEnableWrite`` and ``NoLockWithoutEnable``
     - passes
   * - The last code word and the CRC word of a table arrive back to back,
       the CRC word 7 cycles before the swap period. The good verdict waited
       for the last code entry to leave the buffer pipeline, so the line
       ended ``TABLE_NOT_READY``.
     - major
     - The verdict no longer waits for the buffer writes, which end before
       any swap can activate the buffer.
     - ``crc_pair_7``, ``crc_pair_6``, ``crc_pair_5``, ``crc_pair_4``,
       ``crc_alone_6``, assertions ``GoodWritesEnd`` and
       ``NoActivateWhileWriting``
     - passes
   * - Triggers in every sample period across a line's swap, each emptying
       the line before. Every trigger tick blocked the fetch start and
       invalidated the registered pick, so the next line's fetch started
       only after the last trigger and the line ended ``TABLE_NOT_READY``.
       Retirements in every period did the same.
     - major
     - The pick is worked out for the state after each tick, so no run of
       triggers or retirements holds back a start.
     - ``fetch_under_triggers``, ``fetch_under_triggers_2``,
       ``fetch_under_retirements``, assertion ``StartNotHeldBack``
     - passes
   * - A stop, an emptying trigger or a retirement gives up a good table that
       waits for its swap. Line control dropped it without a cancel, and
       ``CURRENT`` read fetch state 2 until the next fetch started.
     - minor
     - Every give-up of a good table sends the cancel.
     - ``current_after_stop``, ``current_after_empty``,
       ``current_after_retire``, assertion ``GoneGoodCancelled``
     - passes
   * - One line, then 32,800 triggers in consecutive periods. The order
       check of the swaps took the 16-bit difference of two line numbers as
       signed and failed at the next swap, on legal input.
     - minor
     - The order is checked by the distance of the last swapped line behind
       the next line number, which holds for any number of lines between
       two swaps.
     - ``swaps_far_apart``, ``swaps_after_retirements``
     - passes
   * - The processor's ``rst_ni`` falls late in a clock period while the
       receive beamformer streams into it. ``s_axis_tready_o`` fell between
       edges through an asynchronous clear and reached the read pointer and
       the count of the receive output FIFO by different paths, so they
       could disagree, and every later beat was shifted with no flag. The
       same held for every output of the three blocks that a neighbour
       samples.
     - critical
     - The reset is asserted on a clock edge as well as released, through the
       synchronizer and the retiming flop of every unit, and the outputs that
       a neighbour samples are gated by the retiming flop, so they fall on
       the third edge after ``rst_ni`` falls through a timed path. Only the
       pulser outputs of the transmit beamformer still go low at once.
     - ``tx_reset`` in ``make test-pair``, ``flow_reset`` and ``rx_reset`` in
       ``make test-flow-pair``, with ``rst_ni`` falling in mid-period and a
       check that no watched output changes between clock edges
     - passes

Transmit beamformer
-------------------

The transmit plan was reviewed in the same way before its RTL was written, by
a reviewer who had no part in it. Each finding below was fixed in the plan and
then in the Nagoya-BF transmit beamformer interface specification. The tests
named are in ``dv/tests/tx_tests.txt`` and run in ``make test-tx``, and the
pairing test runs both blocks in ``make test-pair``.

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 18 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
   * - T1. Internal mode with an interval of 257 cycles. The receive
       trigger alternates between the two cycles of the ADC sample period, so
       time zero moves by half a sample from event to event, which breaks
       coherent ensembles.
     - high
     - ``sample_i`` and ``CTRL.ALIGN``. With ``ALIGN`` every slot begins on
       the sample grid, and an odd interval is a format error.
     - ``align_grid``, ``align_odd``
     - passes
   * - T2. The receive watchdog was to retire one line per skipped event. A
       10 ms inhibit at 1,000-cycle intervals skips 960 events while the
       receive side retires about 800 lines, so every later line uses a table
       160 lines off, unflagged. Late syncs and commits slip the count too.
     - high
     - Every slot with the receive flag pulses ``rx_trig_o``, fired or
       skipped, with ``rx_skip_o`` for a skipped slot. The receive block
       takes ``trig_skip_i`` and ends such a line with ``TX_SKIPPED``.
       ``SYNC_TIMEOUT`` turns a missing sync into a skipped slot.
     - ``inhibit_idle``, ``external_sync``, the receive tests
       ``skip_normal``, ``skip_cut``, ``skip_ignored``, ``skip_watchdog``,
       ``skip_stream`` and the pairing test
     - passes
   * - T3. Interval 256 and ``ABORT_CLAMP`` 100. An inhibit at fire + 200
       clamps elements past the next fire, so the next event fires into a
       clamping channel. ``ABORT`` followed at once by a commit does the same.
     - high
     - The sequencer fires only into an idle array, and a slot that finds an
       abort clamp is skipped with ``BUSY``. ``ABORT_CLAMP`` is at most 63.
     - ``abort_clamp_busy``
     - passes
   * - T4. A reset of the transmit block alone at beat 10 of a burst. The
       interconnect still owes 12 beats, which arrive after the next commit,
       so each later event could play its predecessor's descriptor.
       ``ABORT`` and clearing ``ENABLE`` did not drain a running fetch.
     - high
     - The header carries the event index, ``rlast`` must come with beat 22,
       the AXI slave is reset with the block, and ``ABORT`` and ``ENABLE``
       cleared drain the running fetch.
     - ``reset_midburst``, ``ctrl_mid_burst``, ``rlast_framing``,
       ``format_rules``
     - passes
   * - T5. External mode. Event 0 fired as soon as its descriptor was ready,
       so the first event after every start was off the master time base.
     - medium
     - Slot 0 begins at the first sync edge after its descriptor is ready.
     - ``external_sync``
     - passes
   * - T6. A stop, commit, abort or inhibit in the cycle of a fire, or a
       descriptor ready in its slot's first cycle, had no stated outcome, and
       a commit discarded the prefetched event without a record.
     - low
     - The specification states each outcome, and a slot that never begins
       has no record.
     - ``ctrl_at_slot``, ``desc_ready_edge``, ``inhibit_mid_event``,
       ``commit_running``
     - passes
   * - T7. Interval 256 with ``FireLatency + T0_OFFSET`` of 300. Trigger k
       would come after fire k + 1 and be lost by a single countdown.
     - low
     - A format error when ``FireLatency + T0_OFFSET`` is at least the
       interval, and the effective ``FALLBACK_INTERVAL`` is above it too.
     - ``format_rules``, ``regs_effective``
     - passes
   * - T8. The AXI slave never answers the fetch of event 0, and the block
       waits with no record or interrupt.
     - low
     - The first slot is taken as ``NOT_READY`` after ``FALLBACK_INTERVAL``,
       and later slots go on while the read is outstanding.
     - ``first_slot_fallback``
     - passes

I/Q and color-flow processor
----------------------------

The plan of the I/Q and color-flow processor was reviewed in the same way
before its RTL was written, by a reviewer who had no part in it. Each finding
has a top-level test that drives its failing case against the reference
model.

.. list-table::
   :header-rows: 1
   :widths: 40 8 30 12 10

   * - Failing case
     - Severity
     - Fix
     - Test
     - Result
   * - F1. Two packets A and B of 4 members, line 3 lost. Line 4 is processed
       as A's last member and A is flagged, but the position then jumps so
       that line 5 is B's second member. No member of B wrote fresh entries,
       so B sums A's members with its own and leaves unflagged. With lines 2
       to 5 lost, A gives no flow line at all and nothing counts it.
     - high
     - Every packet that a gap touches is damaged, the first member a packet
       processes starts its sums afresh, and a packet whose last member is
       never processed gives no flow line and is counted as lost.
     - ``f1_gap_packets``
     - passes
   * - F2. A 128-line frame of 64 I/Q lines and 8 packets of 8, reset of the
       block released at beat 400 of line 70. Taking that partial line as
       position 0 sends flow members out as I/Q lines and averages B-mode
       lines as packets in every later frame, with no flag.
     - high
     - After a reset the block discards input through the first end-of-line
       beat and aligns its frame position from that number and
       ``FRAME_ORIGIN`` with a sequential remainder unit.
     - ``f2_reset_align``
     - passes
   * - F3. D = 2, four beams, a 512-depth window, 3-tap wall filter, member 3
       cut at 100 depths. Counting the missing depths as zero holds member 4
       for about 1,650 cycles, and a short last member needs more output
       credits than a small FIFO can grant, a hang.
     - high
     - A short member updates only the depths it covers, and the flow line
       carries only the depths of the packet's shortest member, flagged
       ``SHORT_MEMBER``. No input beat owes more than 17 output beats.
     - ``f3_short_member``
     - passes
   * - F4. D = 2, four beams, the window reaching the end of the frame's last
       flow member, the next frame's first I/Q line back to back. The I/Q
       branch is about 28 cycles shorter, so I/Q beats overtake the flow
       line's last depths once per frame.
     - medium
     - The I/Q branch is delayed to the estimator branch's latency (36
       cycles), so lines leave in input order.
     - ``f4_order``
     - passes
   * - F5. ``ENABLE`` cleared at beat 300 of an I/Q line, then a commit of
       D = 4 and a new FIR bank a few APB cycles later. The rest of the line
       mixed two filters with no flag, and an open packet gave no flow line.
     - medium
     - The block is idle only once the line in progress has left the output
       FIFO, a commit waits for that, and a packet cut off by a disable is
       counted as lost.
     - ``f5_disable_commit``
     - passes
