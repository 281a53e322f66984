Nagoya-BF interface specification
=================================

Nagoya-BF writes 64 channels of 14-bit echo samples into a ring of SRAM, reads
every channel back at up to four dynamically focused delays, interpolates to
1/16 sample, weights and sums the channels and streams the beam samples out.
The delays come from compressed tables that the block fetches over AXI4 for
every line. This document specifies everything that can be seen at the ports
and registers. A reference model written from it must be bit-exact to the RTL
on every line that carries no flag.

Sizes and constants
-------------------

The RTL is parameterized by channel count ``NCH`` and beam count ``NBEAM``.
The product sizes are the defaults. Reduced sizes from the same source are
used for layout and for fast tests.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``NCH``
     - 64
     - channels
   * - ``NBEAM``
     - 4
     - beam lanes per channel (1, 2 or 4 in use per line)
   * - ``RING``
     - 512
     - samples kept per channel (256 pairs)
   * - ``LAG``
     - 504
     - sample periods from an echo sample to the computation of its output
   * - ``GAP``
     - 16
     - minimum sample periods between the last output of a line and the first
       output of the next
   * - ``TAU_MAX``
     - 7695
     - largest legal delay in sixteenths of a sample (480 15/16 samples)
   * - ``MAX_LEN``
     - 16384
     - longest line in output samples
   * - ``MAX_SEGS``
     - 512
     - segment boundaries per beam
   * - ``MAX_WORDS``
     - 4900
     - largest table in 64-bit words

Clock, reset and the sample period
----------------------------------

The block has one clock ``clk_i`` at 96 MHz and one active-low reset
``rst_ni``, which may change at any time. Inside the block ``rst_ni`` is
sampled by two flops and retimed by one more flop at the entry of every unit,
so the internal reset is asserted on the third rising edge of ``clk_i`` after
``rst_ni`` falls and ends on the third rising edge after it rises, on the same
edge in every unit. Both reach the ports on a clock edge, so a neighbour that
keeps running while the block is reset alone sees no port change between
edges. The cycle after the release edge is the first cycle out of reset: an
APB access held across the release completes in it, and ``m_axi_rready_o`` is
high in it. Reset clears every control register, every queue and the
register file to the values given below. Because there is one clock domain, a
reset always resets the whole block.

When ``rst_ni`` falls in cycle ``f``, the block runs on normally through cycle
``f + 2``, and from cycle ``f + 3`` until the internal reset ends:

- ``m_axi_arvalid_o`` and ``m_axi_rready_o`` are low, so no read is issued or
  accepted,
- ``m_axis_tvalid_o`` is low, and with it ``m_axis_tlast_o`` and
  ``m_axis_tuser_o``,
- ``pready_o`` is low and ``prdata_o`` and ``pslverr_o`` are 0, so an APB
  access whose access phase falls in the reset is held in wait states until
  the internal reset ends and then completes normally,
- ADC words and triggers are ignored, and ``irq_o`` is low.

A fall close to an edge can be taken one cycle later. The clock must run
while ``rst_ni`` is low, and ``rst_ni`` must stay low for at least two
cycles. After power-up the outputs are undefined until the third rising edge
with ``rst_ni`` low.

The AXI slave must be reset together with the block. Read data of a burst
issued before the reset is never accepted after it.

Clearing ``CTRL.ENABLE`` stops the counting of triggers and the watchdog at
once. The ingest stays locked until every line in flight has ended, every
beat has left the block and a running table fetch has ended (also one for a
line not yet triggered), and then unlocks. Setting ``ENABLE`` again after
that starts a new phase lock. The frame stays active across the clear, so
after the new lock its next trigger takes the next table of the frame. The
watchdog count starts again from zero at the new lock, and a trigger before
the clear no longer holds back a retirement after it. A write that sets
``ENABLE`` while the ingest is still locked keeps that lock, and the write
index and the watchdog count go on from where the clear left them.

A sample period is two clock cycles. The ADC presents each channel's sample
with its valid high for one cycle every other cycle. After ``CTRL.ENABLE`` is
set, the ingest watches the valids of the software-enabled channels for 8
sample periods (16 cycles). It counts the valids seen in even cycles and in
odd cycles of that window and locks the sample phase to the parity with more
valids (on a tie, such as when no channel is enabled, either parity may be
chosen). The cycle of that parity is phase 0 of every sample period and the
next cycle is phase 1. A write to ``CTRL.ENABLE`` takes effect
in the cycle after its access phase. When the write that sets ``ENABLE``
finds the ingest unlocked and has its access phase in cycle A, the window is
cycles A+1 to A+16 and the decision takes the next two cycles. The first
locked phase 0 is the first cycle from A+19 on with the chosen parity, which
is A+20 when the valids come in the parity of cycle A and A+19 otherwise.
``STATUS.LOCKED`` is then set and stays set until the block is disabled. A
channel whose valid later arrives in phase 1 is a misaligned channel. It
cannot move the phase, so one faulty channel never excludes the healthy ones.

