Nagoya-BF design
================

This document describes how the block is built: the units, the signals
between them and their timing. What is seen at the ports is specified in the
interface specification, and this page never changes it.

Units
-----

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``nbf_rst_sync``
     - reset release synchronizer (two flops)
   * - ``nbf_ingest``
     - phase lock, alignment check, saturation and stuck detection, channel
       event ages, health mask
   * - ``nbf_sample_mem``
     - one ``nbf_sram_2p`` (256 x 32) per channel, pair writes, the read
       rotation, per-lane lookahead and tap window
   * - ``nbf_table_fetch``
     - AXI burst reader, CRC-32, parser and checks, ping-pong code and
       boundary buffers in ``nbf_sram_1p``, lane parameter writes
   * - ``nbf_delay_gen``
     - per-beam boundary compare, two ready segment entries, lane delay
       accumulators, clamp
   * - ``nbf_interp``
     - per channel two engines, each serving two beams: coefficient select,
       4-tap filter, saturation, apodization, dynamic aperture
   * - ``nbf_sum``
     - two 64-input trees, active and included counts, reciprocal table, gain,
       output shift, rounding and saturation
   * - ``nbf_line_ctrl``
     - line queue, swap decisions, table fetch schedule
   * - ``nbf_line_trigger``
     - frame, table index, triggers, watchdog, line numbers
   * - ``nbf_line_records``
     - end-of-line records of the queue head
   * - ``nbf_line_timing``
     - timing broadcast, tokens, window closes through ``nbf_line_window``
       (channel mask query)
   * - ``nbf_stream_out``
     - line status queue and merge counter, output FIFO, AXI4-Stream
   * - ``nbf_regs``
     - APB4 register file, shadow registers, coefficient banks, interrupts,
       error log and counters

Conventions
-----------

There is one clock. ``phase`` is 0 in the first cycle of a sample period and
1 in the second. We call the phase 1 cycle the tick: registers that change
once per sample period load at the tick, so their new value is seen from the
next phase 0 on. A lane is one channel of one beam, numbered ``l = b * NCH +
c``. Per-lane vectors are flattened with lane ``l`` at ``[l*W +: W]``.

Line timing broadcast
---------------------

``nbf_line_ctrl`` drives ``lt`` (``line_timing_t``), a set of registers that
load at the tick and so hold for a whole sample period.

