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
     - ``crc_timing`` (last word 3 periods before the swap, then 1 period after it)
     - passes
   * - Tables 0 and 1 are fetched long before the first trigger, and table 1
       overwrites the next-line set that line 0 still needs.
     - critical
     - One table is pending at a time, and the next fetch starts only at the
       swap, at a rejection, at a cancel or at a retirement.
     - ``late_trigger``
     - passes
   * - Triggers in consecutive periods while table k+1 is in its CRC check.
       Line k+1 is empty, yet line k+2 runs with table k+1 and is called
       clean.
     - critical
     - A table belongs to its line (tagged by line number). An empty line
       cancels its fetch, and its end of line goes through the queue in
       trigger order.
     - ``trigger_during_crc``
     - passes
   * - The stream stalls across 24 line ends and a fixed FIFO reserve loses
       an end-of-line beat.
     - major
     - A line status queue with a merge counter behind it. End-of-line beats
       are never dropped and go before later data.
     - ``long_stall``
     - passes
   * - With an F-number 1.5 dynamic aperture no channel has started for the
       first outputs, so every line would be flagged as having no channels.
     - major
     - Output zero without a flag while no channel is active. The flag is
       raised only when channels are active and none is included.
     - ``dynamic_aperture``, ``sw_disable_gain`` (all 64 channels disabled)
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
     - ``cancel_at_trigger``
     - passes, but the stream of largest tables at a 2,600-period trigger period is not run yet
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
     - ``adc_faults``
     - mid-line misalignment passes, a clip longer than the stuck run is not tested at the top level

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

Found in verification
---------------------

.. list-table::
   :header-rows: 1
   :widths: 34 8 30 18 10

   * - Failing case
     - Severity
     - Fix
     - Covered by
     - Status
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
       lines)
     - passes

Formal proofs
-------------

``make formal`` runs every proof in ``dv/formal`` with SymbiYosys. A proof
reads the RTL without its concurrent assertions, which run in Verilator, and
checks immediate assertions in a small harness beside it. Each one is an
unbounded proof by induction, so its depth is only the induction length.

.. list-table::
   :header-rows: 1
   :widths: 16 24 40 20

   * - Proof
     - Unit and size
     - Property and assumptions
     - Result
   * - ``stream_fifo``
     - ``nbf_fifo``, 4 bits by 4 words
     - Every pushed word leaves once and in order, and the count equals the
       words in flight. Users never push when full or pop when empty.
     - passes (induction, depth 3)
   * - ``stream_records``
     - ``nbf_stream_out`` at product size
     - Every line of every record enters the output FIFO as exactly one
       end-of-line beat, in line order, for any ``TREADY``. Records arrive in
       line order, and fewer than 2^23 lines wait in the merge counter.
     - passes (induction, depth 3)
   * - ``line_records``
     - ``nbf_line_ctrl`` at product size with 16 channels
     - Every trigger and retirement is covered by exactly one record, in line
       order, for any inputs, with the outputs of line timing and the window
       unit left free. The queue holds at most 30 entries.
     - passes (induction, depth 1), but takes about 12 minutes of solver time

The queue bound of 30 is not proved formally. It follows from the line
timing (see the line queue in the design notes), and ``queue_worst`` reaches
it. The RTL asserts it in every simulation (``QueueWithinBound``). The time
from a trigger to its end-of-line beat is checked in simulation by the
scoreboard, which allows ``w0 + L' + LAG + 64`` periods plus the stalled
cycles. The datapath that carries the tokens from line control to the stream
output is not part of any proof.