The sample periods after locking are numbered by the write index ``p``,
starting at 0 with the first locked phase 0. The write index is 16 bits wide
and wraps. All line timing below is in write indices.

ADC interface
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``adc_data_i``
     - in
     - ``NCH`` x 16
     - channel ``c`` in bits ``16c+15:16c``. Bits 13:0 are the two's
       complement sample, bit 14 is the ADC over-range bit, bit 15 is unused
   * - ``adc_valid_i``
     - in
     - ``NCH``
     - per-channel valid, high in phase 0 of each sample period

The ingest checks each channel in every sample period:

.. list-table::
   :header-rows: 1

   * - Condition in sample period ``p``
     - Sample written
     - Event
   * - valid high in phase 0 and low in phase 1
     - the sample
     - none
   * - valid low in phase 0, or high in phase 1
     - zero
     - misaligned
   * - sample equals -8192 or 8191, or over-range set (with correct valid)
     - the sample unchanged
     - saturated
   * - the stuck run reaches ``STUCK_RUN``
     - the sample unchanged
     - stuck

The stuck run of a channel counts consecutive written samples equal to the one
before. The first sample written after a lock is compared with 0. It restarts
at zero on any change of value, on a misaligned sample and on any saturated
sample, so a channel clipped at the skin line is never taken for a dead
element. A channel is stuck in every sample period in which its run
is at least ``STUCK_RUN`` (the register value, 0 disables the check). Channels
disabled in ``CH_ENABLE`` are written and checked like the others.

Triggers
--------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``trig_i``
     - in
     - 1
     - trigger, a pulse of at least one cycle per transmit event
   * - ``trig_skip_i``
     - in
     - 1
     - skip qualifier of the trigger in the same sample period (tie low when
       unused)

``trig_i`` is a pulse of at least one cycle. A rising level seen in either
cycle of sample period ``p`` is a trigger at write index ``w0 = p``, the index
of the first echo sample of the line. Two pulses within one sample period
count as one trigger. A trigger is counted only while the block is enabled,
locked and a frame is active (see frames below), and not in the first sample
period after the lock (write index 0), whose line would need a tap before the
first written sample. Triggers at other times are
ignored and produce nothing.

``trig_skip_i`` marks a trigger for a transmit event that was skipped. A
companion transmit beamformer pulses ``trig_i`` for every event slot, also for
an event it had to skip (an inhibit or a late sync), and raises
``trig_skip_i`` with that pulse, so that the receive line numbers keep
following the transmit event numbers. The qualifier is taken exactly like
``trig_i``, registered in the same way: a high level in either cycle of the
sample period in which a trigger is counted marks that trigger. Its level in
other sample periods, also in the next period while a trigger pulse is still
high, does not count. The qualifier has no meaning without a trigger. It is
ignored in a period without a trigger and together with an ignored trigger,
so it never starts, cuts or retires a line, never takes a line number and
never stops the watchdog. With ``trig_skip_i`` tied low the block behaves as
if the port did not exist.

The line of a marked trigger is processed like any other line: it takes the
next line number and table index, cuts or empties the line before it by the
rules below, fetches and applies its table, computes and sends its data beats
and ends with one end-of-line beat. That beat carries the line flag
``TX_SKIPPED`` beside any other flag of the line, so the line counts as
damaged. The flag belongs to the line of the marked trigger only:

- a marked trigger that cuts or empties the line before it leaves that line
  with its own flags (``ABORTED``, or ``ABORTED`` and ``EMPTY``),
- a marked line that a later trigger cuts or empties keeps ``TX_SKIPPED``
  beside ``ABORTED`` or ``ABORTED`` and ``EMPTY``,
- a line retired by the watchdog has no trigger and never carries
  ``TX_SKIPPED``, also when it is counted with a marked line (see Watchdog),
- an ignored trigger gives no line, marked or not.

Lines
-----

Line timing
~~~~~~~~~~~

A line triggered at ``w0`` with length ``L`` produces output indices
``n = 0 .. L-1``. Output ``n`` is computed in the sample period with write
index ``w0 + n + LAG``. The line's swap falls at ``w0 + LAG - GAP``. At the
swap the line's table, lane parameters, coefficient bank, channel enable mask
and output shift become active, and the lanes preload their sample windows.

A trigger at ``w1`` that comes before ``w0 + L + GAP`` aborts the running line.
Its length becomes ``L' = w1 - w0 - GAP``, and a valid line that is cut this
way carries the ``ABORTED`` flag. An invalid line has no output to cut, so it
keeps only its own flags.
When ``L'`` is zero or less the line is empty. An empty line never swaps, its
table fetch is cancelled if it has one, and it produces exactly one
end-of-line beat with flags ``ABORTED`` and ``EMPTY`` (and ``TX_SKIPPED`` for
a marked trigger, see Triggers). The same rule applies
to a line that has not reached its swap yet, so any number of triggers in
consecutive sample periods give that many empty lines and then one real line.