.. list-table::
   :header-rows: 1

   * - Field
     - Meaning in sample period ``p``
   * - ``swap``
     - ``p = w0 + LAG - GAP`` for a non-empty line, valid or not
   * - ``activate``
     - ``swap`` and the line's own table is good. At this period's tick the
       next-line sets become active, the fetch buffers swap roles and the
       coefficient bank may switch
   * - ``start``
     - the period after ``activate``. Lanes take their start positions
   * - ``compute``
     - output ``n`` of a valid line is computed, ``p = w0 + n + LAG``
   * - ``first``, ``last``
     - ``n = 0``, ``n = L' - 1``
   * - ``n``, ``w0``, ``line_no``
     - of the line being swapped, started or computed (held from the swap
       period to the line's last compute)

``act_cfg`` holds the settings of the last activated line and loads at the
activate tick. The ingest registers the ADC words once before it counts
periods, so line control registers ``trig_i`` once as well, and a trigger
lands in the sample period of the words beside it at the ports. ``health_swap`` is a one-cycle pulse at the tick of every swap
period.

Ingest outputs
--------------

``period`` is the write index of the current sample period and changes at
phase 0. The sample with write index ``p`` leaves the ingest as ``smp_data``
with ``smp_valid`` high for one cycle in phase 0 of period ``p + 1``. For each
channel and event kind (saturated, stuck, misaligned) the ingest keeps the
age of the latest event in samples, saturating at ``2^15 - 1``, with age 0
meaning the latest processed sample. After ``query`` with ``query_age = A``
the masks ``age <= A`` appear in the next cycle. Line control queries in the
sample period after a line's window closes with ``A`` equal to the window
length minus one. ``excluded`` is loaded at ``health_swap`` as software
disable OR stuck OR misaligned since the previous ``health_swap``, and the
sticky stuck and misaligned bits restart then.

Lane parameters
---------------

``nbf_table_fetch`` writes the next-line sets of ``nbf_delay_gen`` (``tau0``,
``unit``, ``dir``) and ``nbf_interp`` (``weight``, ``start``) through one bus.
``lp_clear`` at a fetch start marks every next-line entry unused. ``lp_wr``
writes ``lp`` to channel ``lp_chan`` of every beam set in ``lp_beams`` and to
channel ``lp_mchan`` of every beam set in ``lp_mbeams``. The second pair
carries the half-table mirror (channel ``FIRST + A-1-i`` of beam ``B-1-b``),
and ``lp_mbeams`` is zero for a full table. Channels are absolute. At the activate tick
each unit copies its next-line set into its active set. A lane whose entry is
unused takes no part in the line.

Segment entries
---------------

The buffers hold each beam's segments in absolute channel order: the fetch
unit shifts aperture-relative codes by ``FIRST``, applies the half-table
mirror and writes zeros (hold) outside the aperture, so the delay generator
reads code ``[2c+1:2c]`` for channel ``c`` with no further mapping. Beam ``b``
requests segment ``seg_idx[b]`` with ``seg_rd[b]`` in a phase 0 cycle, and
``seg_bnd[b]`` and ``seg_codes[b]`` are valid with ``seg_valid[b]`` for one
cycle in phase 0 of the period after next (four cycles later). The active
buffer changes at the activate tick. ``seg_count`` is the active table's
segment count. The delay generator requests entries only from a line's
activate tick to its last compute, so an idle block makes no buffer reads. Beams at or above the line's beam
count make no reads at all. Each beam keeps three entries in flight, because
a read takes two sample periods and the boundary compare is registered.

Delays and windows
------------------

``lane_tau`` holds, for every lane, ``tau(0)`` from the activate tick to the
first compute, ``tau(n)`` during compute period ``n``, and loads ``tau(n+1)``
at the tick of compute period ``n``. ``lane_step`` is valid in phase 1 of
compute period ``n`` and equals ``1 + floor(tau(n+1)/16) - floor(tau(n)/16)``,
which is 0, 1 or 2. ``clamp`` pulses for one cycle when an update of a lane
inside the aperture and beam count is clamped.

``nbf_sample_mem`` takes, in the ``start`` period, the start position ``w0 +
floor(lane_tau/16) - 1`` of each lane and fills the lane's window and
lookahead from the ring. During compute period ``n`` the lane's ``taps`` are
the samples at ``k-1 .. k+2`` (tap 0 at the low end), and at the tick the
window slides by ``lane_step``. A lane never presents a tap that was not yet
written or was already overwritten, and assertions check both.

Engines and trees
-----------------

Engine ``e`` of channel ``c`` serves beam ``2e`` in phase 0 and beam ``2e+1``
in phase 1 of a compute period. The interpolator's outputs appear a fixed
even number of cycles later with ``eng_valid`` high and ``eng_sel`` equal to
the beam's low bit, so the beams ``2e`` come out in one cycle and the beams
``2e+1`` in the next. ``contrib`` is the lane's ``a`` when included and 0
otherwise. ``active``, ``included`` and ``sat`` (interpolator saturation on an
included lane) travel with it. The line control token, sampled in phase 0 of
each period, comes out as ``tok_valid`` with the ``eng_sel = 0`` outputs.

``nbf_sum`` reduces each engine's 64 contributions in its own pipelined tree
and counts active and included lanes. It applies the gain and the output
shift of the token and gives one ``beat_valid`` per computed output with all
beams of that output, together with the token. Tokens that carry no data are
passed through with the same latency, so records stay in order behind the
beats.

Tokens and records
------------------

The token (``token_t``) is loaded by line control at the tick and carries the
compute index of the period, the line's beam count and output shift, and at
most one end-of-line record. The record of a line is issued after its last
compute, so it always follows the line's data. When a token carries both a
record and data, the record belongs to an earlier line and is handled first.
A record covers ``1 + rep_count`` lines with consecutive numbers, the first
with ``flags`` and the rest with ``rep_flags``. Line control uses
``rep_count`` for runs of retired or empty lines, and the stream output uses
it for merged records.

``nbf_stream_out`` ORs the beat flags of a line and its truncation into the
line's record, fills in the delivered count and moves the record into the
line status queue.

Line queue
----------

Line control keeps the triggered lines that have not ended in a queue of 32
entries in trigger order. An entry holds the line number, ``w0``, the line's
settings and length, its table address and its flags so far, and then two
runs: the lines retired after it and, behind those, the lines made empty after
it. A retirement is counted in the newest entry. A line that a trigger makes
empty is removed from the tail and counted in the empty run of the entry
before it, or keeps its own entry when nothing is before it. Only a non-empty
line therefore needs an entry of its own.

Two runs in this order are enough because a retirement waits until ``GAP``
periods have passed since the last trigger, so a line with a retired run is
never made empty. With ``WATCHDOG`` at 1 and triggers at ``w``, ``w + 17``
and ``w + 18``, for example, the line of ``w`` gets the retirement at ``w +
16`` in its retired run and the empty line of ``w + 17`` in its empty run, and
the line of ``w + 18`` takes the next entry.

Entries leave from the head, one per sample period, once they are done.
``nbf_line_records`` sends the head entry as one record, or as two records in
consecutive periods when both runs are non-zero, because a record carries
only one set of repeat flags.

The queue never overflows. A non-empty line's last output, or its swap when
it is invalid, comes at most ``LAG - GAP - 1`` = 487 periods after the next
trigger, the mask query takes two more periods and the entry leaves in the
third. The next triggers of successive non-empty lines are at least ``GAP +
1`` = 17 periods apart, so at most ``floor(490 / 17) + 1`` = 29 lines whose
next trigger has come are still queued. With the newest line that makes 30
entries, which ``queue_worst`` reaches.