Every trigger produces exactly one end-of-line beat. End-of-line beats come
out in trigger order, and a line retired by the watchdog takes its place in
that order as if it had been triggered at the moment of retirement. The
end-of-line beat of a line follows its last data beat and comes before the
first data beat of any later line.

This holds for every register setting and every pattern of triggers. The
lines between their trigger and their end-of-line record are kept in order in
a line queue of 32 entries. A non-empty line takes an entry of its own, and
empty and retired lines are counted with the line before them, so at most 30
entries are ever in use.

The lines made empty one after the other and counted with the same line share
one set of flags: ``ABORTED`` and ``EMPTY``, and ``TX_SKIPPED`` when the
trigger of any of them was marked with ``trig_skip_i``. A marked line made
empty therefore always reports ``TX_SKIPPED``. An unmarked line made empty
reports it only when it shares such a run with a marked one, which takes at
least three triggers in a row, each within ``GAP`` periods of the one before,
with the qualifier on some and not on others. A line made empty with no
earlier line left in the queue keeps an entry and flags of its own.

The end-of-line record of a line triggered at ``w0`` with length ``L`` leaves
line control no later than in sample period ``w0 + L + LAG + 3``. The line's
last output is computed in period ``w0 + L + LAG - 1``, and the window close,
the channel mask query and the hand-over of the record take one period each.
A line that is cut or invalid ends earlier. A line made empty, or a retired
line, goes out with the record of the line before it or one period after it.
When no line is waiting, it goes out in the second period after the trigger
that made it empty or after the retirement. Because ``L`` is at most
``MAX_LEN``, every trigger and every retirement has its record out of line
control within ``LAG + MAX_LEN + 3`` = 16,891 sample periods (33,782 cycles).
The record then passes the datapath behind the line's data beats. With the
output FIFO empty and ``m_axis_tready_i`` high, the data beat of output ``n``
is taken 20 cycles after the first cycle of its compute period (``w0 + n +
LAG``), and an end-of-line beat 21 cycles after the first cycle of the period
in which its record leaves line control. At 16 channels and 2 beams these are
19 and 20 cycles.

Delays
~~~~~~

A delay ``tau`` is unsigned, in sixteenths of a sample, 13 bits wide and legal
from 0 to ``TAU_MAX``. Channel ``c`` of beam ``b`` uses, for output ``n``, the
taps at write indices ``k-1, k, k+1, k+2`` with ``k = w0 + n + floor(tau/16)``,
and the interpolation phase ``tau mod 16``. A delay therefore selects a later
echo sample as it grows. The ring keeps 512 samples, the newest tap must have
been written and read before the output is computed, and the oldest tap must
still be in the ring, which gives the legal range above.

The delay of each lane follows a stair-step rule. Beam ``b`` of a table has
``S`` segments (0 to 512) with boundaries ``B[0] < B[1] < ... < B[S-1]``, each
in 1 to 16383, and one 2-bit code per channel and segment. The delay for
output ``n`` is

- ``tau(0) = tau0``, the lane's initial delay,
- ``tau(n) = clamp(tau(n-1) + d)`` if ``n = B[s]`` for some segment ``s``,
  otherwise ``tau(n) = tau(n-1)``,

where ``d`` is ``0``, ``+u``, ``+2u`` for codes 0, 1 and 2 and direction 0,
and ``0``, ``-u``, ``-2u`` for direction 1, with ``u`` the lane's approximation
unit (1 to 4). Code 3 is invalid. ``clamp`` limits the result to 0 ..
``TAU_MAX``. A clamp on any lane of the line's aperture and beams sets the
line flag ``DELAY_CLAMPED``. Two boundaries may fall on consecutive output
indices. Boundaries at or past the line's length have no effect.

Because ``u`` is at most 4, ``floor(tau/16)`` changes by at most 1 between two
consecutive output indices, so the read position advances by 0, 1 or 2 samples
per output.

Interpolation
~~~~~~~~~~~~~

The coefficient bank holds ``h[phase][t]`` for 16 phases and taps ``t = 0..3``
(taps ``k-1, k, k+1, k+2``). A coefficient is a 14-bit two's complement number
in units of 1/4096. For each active lane and output,

- ``acc = sum over t of h[phase][t] * x[t]`` (exact),
- ``y = (acc + 2048) >>> 12`` (round half up, arithmetic shift),
- ``y`` is saturated to -16384 .. 16383, one bit above the ADC full scale. A
  saturation on an included lane sets the beat flag ``SAT`` and the line flag
  ``OUTPUT_SAT``,
- ``a = (y * w + 64) >>> 7``, where ``w`` is the lane's 12-bit unsigned
  apodization weight in units of 1/2048. ``a`` is in units of 1/16 ADC LSB and
  fits 20 bits signed.

The reset value of the bank is the identity filter (``h[p][1] = 4096`` and all
other taps 0 for every phase), which uses the nearest earlier sample.

Aperture and gain
~~~~~~~~~~~~~~~~~

A line's aperture is ``WIDTH`` contiguous channels from ``FIRST`` (``WIDTH``
even, 16 to ``NCH``, ``FIRST + WIDTH <= NCH``). For output ``n`` of beam ``b``,
channel ``c`` is

- active when it is inside the aperture and ``n >= start``, its
  dynamic-aperture start sample,
- included when it is active and not excluded.

A channel is excluded for a whole line when it is disabled in ``CH_ENABLE`` or
was found stuck or misaligned between the previous swap and this line's swap.
The health mask is sampled at the swap: with swaps at write indices ``s0 <
s1``, the line swapping at ``s1`` excludes the channels with a stuck or
misaligned event at a write index from ``s0`` to ``s1 - 1`` (from the lock for
the first swap). Every swap counts, also that of an invalid line. Saturation alone never excludes a
channel. With ``NA`` active and ``NI`` included channels, and ``S`` the exact
sum of ``a`` over the included channels,

- ``NA = 0``: the beam sample is 0 and no flag is set,
- ``NA > 0`` and ``NI = 0``: the beam sample is 0 and the beat flag ``NOCH``
  and line flag ``NO_CHANNELS`` are set,
- otherwise ``g = NA * R[NI]`` with ``R[k] = floor(65536 / k + 1/2)`` and the
  beam sample is ``(S * g + 2^(19+sh)) >>> (20 + sh)`` saturated to 16 bits
  signed, where ``sh`` is the line's ``OUT_SHIFT``. Saturation sets ``SAT``
  and ``OUTPUT_SAT``.

Beam lanes at or above the line's beam count give 0 and no flags.

Frames and tables
-----------------

Frames
~~~~~~

Software writes a frame into the shadow registers ``FRAME_BASE``,
``FRAME_STRIDE``, ``FRAME_LINES``, ``FRAME_MODE`` and ``FRAME_LENGTH`` and sets
``CTRL.COMMIT``. The commit copies them into the active frame, sets the next
table index ``j`` to 0 and makes the frame active. A ``FRAME_LENGTH`` outside
1 to 16384 is clamped to that range in the active frame (0 becomes 1), so a
line always ends. The register reads back as written. Table ``j`` lies at
``FRAME_BASE + j * FRAME_STRIDE``. After line ``FRAME_LINES - 1`` the frame
starts again at table 0. ``CTRL.STOP`` makes the frame inactive.

Each line takes its settings and its table index from the active frame at the
earlier of its trigger and the start of its table fetch, and every line
consumes one table index. A commit or stop discards the table of a line that
has not been triggered yet (its fetch is cancelled), so the first line
triggered after a commit always gets table 0 of the new frame. Lines already
triggered keep their settings. A commit and a fetch start in the same cycle
resolve as commit first: the fetch starts one cycle later for table 0 of the
new frame.

Table fetch
~~~~~~~~~~~

One table is pending at a time. It belongs to the oldest line that has not
swapped and has not had its table given up. Its fetch starts when the previous
pending table is activated at its swap, rejected, cancelled or discarded, or
when its line is retired. Its first burst is requested 6 to 8 cycles after
the first cycle of the swap period that activates the previous table, 5 to 6
cycles after the first cycle of the swap period that gives it up, 8 to 10
cycles after the cycle in which the failing beat of a rejection is accepted, 5
to 7 cycles after the access phase of the write whose commit or stop discards
it, and 6 to 8 cycles after the first cycle of the sample period of a trigger
or retirement that cancels it or retires its line. It comes later while the
read address channel still holds a request of an earlier fetch or four bursts
of earlier fetches are outstanding.
The fetch reads the table with AXI4 INCR bursts of
64-bit beats, with up to four bursts outstanding. A burst ends at the next
512-byte boundary or at the last word requested so far, so it is at most 64
beats. Until the header word has passed its checks, the fetch requests only
the words of the smallest table that the line's settings allow, ``2 + Bs *
As`` (a table without segments, see the table format below). After that it
requests the rest up to ``WORDS``. A good table therefore leaves no beat in
flight, and the next fetch never waits behind it. A table larger than ``2 +
Bs * As`` words takes at least two read latencies.

At a read latency of 64 cycles, with one beat per cycle from the slave, a
table of up to 4866 words arrives within 2,500 sample periods of the start of
its fetch. This holds after any good table. After a cancelled or rejected
fetch, up to four bursts of its discarded beats come first.

Lane parameters are written into the next-line set as they arrive, and the
table is good when the CRC matches and every check passed. A line is valid
only if its own table was good before its swap. The CRC check and the line's
decision take a few cycles after the last word, so a table is in time when its
last word is accepted on the read channel at least 6 cycles (3 sample periods)
before the swap period begins. A last word accepted 4 cycles or fewer before
the swap period, or later, leaves the line ``TABLE_NOT_READY``. The outcome at
exactly 5 cycles is not specified. The fetch of a line is
cancelled

- when the line becomes empty,
- when the line reaches its swap without a good table (flag
  ``TABLE_NOT_READY``),
- at the line's trigger, when the words not yet received exceed
  ``2 * (LAG - GAP) = 976``, the cycles left before its swap (only once the
  header has arrived, flag ``TABLE_NOT_READY`` at the swap),
- by a commit or stop while its line is untriggered, or by retirement.

A rejected or cancelled fetch, or one whose line gives its table up, may still
issue a burst requested up to 3 cycles after the failing beat, or up to 4
cycles after the give-up, and then issues no further bursts. Its outstanding
beats are discarded as they arrive, and the next fetch issues its bursts as
soon as fewer than four are outstanding. A swap
only ever acts on its own line's table, so a line that swaps invalid never
touches a later line's fetch.

A table is rejected at once, with its line marked, on any of these:

.. list-table::
   :header-rows: 1

   * - Check
     - Line flag
   * - ``RRESP`` is SLVERR or DECERR on any beat up to the last word
     - ``TABLE_AXI``
   * - CRC-32 of all words before the last differs from the last word
     - ``TABLE_CRC``
   * - tag, beam count, half flag, ``FIRST`` or ``WIDTH`` differ from the line's
       settings, the word count differs from the size computed from the
       header, the segment count exceeds 512, a boundary is 0 or does not
       increase, a unit is outside 1 to 4, an initial delay exceeds
       ``TAU_MAX``, a start sample exceeds 16383, or a used code is 3
     - ``TABLE_FORMAT``

Reserved bits of the header, parameter and boundary words and unused boundary
fields are not checked. The checks are made on the words as they arrive, and a
table is rejected at the first beat that fails one. The line gets the flags of
that beat (an error response and a field error on the same beat give both).
The fetch then stops like a cancelled one, so later checks are not reported. A
CRC mismatch can only be found at the last word. A table that is rejected
frees its buffer, and the next table's fetch starts at once.

The fetch can run up to four lines ahead of the triggers. When the tables of
four untriggered lines have all been rejected, the next fetch waits until a
trigger or a retirement takes the oldest of those lines, and its first burst is
requested 6 to 8 cycles after the first cycle of that sample period.

Table format
~~~~~~~~~~~~

A table is a run of 64-bit little-endian words. ``B`` is the beam count,
``A`` the aperture width and ``S`` the segment count. A full table stores
``Bs = B`` beams of ``As = A`` channels. A half table with ``B >= 2`` stores
``Bs = B/2`` beams (0 to ``B/2-1``) of ``As = A`` channels. A half table with
``B = 1`` stores beam 0 with ``As = A/2`` channels, the upper half of the
aperture.

.. list-table:: Word 0, header
   :header-rows: 1

   * - Bits
     - Field
     - Value
   * - 15:0
     - ``TAG``
     - 0x4246
   * - 17:16
     - ``BEAMS``
     - log2 of ``B`` (0, 1, 2)
   * - 18
     - ``HALF``
     - 1 for a half table
   * - 19
     - reserved
     - 0
   * - 25:20
     - ``FIRST``
     - first channel of the aperture
   * - 32:26
     - ``WIDTH``
     - aperture width ``A``
   * - 42:33
     - ``SEGS``
     - ``S``, 0 to 512
   * - 55:43
     - ``WORDS``
     - total words including header and CRC
   * - 63:56
     - reserved
     - 0

Then, for each stored beam ``sb = 0 .. Bs-1``:

1. ``As`` parameter words, one per stored channel in increasing order of the
   aperture-relative channel ``i`` (``i = 0 .. A-1``, or ``A/2 .. A-1`` for a
   half table with one beam),
2. ``ceil(S/4)`` boundary words, boundary ``s`` in bits ``16(s mod 4)+13 :
   16(s mod 4)`` of word ``s/4`` (unused fields 0),
3. ``2S`` code words. Segment ``s`` uses words ``2s`` and ``2s+1``. The code of
   relative channel ``i`` is in bits ``2i+1:2i`` of the 128-bit value formed
   by the two words (word ``2s`` is the low half). Codes of channels that are
   not stored are ignored.

The last word holds the CRC-32 in bits 31:0 and zeros above. Any other value
of the last word, including a set bit above bit 31, is a CRC mismatch. The CRC is the
IEEE 802.3 CRC-32 as zlib computes it, over the bytes of all earlier words in
address order. ``WORDS = 2 + Bs * (As + ceil(S/4) + 2S)``, at most 4866 for
four full beams of 64 channels and 512 segments.

.. list-table:: Parameter word
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 12:0
     - ``TAU0``
     - initial delay in sixteenths, at most ``TAU_MAX``
   * - 15:13
     - reserved
     - 0
   * - 18:16
     - ``UNIT``
     - approximation unit in sixteenths, 1 to 4
   * - 19
     - ``DIR``
     - 0 steps add, 1 steps subtract
   * - 31:20
     - ``WEIGHT``
     - apodization weight, units of 1/2048
   * - 45:32
     - ``START``
     - dynamic-aperture start sample, 0 to 16383
   * - 63:46
     - reserved
     - 0

Half tables
~~~~~~~~~~~

In a half table channel ``i`` of beam ``b`` takes the parameters, boundaries
and codes of the mirrored channel ``A-1-i`` of beam ``B-1-b``. With one beam
this is the symmetry of an unsteered line. With two or four beams the outer
beams are mirror images of the inner ones, which is what parallel beams
placed symmetrically about the line axis need. A half table gives exactly the
delays and output of the full table it stands for.

Output stream
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``m_axis_tvalid_o``
     - out
     - 1
     -
   * - ``m_axis_tready_i``
     - in
     - 1
     -
   * - ``m_axis_tdata_o``
     - out
     - 64
     - data beat: beam ``b`` in bits ``16b+15:16b``; end-of-line beat: status
       word
   * - ``m_axis_tuser_o``
     - out
     - 8
     - bit 0 ``EOL``, bit 1 ``SAT``, bit 2 ``NOCH``, bits 7:3 zero
   * - ``m_axis_tlast_o``
     - out
     - 1
     - high on end-of-line beats only

A valid line gives one data beat per output index, then its end-of-line beat.
While ``m_axis_tvalid_o`` is low, ``m_axis_tlast_o`` and ``m_axis_tuser_o``
are low, also right after reset. ``m_axis_tdata_o`` is undefined then.
``SAT`` and ``NOCH`` on a data beat report that output index over all beams
in use. The output FIFO holds 32 beats. End-of-line records wait in a line
status queue of 8 entries. When that queue is full, further records are merged
into one counter that keeps the first line number, the count and the OR of
the flags (``TX_SKIPPED`` included, like every flag), and one end-of-line beat
per counted line is sent with consecutive
line numbers once the queue has room. Merged beats report 0 samples
delivered. The merge counter holds up to 2^24 - 1 lines, so a single stall
of the stream must end before that many lines end behind a full queue (0.35 s
at one retirement per sample period, far longer at real line periods). The
end-of-line beats of lines past that count are lost. The 16-bit line
numbers of the beats that follow show the gap, unless the count lost is a
multiple of 65,536.

A data beat that is due when the output FIFO is full, or while end-of-line
records wait to enter the FIFO, is dropped together with the rest of its line,
and the line gets the ``TRUNCATED`` flag. Records wait while the line status
queue or the merge counter holds one, also when the FIFO has room, and in the
cycle a record arrives, because a line's data beats must never overtake the
end-of-line beats of earlier lines. The ADC side never waits for the
stream.

.. list-table:: End-of-line status word (``tdata``)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - line number (0 after reset, +1 per triggered or retired line)
   * - 30:16
     - data beats of the line that entered the output FIFO
   * - 31
     - 0
   * - 47:32
     - line flags
   * - 63:48
     - 0

.. list-table:: Line flags
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``TABLE_CRC``
     - the line's table failed its CRC
   * - 1
     - ``TABLE_AXI``
     - a beat of the table returned SLVERR or DECERR
   * - 2
     - ``TABLE_FORMAT``
     - a header or field check failed
   * - 3
     - ``TABLE_NOT_READY``
     - the table was not good at the swap, or its fetch never finished
   * - 4
     - ``MISSING_TRIGGER``
     - the line was retired by the watchdog
   * - 5
     - ``ABORTED``
     - a trigger cut the line short
   * - 6
     - ``EMPTY``
     - the line was cut to no output
   * - 7
     - ``TRUNCATED``
     - data beats were dropped for backpressure
   * - 8
     - ``DELAY_CLAMPED``
     - a delay update was clamped
   * - 9
     - ``OUTPUT_SAT``
     - an interpolator or beam output saturated
   * - 10
     - ``NO_CHANNELS``
     - channels were active but none included
   * - 11
     - ``CHANNEL_SAT``
     - a channel of the aperture saturated within the line's window
   * - 12
     - ``CHANNEL_FAULT``
     - a channel of the aperture was stuck or misaligned within the window
   * - 13
     - ``TX_SKIPPED``
     - the line's trigger was marked with ``trig_skip_i`` (a skipped
       transmit event)

A line with any of flags 0 to 4 or 6 is invalid and has no data beats. A line
with any flag is damaged. A line with no flag is bit-exact to the rules above.
``TX_SKIPPED`` leaves the data as it is: a valid line whose only flag is
``TX_SKIPPED`` is bit-exact too. Bits 15:14 of the flags are 0.
The window of a line runs from write index ``w0`` to the write index in which
its last output is computed (``w0 + L' - 1 + LAG``). An invalid line's window
ends with its swap period (``w0 + LAG - GAP``), and an empty or retired line
has none. ``CHANNEL_SAT`` and ``CHANNEL_FAULT`` count events on channels of
the line's aperture within its window.

Watchdog
--------

While a frame is active, the watchdog counts sample periods since the last
trigger, commit or retirement. A commit counts the sample period in which it
acts (the cycle after its access phase) as the first, so with no trigger the
first retirement after a commit in period ``c`` falls at ``c + WATCHDOG - 1``.
When it reaches ``WATCHDOG`` (0 disables it), the pending line is retired: it
takes the next line number and table index, its table is discarded, it gets
``MISSING_TRIGGER`` and its end-of-line beat, and the next table's fetch
starts. A trigger in the sample period in which a retirement falls due takes
the pending line, and that period retires nothing. A ``WATCHDOG`` written
below the count already reached retires the pending line in the next period
that allows a retirement.

A line whose table was rejected by the time of its retirement also keeps that
table's flags (``TABLE_CRC``, ``TABLE_AXI``, ``TABLE_FORMAT``). A table that is
still being fetched, or whose fetch has not started, leaves no flag. The lines
retired behind one line, while its end-of-line record is still in line
control, are counted in that line's queue entry with a single set of table
flags, which holds only the flags that all of them have. For example, two
lines retired behind a long line, the first after a ``TABLE_AXI`` rejection and
the second with a good table, both end with ``MISSING_TRIGGER`` alone. A
retired line never carries ``TX_SKIPPED``, also when the line it is counted
with was marked by ``trig_skip_i``.

A retirement never comes sooner than ``GAP`` sample periods after the last
counted trigger. With ``WATCHDOG`` below 16, the first retirement after a
trigger at ``w0`` therefore falls at ``w0 + 16`` and the next ones follow every
``WATCHDOG`` periods. A line that was followed by a retirement is always
non-empty when the next trigger cuts it.

AXI4 read master
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``m_axi_araddr_o``
     - out
     - 32
     - burst start address, 8-byte aligned
   * - ``m_axi_arlen_o``
     - out
     - 8
     - beats minus one, at most 63
   * - ``m_axi_arsize_o``
     - out
     - 3
     - always 3 (8 bytes)
   * - ``m_axi_arburst_o``
     - out
     - 2
     - always INCR
   * - ``m_axi_arid_o``
     - out
     - 1
     - always 0
   * - ``m_axi_arvalid_o``, ``m_axi_arready_i``
     - out, in
     - 1
     -
   * - ``m_axi_rdata_i``
     - in
     - 64
     -
   * - ``m_axi_rresp_i``
     - in
     - 2
     -
   * - ``m_axi_rlast_i``, ``m_axi_rid_i``
     - in
     - 1
     -
   * - ``m_axi_rvalid_i``, ``m_axi_rready_o``
     - in, out
     - 1
     - ``rready`` is high whenever the block is out of reset

Bursts never cross a 4 KB boundary because they are aligned to 512 bytes.
``FRAME_BASE`` and ``FRAME_STRIDE`` must be multiples of 8.

APB4 register file
------------------

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1
   * - ``paddr_i``
     - in
     - 12
   * - ``pwdata_i``
     - in
     - 32
   * - ``pstrb_i``
     - in
     - 4
   * - ``pprot_i``
     - in
     - 3 (ignored)
   * - ``prdata_o``
     - out
     - 32
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1
   * - ``irq_o``
     - out
     - 1, level, active high

Out of reset every access completes in its first access phase (``pready_o``
high with ``penable_i``). ``pslverr_o`` is set for an unmapped address and for
a write to a read-only register, and such a write changes nothing. Byte lanes
with ``pstrb_i`` low are not written. Address bits 1:0 are ignored. A read
returns the value the register held in the cycle before the access phase
completes, which is the setup phase out of reset.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4E424631
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``; 1 ``COMMIT`` (write 1, reads 0); 2 ``STOP`` (write 1,
       reads 0); 3 ``COEF_COMMIT`` (write 1, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 ``LOCKED``; 1 ``FRAME_ACTIVE``; 2 ``BUSY`` (lines in flight,
       records waiting or a table fetch running); 3 ``FETCH_BUSY`` (a table
       fetch running); 4 ``COEF_PENDING``
   * - 0x010
     - ``FRAME_BASE``
     - RW shadow
     - 0
     - table base address
   * - 0x014
     - ``FRAME_STRIDE``
     - RW shadow
     - 0
     - byte distance between tables
   * - 0x018
     - ``FRAME_LINES``
     - RW shadow
     - 1
     - 15:0 lines per frame (0 counts as 1)
   * - 0x01C
     - ``FRAME_MODE``
     - RW shadow
     - 0x00400002
     - 1:0 ``BEAMS`` (log2); 2 ``HALF``; 13:8 ``FIRST``; 22:16 ``WIDTH``
   * - 0x020
     - ``FRAME_LENGTH``
     - RW shadow
     - 1024
     - 14:0 line length, 1 to 16384
   * - 0x024
     - ``STUCK_RUN``
     - RW
     - 256
     - 15:0 stuck run length, 0 disables
   * - 0x028
     - ``WATCHDOG``
     - RW
     - 0x10000
     - 23:0 sample periods, 0 disables
   * - 0x02C
     - ``OUT_SHIFT``
     - RW
     - 4
     - 3:0, taken at each swap
   * - 0x030
     - ``CH_ENABLE_LO``
     - RW
     - 0xFFFFFFFF
     - channels 31:0, taken at each swap
   * - 0x034
     - ``CH_ENABLE_HI``
     - RW
     - 0xFFFFFFFF
     - channels 63:32
   * - 0x040
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - 0 ``LINE_DONE``; 1 ``LINE_DAMAGED``; 2 ``TABLE_ERROR``; 3
       ``MISSING_TRIGGER``; 4 ``TRUNCATED``; 5 ``LOG_OVERFLOW``; 6
       ``COUNTER_SAT``
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x050
     - ``LAST_STATUS``
     - RO
     - 0
     - 15:0 line number; 31:16 flags of the last end-of-line beat sent
   * - 0x054
     - ``LAST_INFO``
     - RO
     - 0
     - 14:0 data beats delivered
   * - 0x060 - 0x07C
     - ``LAST_SAT_LO/HI``, ``LAST_STUCK_LO/HI``, ``LAST_MIS_LO/HI``,
       ``LAST_EXCL_LO/HI``
     - RO
     - 0
     - channel masks over all channels of the last line whose window closed
   * - 0x080
     - ``ERRLOG_POP``
     - RO, read pops
     - 0
     - 15:0 line number; 29:16 flags 13:0 of the entry; 31 entry valid
   * - 0x084
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - 4:0 entries held; 8 overflow; 31:16 entries lost
   * - 0x088
     - ``CURRENT``
     - RO
     - 0
     - 15:0 next line number; 18:16 fetch state (0 idle, 1 fetching, 2 good,
       3 draining)
   * - 0x08C
     - ``COUNTER_CLEAR``
     - WO
     - 0
     - write 1 to bit 0 clears all counters; write 1 to bit 1 empties the
       error log and clears its overflow flag and lost count (reads 0)
   * - 0x090 - 0x0CC
     - counters
     - RO
     - 0
     - ``CNT_LINES``, ``CNT_DAMAGED``, then one per flag 0 to 13 in bit order
       (``CNT_TABLE_CRC`` at 0x098 to ``CNT_TX_SKIPPED`` at 0x0CC)
   * - 0x100 - 0x1FC
     - ``COEF[64]``
     - RW shadow
     - identity
     - 13:0 coefficient ``h[phase][tap]`` at offset ``0x100 + 4*(4*phase+tap)``

``STATUS.BUSY`` falls no later than 64 cycles after the last end-of-line beat
has left the block, once no table fetch runs.

Shadow registers are copied at the points given in the frames section and for
``COEF`` at the first swap of a valid line after ``COEF_COMMIT``. Reading a
shadow register returns the shadow value. The coefficient switch of a swap is
in phase 0 of the sample period after the swap period. A ``COEF_COMMIT`` whose
access phase is in that cycle or later waits for the next swap, and the swap it
missed keeps the bank of any earlier commit. ``OUT_SHIFT`` and ``CH_ENABLE``
are taken in the same cycle.

The register file registers every end-of-line beat at its handshake on the
stream port and acts on it in the next cycle (its event cycle). Counters, log,
``LAST_STATUS`` and interrupt status read the new values from the cycle after
that. Each beat is counted in ``CNT_LINES`` and in the counter of
each of its flags, and a beat with any flag is also counted in
``CNT_DAMAGED``. ``CNT_TX_SKIPPED`` (0x0CC) therefore counts the end-of-line
beats of lines whose trigger was marked by ``trig_skip_i``, and the offsets
0x0D0 to 0x0FC stay unmapped. The counters saturate at 0xFFFFFFFF and never wrap. A counter
clear in the same cycle as a counted beat leaves that counter at 1.

An error log entry is written for every damaged line. The log holds 16
entries. A damaged line that finds it full is lost, which sets the overflow
flag and adds one to the lost count (saturating at 0xFFFF). A pop in the same
cycle as a new entry is taken first, so a full log still accepts the entry. A
log clear in the same cycle as a new entry leaves just that entry.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Set by
   * - 0 ``LINE_DONE``
     - every end-of-line beat
   * - 1 ``LINE_DAMAGED``
     - an end-of-line beat with any flag. ``TX_SKIPPED`` raises this bit
       and no bit of its own
   * - 2 ``TABLE_ERROR``
     - an end-of-line beat with ``TABLE_CRC``, ``TABLE_AXI`` or
       ``TABLE_FORMAT``
   * - 3 ``MISSING_TRIGGER``
     - an end-of-line beat with ``MISSING_TRIGGER``
   * - 4 ``TRUNCATED``
     - an end-of-line beat with ``TRUNCATED``
   * - 5 ``LOG_OVERFLOW``
     - a damaged line lost because the error log was full
   * - 6 ``COUNTER_SAT``
     - a counter stepping to 0xFFFFFFFF

Interrupt status bits are cleared by writing 1. An event in the same cycle as
the access phase of the clear of its bit leaves the bit set. ``irq_o`` is high
when any enabled status bit is set and changes in the same cycle as those
bits.
