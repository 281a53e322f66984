Nagoya-BF I/Q and color-flow processor interface specification
==============================================================

The I/Q and color-flow processor takes the beamformed RF lines of the receive
beamformer and turns them into baseband data for display. Each line is mixed
down to baseband, low-pass filtered and decimated. A B-mode line leaves as
its decimated I/Q samples. A color-flow line is one member of an ensemble of
lines fired at the same position, and from the whole ensemble the block
estimates, per depth, the lag-one autocorrelation (the Kasai estimator): the
mean Doppler phase per line, the echo power and the magnitude of the
correlation. This document specifies everything that can be seen at the
ports and registers of ``nbf_flow_top``. A reference model written from it
must give the same output beats, bit for bit and in the same order.

.. list-table:: Parameters and constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``NBEAM``
     - 4
     - beam lanes (reduced builds use 1 or 2)
   * - ``MAX_BEATS``
     - 16384
     - data beats of an input line that are processed
   * - ``LINE_GAP``
     - 32
     - cycles from one line's end-of-line beat to the next line's first beat
       inside the block
   * - ``IN_FIFO``
     - 8
     - input FIFO depth in beats
   * - ``OUT_FIFO``
     - 64
     - output FIFO depth in beats
   * - ``MAX_LENGTH``
     - 512
     - largest color window in decimated samples

Clock and reset
---------------

The block has one clock ``clk_i`` at 96 MHz and one active-low reset
``rst_ni``, which may change at any time. Inside the block ``rst_ni`` is
sampled by two flops and retimed by one more flop at the entry of every unit,
so the internal reset is asserted on the third rising edge of ``clk_i`` after
``rst_ni`` falls and ends on the third rising edge after it rises, on the same
edge in every unit. Both reach the ports on a clock edge, so a source, a sink
or an APB master that keeps running while the block is reset alone sees no
port change between edges. The cycle after the release edge is the first
cycle out of reset. Reset clears every control register, both FIFOs and the
register file to the values given below.

When ``rst_ni`` falls in cycle ``f``, the block runs on normally through cycle
``f + 2``, and from cycle ``f + 3`` until the internal reset ends:

- ``s_axis_tready_o`` is low, so no input beat is taken,
- ``m_axis_tvalid_o`` is low, and with it ``m_axis_tlast_o`` and
  ``m_axis_tuser_o``, so no output beat is offered,
- ``pready_o`` is low and ``prdata_o`` and ``pslverr_o`` are 0, so an APB
  access whose access phase falls in the reset is held in wait states until
  the internal reset ends and then completes normally,
- ``irq_o`` is low.

A fall close to an edge can be taken one cycle later. The clock must run
while ``rst_ni`` is low, and ``rst_ni`` must stay low for at least two
cycles. After power-up the outputs are undefined until the third rising edge
with ``rst_ni`` low.

The block is often reset while its source keeps streaming. Beats in the
input FIFO and every line in flight are then lost without a record, and the
block does not know where the next line begins. After the reset it therefore
discards the input up to and including the first end-of-line beat, counts
that as one discarded line, and takes the line boundary and the line number
from that beat (see Alignment).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``clk_i``
     - in
     - 1
     - 96 MHz clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``
     - in, out
     - 1
     - input stream handshake
   * - ``s_axis_tdata_i``
     - in
     - 64
     - data beat: beam ``b`` in bits ``16b+15:16b``; end-of-line beat: the
       receive beamformer's status word
   * - ``s_axis_tuser_i``
     - in
     - 8
     - bit 0 ``EOL``, other bits ignored
   * - ``s_axis_tlast_i``
     - in
     - 1
     - ignored
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1
     - output stream handshake
   * - ``m_axis_tdata_o``
     - out
     - 64
     - data beat or end-of-line beat, see Output stream
   * - ``m_axis_tuser_o``
     - out
     - 8
     - bit 0 ``EOL``, bit 1 ``KIND`` (0 I/Q line, 1 flow line), bits 7:2 zero
   * - ``m_axis_tlast_o``
     - out
     - 1
     - high on end-of-line beats only
   * - ``irq_o``
     - out
     - 1
     - interrupt, level, active high
   * - APB4 slave
     - in, out
     -
     - ``psel_i``, ``penable_i``, ``pwrite_i``, ``paddr_i`` (12),
       ``pwdata_i`` (32), ``pstrb_i`` (4), ``pprot_i`` (3, ignored),
       ``prdata_o`` (32), ``pready_o``, ``pslverr_o``

Input stream
------------

The input is the output stream of the receive beamformer as given in the
Nagoya-BF interface specification, section Output stream. A line is a run of
data beats followed by one end-of-line beat. A beat with ``tuser`` bit 0 set
is an end-of-line beat, whatever ``tlast`` is. The block uses its bits 15:0
(line number) and 47:32 (line flags) and ignores the rest. Every other beat
is a data beat, and its beam ``b`` sample is the two's complement value in
bits ``16b+15:16b``. Lanes at or above the committed beam count are ignored.

``s_axis_tready_o`` is high whenever the input FIFO has room. The block takes
beats from that FIFO at most one every two cycles, so its sustained rate is
one beat per sample period of the receive beamformer. A beat waits in the
FIFO beyond that in two cases only:

- the output FIFO lacks the room for the beats this beat will produce (see
  Flow control), or
- the beat is the first of a processed line, and fewer than ``LINE_GAP`` = 32
  cycles have passed since the block took the previous end-of-line beat,
  since ``CTRL.ENABLE`` changed or since a commit applied while the block was
  not running.

The second rule gives every unit the time to finish a line before the next
begins. The receive beamformer leaves at least 17 sample periods between the
last data beat of one line and the first data beat of the next, so its stream
falls at most a few beats behind, which the 8-beat input FIFO absorbs.
Discarded lines are never held. Data beats beyond ``MAX_BEATS`` = 16,384 in
one line are taken and dropped, and the line gets ``LONG_LINE``.

Lines and frames
----------------

Frame
~~~~~

The block works on a repeating frame of ``F = IQ_LINES + PACKETS * ENSEMBLE``
lines. Positions 0 to ``IQ_LINES - 1`` are I/Q lines. The next ``PACKETS``
runs of ``ENSEMBLE`` lines are the packets, and a line at position ``p >=
IQ_LINES`` is member ``(p - IQ_LINES) mod ENSEMBLE`` of packet ``(p -
IQ_LINES) / ENSEMBLE``. A line's role is that of its position. Take a frame
of 64 I/Q lines and 8 packets of 12 members as an example. Then ``F`` is 160,
position 70 is member 6 of packet 0, and position 159 is member 11 of packet
7, the last line of the frame.

The block keeps the position of the next line. Every processed line takes
that position, and at the line's end-of-line beat the position steps to
``(p + 1) mod F``, or further after a gap in the line numbers (see Line
numbers).

Every processed line gives exactly one output line, except a flow member that
is not the last of its packet, which gives none. A packet gives one flow line
with its last member. Output lines leave in the order of the input lines.
A discarded line gives nothing.

Alignment
~~~~~~~~~

``FRAME_ORIGIN`` is the number of a line at position 0. The line after an
end-of-line beat numbered ``n`` is at position ::

   ((n + 1 - FRAME_ORIGIN) mod 65536) mod F

The block aligns in two cases. After a reset it discards the input up to and
including the first end-of-line beat (see Clock and reset). After
``CTRL.ENABLE`` is set it starts with the first line that begins after that,
and a line already begun when ``ENABLE`` is set is discarded to its end. With
``CTRL.CHECK_NUMBERS`` set, the first processed line takes its position from
the number of the end-of-line beat before it, by the formula above. With
``CHECK_NUMBERS`` clear it takes position 0, and the source must then be
between frames when ``ENABLE`` is set. A line can begin only after an
end-of-line beat has been seen since reset (``STATUS.ALIGNED``). From there on
the position counter runs.

For example, with a frame of 128 I/Q lines and ``FRAME_ORIGIN`` 0, a reset
in the middle of line 1000 discards the rest of it. Its end-of-line beat
(1000) sets ``ALIGNED``. When software sets ``ENABLE`` while line 1001 is
still running, that line is discarded as well, and line 1002 is processed at
position 1002 mod 128 = 106. Note that the formula starts again at the wrap of
the 16-bit line number unless ``F`` divides 65536. Only an alignment uses it,
because the running position counter never looks at the numbers.

Line numbers
~~~~~~~~~~~~

With ``CHECK_NUMBERS`` set the block checks the number of every processed
end-of-line beat against the number of the end-of-line beat before it,
processed or discarded. A number ``n`` that is not the previous number plus
one (mod 65536) is a gap of ``g = (n - previous - 1) mod 65536`` missing lines.
The line itself was already processed in the role of its predicted position
``p``. It gets ``LINE_GAP``, and the next position becomes ::

   (p + 1 + g) mod F

which is where the numbers say the next line is. With ``CHECK_NUMBERS``
clear no number is checked.

Packets
~~~~~~~

The members of a packet are taken as the ensemble ``k = 0, 1, ...`` in the
order the block processes them, counted from the first member the packet
processes. That member starts the packet's sums afresh, whatever its member
index. The packet gives its flow line with its last member (member
``ENSEMBLE - 1``), and only if that member is processed. A packet that has
processed at least one member and is left before its last member gives no
flow line and is counted in ``CNT_LOST_PACKETS``. This happens when a gap
moves the position out of it, and when ``ENABLE`` is cleared while it is open.
Packets that lost every member to a gap are not counted.

A packet is damaged (``PACKET_DAMAGED`` on its flow line) when it missed a
member or a gap touched it. A gap touches two packets: the one in which the
gap line was processed, and the one inside which the new position lands (at a
member other than 0). They are the same packet when the gap line was member
``i`` and ``i + 1 + g < ENSEMBLE``, and the packet then goes on with the
members after the gap. A larger gap always leaves the packet, even when the
new position comes back to the same packet of a later frame. A packet also
misses members when the first line after an alignment lands inside it at a
member other than 0.

A flow member whose upstream flags have a bit of ``INVALID_MASK`` set is
processed like any other, and its packet's flow line gets
``MEMBER_INVALID``. An I/Q line with
such flags is processed and passes the upstream flags on unchanged.

Each member covers ``C = min(FLOW_LENGTH, max(0, M - FLOW_START))`` depths,
where ``M`` is its number of decimated samples (see I/Q processing). A member
updates only the depths it covers. The flow line carries the depths
``j < K``, where ``K`` is the smallest ``C`` of the packet's processed
members, the last included. When ``K < FLOW_LENGTH`` the flow line gets
``SHORT_MEMBER``. For example, a line cut by the receive beamformer to 300
samples, with ``D = 4``, ``FLOW_START`` 50 and ``FLOW_LENGTH`` 100, covers
``75 - 50 = 25`` depths, so its packet's flow line has 25 depths.

Enable and disable
~~~~~~~~~~~~~~~~~~

While ``ENABLE`` is clear the block takes the input and discards it, and
counts every discarded line when its end-of-line beat is taken. It still
reads the line numbers, so it stays aligned. Clearing ``ENABLE`` takes effect
at the next line boundary: a line that has begun is processed to its end and
gives its output line, and the block stops running after it. A packet left
open at that point is lost. ``STATUS.IDLE`` is set once the block has stopped
and every beat of the last processed line has left the output stream (see
Register access timing).

Commits
~~~~~~~

Every frame setting and the FIR bank are shadowed. Software writes the
shadow registers and sets ``CTRL.COMMIT``. The commit is checked at once
against the rules in the table below. An illegal commit is rejected whole:
nothing is copied, ``STATUS.COMMIT_ERROR`` and the ``COMMIT_REJECTED``
interrupt are set and ``CNT_REJECTED`` counts it. A legal commit sets
``STATUS.COMMIT_PENDING`` and clears ``COMMIT_ERROR``. From then on until it
applies, writes to the shadow registers and the FIR bank are refused with
``pslverr_o``, and a further ``COMMIT`` is ignored, so the settings that
apply are exactly those that were checked.

A pending commit applies

- at once when the block is idle (``STATUS.IDLE``),
- otherwise at the next frame start, between the end of the line before
  position 0 and the beginning of the line at position 0, so that this line
  and all after it run with the new settings.

A commit while the block is running but ``ENABLE`` is clear waits for idle.
When it applies, the shadow values are copied, ``COMMIT_PENDING`` is cleared
and the ``COMMIT_APPLIED`` interrupt is set. Each line keeps the settings it
began with to its end, and its output line too. The position counter keeps
its value through a commit at a frame start (0), and ``FRAME_ORIGIN`` is used
only at the next alignment. Out of reset the committed set holds the reset
values of the registers.

.. list-table:: Commit rules (a commit that breaks any is rejected)
   :header-rows: 1

   * - Setting
     - Legal values
   * - ``BEAMS``
     - 1, 2 or 4, and at most ``NBEAM``
   * - ``DECIMATION``
     - 2, 4 or 8
   * - ``ENSEMBLE``
     - 2 to 16, and at least ``WALL_TAPS + 1``
   * - ``WALL_TAPS``
     - 1, 2 or 3
   * - ``WALL_COEF``
     - the sum of ``|c_k|`` over the used taps ``k < WALL_TAPS`` at most 4
   * - ``FLOW_LENGTH``
     - 1 to 512
   * - ``FLOW_START + FLOW_LENGTH``
     - at most 8192
   * - ``RANGE_AVG``
     - 1, 2, 4 or 8
   * - ``F = IQ_LINES + PACKETS * ENSEMBLE``
     - at least 1

I/Q processing
--------------

Every processed line goes through the same mixer and decimator. Take a line
of ``L`` data beats (``L <= MAX_BEATS``), input samples ``x_b[i]``, ``i = 0 ..
L-1``, for each beam ``b`` in use, with ``D = DECIMATION``.

Mixer
~~~~~

The phase of sample ``i`` is ``phi[i] = (i * DEMOD_FREQ) mod 2^24``, so it is
0 at every line's first data beat. The demodulation frequency is
``DEMOD_FREQ / 2^24`` times the input sample rate. At 48 MS/s, 5 MHz is
``DEMOD_FREQ`` 1,747,627. The table index is ::

   t = ((phi + 2048) mod 2^24) >> 12        (12 bits, rounded phase)

and with ``q = t >> 10`` (quadrant) and ``r = t mod 1024`` the sine and
cosine are taken from the quarter-wave table ``S[u] = floor(32767 * sin(2 pi
u / 4096) + 1/2)``, ``u = 0 .. 1024``, evaluated in double precision.

.. list-table::
   :header-rows: 1

   * - ``q``
     - ``sin``
     - ``cos``
   * - 0
     - ``S[r]``
     - ``S[1024 - r]``
   * - 1
     - ``S[1024 - r]``
     - ``-S[r]``
   * - 2
     - ``-S[r]``
     - ``-S[1024 - r]``
   * - 3
     - ``-S[1024 - r]``
     - ``S[r]``

The products are exact. ``Q`` is formed from the negated product before the
rounding, which matters at ties. ::

   I[i] = (x[i] * cos + 2^14) >>> 15
   Q[i] = (-(x[i] * sin) + 2^14) >>> 15

``>>>`` is an arithmetic shift (floor). Because the table never exceeds 32767
in magnitude, ``I`` and ``Q`` always lie in -32767 .. 32767, and the mixer
cannot saturate.

Decimator
~~~~~~~~~

``I`` and ``Q`` are filtered separately by the same low-pass filter of
``8D`` taps, ``h[k]`` = FIR bank entry ``k`` (16-bit two's complement,
``k = 0 .. 8D-1``; entries from ``8D`` up are unused). The line gives
``M = ceil(L / D)`` outputs, ``m = 0 .. M-1``, with ::

   acc[m] = sum over k = 0 .. 8D-1 of h[k] * I[m*D + 4*D - 1 - k]
   I_out[m] = sat16((acc[m] + 2^14) >>> 15)

and the same for ``Q``, where samples with an index outside ``0 .. L-1``
count as zero. The sum is exact and fits 37 bits signed. ``sat16`` limits to
-32768 .. 32767, and a saturation of any output of a beam in use sets
``IQ_SAT`` on the line. With a symmetric filter, output ``m`` is centered
half a sample before input ``m*D``. A line of 0 data beats has no output.
Output ``m`` needs input ``m*D + 4*D - 1``, so the last outputs of a line
(at most 4) are completed by its end-of-line beat.

I/Q line
~~~~~~~~

An I/Q line gives, for each output ``m``, ``ceil(B/2)`` data beats with
``B = BEAMS``, then its end-of-line beat.

.. list-table:: I/Q data beat, beam pair ``(e, e+1)`` with ``e`` = 0 then 2
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - ``I_out`` of beam ``e``
   * - 31:16
     - ``Q_out`` of beam ``e``
   * - 47:32
     - ``I_out`` of beam ``e+1``
   * - 63:48
     - ``Q_out`` of beam ``e+1``

With one beam, bits 63:32 are zero. An I/Q line of ``L`` data beats therefore
has ``ceil(B/2) * ceil(L/D)`` data beats.

Flow processing
---------------

Window and ensemble
~~~~~~~~~~~~~~~~~~~

The color window covers the decimated outputs ``m = FLOW_START + j`` for
depths ``j = 0 .. FLOW_LENGTH - 1``. For each beam in use and each depth, the
block keeps the wall filter history and the sums of the packet in an entry of
its ensemble memory. A member ``k`` (see Packets) with the complex decimated
sample ``x`` (real part ``I_out[m]``, imaginary part ``Q_out[m]``) at depth
``j`` updates the entry as follows,
with ``T = WALL_TAPS`` and ``c0``, ``c1``, ``c2`` the 3-bit two's complement
``WALL_COEF`` values (-4 to 3, taps at or above ``T`` count as 0).

#. When ``k = 0``, the entry is taken as all zero.
#. ``y = c0 * x + c1 * x1 + c2 * x2``, separately for the real and imaginary
   parts, where ``x1`` and ``x2`` are the previous two samples in the entry.
   Each part is exact in 19 bits signed.
#. When ``k >= T - 1``: ``R0 = R0 + yI^2 + yQ^2``.
#. When ``k >= T``, with ``y1`` the previous ``y`` in the entry:
   ``R1re = R1re + yI * y1I + yQ * y1Q`` and
   ``R1im = R1im + yQ * y1I - yI * y1Q``, which is ``R1 += y * conj(y1)``.
#. ``x2 = x1``, ``x1 = x``, ``y1 = y``.

``R0`` is 40 bits unsigned and saturates at 2^40 - 1. ``R1re`` and ``R1im``
are 40 bits signed and saturate at -2^39 and 2^39 - 1. A saturation sets the
entry's ``SAT`` bit, which stays set for the packet. With at most 16 members
and ``sum |c_k| <= 4`` no sum can reach its limit, so the rule only fixes the
behaviour. The sums are totals over the ensemble, not means.

.. list-table:: Ensemble memory entry (256 bits, one per depth and beam)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0, 31:16
     - ``x1`` I, Q
   * - 47:32, 63:48
     - ``x2`` I, Q
   * - 82:64, 101:83
     - ``y1`` I, Q (19 bits each)
   * - 141:102
     - ``R0``
   * - 181:142
     - ``R1re``
   * - 221:182
     - ``R1im``
   * - 222
     - ``SAT``
   * - 255:223
     - 0

The entry layout is internal. It is given here because memory tests and the
design use it.

Estimates
~~~~~~~~~

During the last member, the final sums of depth ``j`` (after its update) go
to the estimator, for ``j < K``. Every step below is integer arithmetic.

*Range average.* With ``W = RANGE_AVG = 2^w``, the sums of the depths
``j - W + 1 .. j`` are added exactly, depths below 0 counting as zero::

   A0 = sum R0        (43 bits unsigned)
   A1re = sum R1re    (43 bits signed)
   A1im = sum R1im    (43 bits signed)

The depth's saturation flag is the OR of the ``SAT`` bits of the same depths.

*Log2.* For an unsigned value ``v``, ``LOG(v)`` is an unsigned 8.8 number.
``LOG(0) = 0``. Otherwise, with ``e`` the bit position of the leading one of
``v`` and ``f`` the 6 bits below it (``f = (v >> (e - 6)) mod 64`` for
``e >= 6``, ``f = (v << (6 - e)) mod 64`` below, so the bits further down are
dropped) ::

   LOG(v) = 256 * e + G[f],   G[f] = floor(256 * log2(1 + f/64) + 1/2)

``G`` runs from 0 to 253.

*Power.* ``log_r0 = max(0, LOG(A0) - 256 * w)`` in 16 bits unsigned, the log2
of the average over the ``W`` depths.

*Normalization.* With ``a = max(|A1re|, |A1im|)``: when ``a = 0`` the phase
and ``log_r1`` are 0. Otherwise let ``e`` be the position of the leading one
of ``a`` and ``s = e - 21``. Both parts are shifted by the same amount, right
by ``s`` with an arithmetic shift (floor) when ``s > 0``, left by ``-s``
otherwise, which gives ``X0`` and ``Y0`` with the larger magnitude in
``2^21 .. 2^22``.

*CORDIC.* The angle ``Z`` is 20 bits in units of 2^-20 turn and wraps.
``X`` and ``Y`` are 26 bits signed and never overflow.

#. When ``X0 < 0``: ``X = -X0``, ``Y = -Y0``, ``Z = 2^19`` (half a turn).
   Otherwise ``X = X0``, ``Y = Y0``, ``Z = 0``.
#. For ``i = 0 .. 13``, when ``Y >= 0``:
   ``X, Y, Z = X + (Y >>> i), Y - (X >>> i), Z + ATAN[i]``, and otherwise
   ``X, Y, Z = X - (Y >>> i), Y + (X >>> i), Z - ATAN[i]``, all from the
   values before the step. ``ATAN[i] = floor(atan(2^-i) / (2 pi) * 2^20 +
   1/2)``, which is 131072, 77376, 40884, 20753, 10417, 5213, 2607, 1304,
   652, 326, 163, 81, 41, 20.
#. ``phase`` is bits 19:4 of ``(Z + 8) mod 2^20``, 16 bits signed, a full turn
   being 2^16. It is the angle of ``R1``, positive when ``R1im > 0``.
#. ``log_r1 = max(0, LOG(X) - 184 + 256 * s - 256 * w)`` in 16 bits unsigned,
   from the final ``X``. The constant 184 is
   ``floor(256 * log2(1.6467602540) + 1/2)``, the gain of the 14 iterations.

*Threshold.* ``BELOW_THRESHOLD`` is set when ``log_r0 < FLOW_THRESHOLD``
(unsigned).

The phase is within 2^-10 turn, and both logs within 1/16, of the
double-precision values of the same sums, for averages of at least 1.

Flow line
~~~~~~~~~

A flow line gives, for each depth ``j = 0 .. K-1``, one data beat per beam in
use, beam 0 first, then its end-of-line beat. It has ``B * K`` data beats.

.. list-table:: Flow data beat
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - ``phase``
   * - 31:16
     - ``log_r0``
   * - 47:32
     - ``log_r1``
   * - 48
     - ``BELOW_THRESHOLD``
   * - 49
     - ``SAT``, a saturated sum in the depths averaged
   * - 63:50
     - 0

Output stream
-------------

Every output line is its data beats followed by one end-of-line beat.
``m_axis_tuser_o`` bit 1 gives the line's kind on every beat of the line,
bit 0 marks the end-of-line beat, and ``m_axis_tlast_o`` is high on it. While
``m_axis_tvalid_o`` is low, ``m_axis_tlast_o`` and ``m_axis_tuser_o`` are
low, also right after reset, and ``m_axis_tdata_o`` is undefined.

.. list-table:: End-of-line beat (``tdata``)
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - input line number (of the last member for a flow line)
   * - 31:16
     - data beats of the output line
   * - 47:32
     - upstream flags, as received (the OR over the processed members for a
       flow line)
   * - 63:48
     - block flags

.. list-table:: Block flags
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - ``LINE_GAP``
     - the line (or a processed member) came after a gap in the line numbers
   * - 1
     - ``LONG_LINE``
     - the line (or a processed member) had more than 16,384 data beats
   * - 2
     - ``IQ_SAT``
     - a decimator output of the line (or of a processed member) saturated
   * - 3
     - ``FLOW_SAT``
     - a data beat of the flow line has ``SAT``
   * - 4
     - ``MEMBER_INVALID``
     - a processed member had an upstream flag in ``INVALID_MASK``
   * - 5
     - ``SHORT_MEMBER``
     - the flow line has fewer than ``FLOW_LENGTH`` depths
   * - 6
     - ``PACKET_DAMAGED``
     - the packet missed a member or a gap touched it

Bits 15:7 are 0, and bits 4 to 6 and ``FLOW_SAT`` are only set on flow
lines. A line with any upstream or block flag is damaged. A flow line with
no flag is bit-exact to the rules above, and so is an I/Q line with no block
flag.

Flow control
~~~~~~~~~~~~

The block never drops a beat. It takes an input beat only when the output
FIFO's free entries, less the beats owed by input beats already taken, cover
every beat this input beat can still produce: its share of the decimated
outputs it completes and, for an end-of-line beat, the line's remaining
outputs and the end-of-line beat itself. A flow member that is not last owes
nothing. No input beat owes more than 17 beats, so a short or last member
never waits for room the FIFO cannot give. When ``m_axis_tready_i`` is low
the output FIFO fills, then the input FIFO, and then ``s_axis_tready_o``
falls.

Latency
~~~~~~~

The I/Q branch is delayed to the latency of the flow branch, so lines never
overtake each other. With ``m_axis_tready_i`` high and the input not held,
every output beat is offered within 128 cycles of the input beat that
completes it (the end-of-line beat for the last outputs of a line and for the
end-of-line beat). Only the beats and their order are specified, not the
exact cycles.

Special cases
-------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - input line with a flag in ``INVALID_MASK``
     - I/Q line processed, upstream flags passed on; flow member processed,
       ``MEMBER_INVALID`` on its packet's flow line
   * - line number not the previous plus one
     - ``LINE_GAP``, processed in its predicted role, position moved by the
       missing lines, packets touched damaged, a packet left open lost
   * - member shorter than the window end
     - only its depths updated, flow line of ``K`` depths with
       ``SHORT_MEMBER``
   * - line of 0 data beats
     - I/Q line of 0 data beats; as a member it covers no depth
   * - more than 16,384 data beats
     - the rest dropped, ``LONG_LINE``
   * - saturation
     - ``IQ_SAT`` or ``FLOW_SAT``, processing goes on
   * - output backpressure
     - input held, nothing dropped
   * - illegal commit
     - rejected whole, ``COMMIT_ERROR``, old settings stay
   * - ``ENABLE`` cleared inside a packet
     - the line in progress ends normally, the packet is lost and counted
   * - reset of the block alone
     - streams idle from the third cycle after ``rst_ni`` falls, then discard
       through the first end-of-line beat and align from its number

Meetings in one cycle
---------------------

Writes to ``CTRL`` act from the cycle after their access phase. The block
takes the first beat of a line and applies a commit in cycles that the
testbench does not see, so the outcomes below are stated in terms of what
that cycle decides.

.. list-table::
   :header-rows: 1

   * - Meeting
     - Outcome
   * - a commit pending in the cycle the line at position 0 would begin
     - the commit applies first and the line begins one cycle later with the
       new settings. A commit written after that line has begun waits for
       the next frame start.
   * - ``ENABLE`` cleared, acting in the cycle an end-of-line beat is taken
     - that line is complete and gives its output. The block stops at once,
       and an open packet whose last member was not this line is lost.
   * - ``ENABLE`` cleared, acting in the cycle a line's first beat is taken
     - that line is discarded
   * - ``ENABLE`` set, acting in the cycle an end-of-line beat is taken
     - the ending line stays discarded (or processed, when it was), its
       number aligns the next line, and the next line is processed no
       earlier than 32 cycles later
   * - reset of the block alone at a line boundary
     - the block cannot tell, so the whole next line is discarded and
       counted, and its end-of-line beat aligns
   * - an end-of-line beat taken in the cycle the output FIFO fills
     - it is taken only when the free entries of that cycle, less the beats
       owed, cover its own tail. Otherwise it waits in the input FIFO. No
       beat is lost.
   * - ``COMMIT`` and ``ENABLE`` set in one write while idle
     - the commit applies first, and the first line runs with it

APB4 register file
------------------

The access rules are those of the receive beamformer. Out of reset every
access completes in its first access phase (``pready_o`` high with
``penable_i``). ``pslverr_o`` is set for an unmapped address, for a write to
a read-only register and for a write to a shadow register or the FIR bank
while a commit is pending, and such a write changes nothing. Byte lanes with
``pstrb_i`` low are not written. Address bits 1:0 are ignored. A read
returns the value the register held in the cycle before the access phase
completes, which is the setup phase. Write-1 bits of ``CTRL`` act only where
their byte lane is written. Unused bits read 0.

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
     - 0x4E42464C
     -
   * - 0x004
     - ``VERSION``
     - RO
     - 0x00010000
     -
   * - 0x008
     - ``CTRL``
     - RW
     - 0x4
     - 0 ``ENABLE``; 1 ``COMMIT`` (write 1, reads 0); 2 ``CHECK_NUMBERS``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x1
     - 0 ``IDLE``; 1 ``RUNNING`` (lines are processed); 2
       ``COMMIT_PENDING``; 3 ``ALIGNED`` (an end-of-line beat was taken
       since reset); 4 ``COMMIT_ERROR`` (the last commit was rejected)
   * - 0x010
     - ``BEAMS``
     - RW shadow
     - 4
     - 2:0 beams in use, 1, 2 or 4. The reset value is ``NBEAM``, so 4 in
       the product.
   * - 0x014
     - ``DECIMATION``
     - RW shadow
     - 4
     - 3:0 ``D``, 2, 4 or 8
   * - 0x018
     - ``DEMOD_FREQ``
     - RW shadow
     - 0
     - 23:0 phase step per input sample in 2^-24 turn
   * - 0x01C
     - ``IQ_LINES``
     - RW shadow
     - 1
     - 11:0 I/Q lines per frame
   * - 0x020
     - ``PACKETS``
     - RW shadow
     - 0
     - 7:0 packets per frame
   * - 0x024
     - ``ENSEMBLE``
     - RW shadow
     - 8
     - 4:0 members per packet, 2 to 16
   * - 0x028
     - ``WALL_TAPS``
     - RW shadow
     - 2
     - 1:0 taps, 1 to 3
   * - 0x02C
     - ``WALL_COEF``
     - RW shadow
     - 0x071
     - 2:0 ``c0``; 6:4 ``c1``; 10:8 ``c2``, two's complement
   * - 0x030
     - ``FLOW_START``
     - RW shadow
     - 0
     - 12:0 first decimated sample of the window
   * - 0x034
     - ``FLOW_LENGTH``
     - RW shadow
     - 256
     - 9:0 depths, 1 to 512
   * - 0x038
     - ``RANGE_AVG``
     - RW shadow
     - 1
     - 3:0 ``W``, 1, 2, 4 or 8
   * - 0x03C
     - ``FLOW_THRESHOLD``
     - RW shadow
     - 0
     - 15:0 power threshold, unsigned 8.8
   * - 0x040
     - ``INVALID_MASK``
     - RW shadow
     - 0x20DF
     - 15:0 upstream flags that make a flow member invalid
   * - 0x044
     - ``FRAME_ORIGIN``
     - RW shadow
     - 0
     - 15:0 number of a line at position 0
   * - 0x050
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - see interrupt events
   * - 0x054
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x060
     - ``LAST_LINE``
     - RO
     - 0
     - 15:0 line number; 31:16 data beats of the last output line
   * - 0x064
     - ``LAST_FLAGS``
     - RO
     - 0
     - 15:0 upstream flags; 31:16 block flags of the last output line
   * - 0x068
     - ``LAST_INFO``
     - RO
     - 0
     - 0 kind (1 flow); 31 valid (an output line was taken since reset)
   * - 0x06C
     - ``CURRENT``
     - RO
     - 0
     - 12:0 position of the next line. While the block is not running, the
       position that the next line number gives (see Alignment) when
       ``CHECK_NUMBERS`` is set, and 0 when it is clear or before the first
       end-of-line beat after a reset; 31:16 number of the last end-of-line
       beat taken from the input
   * - 0x080
     - ``ERRLOG_HEAD``
     - RO
     - 0
     - 15:0 line number; 16 kind of the oldest entry; 31 entry valid (no
       pop)
   * - 0x084
     - ``ERRLOG_POP``
     - RO, read pops
     - 0
     - 15:0 upstream flags; 22:16 block flags 6:0 of the oldest entry; 31
       entry valid
   * - 0x088
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - 3:0 entries held; 8 overflow; 31:16 entries lost
   * - 0x08C
     - ``COUNTER_CLEAR``
     - WO
     - 0
     - write 1 to bit 0 clears all counters; write 1 to bit 1 empties the
       error log and clears its overflow flag and lost count (reads 0)
   * - 0x090 - 0x0AC
     - counters
     - RO
     - 0
     - ``CNT_INPUT_LINES``, ``CNT_IQ_LINES``, ``CNT_FLOW_LINES``,
       ``CNT_DAMAGED``, ``CNT_GAPS``, ``CNT_DISCARDED``,
       ``CNT_LOST_PACKETS``, ``CNT_REJECTED``, 4 bytes apart
   * - 0x100 - 0x1FC
     - ``COEF[64]``
     - RW shadow
     - 0
     - 15:0 FIR bank entry ``h[k]`` at ``0x100 + 4k``, two's complement

Reading a shadow register returns the shadow value. The committed set cannot
be read. A value that a field cannot hold (for example ``BEAMS`` 3) is
stored as written and rejected at the commit.

Counters and log
~~~~~~~~~~~~~~~~

.. list-table:: Counters
   :header-rows: 1

   * - Counter
     - Counts
   * - ``CNT_INPUT_LINES``
     - end-of-line beats taken from the input, processed or discarded
   * - ``CNT_IQ_LINES``
     - I/Q end-of-line beats sent
   * - ``CNT_FLOW_LINES``
     - flow end-of-line beats sent
   * - ``CNT_DAMAGED``
     - end-of-line beats sent with any upstream or block flag
   * - ``CNT_GAPS``
     - processed lines found with a gap before them (one per gap, not per
       missing line)
   * - ``CNT_DISCARDED``
     - discarded input lines, the partial line after a reset included
   * - ``CNT_LOST_PACKETS``
     - packets left open without their last member
   * - ``CNT_REJECTED``
     - rejected commits

The counters saturate at 0xFFFFFFFF and never wrap. A counter clear in the
same cycle as a counted event leaves that counter at 1.

An error log entry is written for every damaged output line. The log holds 8
entries. A damaged line that finds it full is lost, which sets the overflow
flag and adds one to the lost count (saturating at 0xFFFF). A pop in the same
cycle as a new entry is taken first, so a full log still accepts the entry. A
log clear in the same cycle as a new entry leaves just that entry. Software
reads ``ERRLOG_HEAD`` before ``ERRLOG_POP``.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``LINE_DONE``
     - every end-of-line beat sent
   * - 1
     - ``LINE_DAMAGED``
     - an end-of-line beat sent with any flag
   * - 2
     - ``LINE_GAP``
     - a gap found in the input line numbers
   * - 3
     - ``PACKET_LOST``
     - a packet counted in ``CNT_LOST_PACKETS``
   * - 4
     - ``COMMIT_APPLIED``
     - a commit copied into the committed set
   * - 5
     - ``COMMIT_REJECTED``
     - a rejected commit
   * - 6
     - ``IDLE``
     - ``STATUS.IDLE`` rising
   * - 7
     - ``LOG_OVERFLOW``
     - a damaged line lost because the error log was full
   * - 8
     - ``COUNTER_SAT``
     - a counter stepping to 0xFFFFFFFF

Interrupt status bits are cleared by writing 1. An event in the same cycle
as the access phase of the clear of its bit leaves the bit set. ``irq_o`` is
high when any enabled status bit is set and changes in the same cycle as
those bits.

Register access timing
~~~~~~~~~~~~~~~~~~~~~~

A ``COMMIT`` write with its access phase in cycle ``w`` is checked in that
cycle. From cycle ``w + 1`` either ``COMMIT_PENDING`` or ``COMMIT_ERROR`` is
set, with ``CNT_REJECTED`` and ``COMMIT_REJECTED`` for a rejection, so a read
right after the write (setup phase ``w + 1``) sees the outcome. A commit
that finds the block idle applies in cycle ``w + 1``. ``COMMIT_PENDING`` is
then set in that cycle only, and ``COMMIT_APPLIED`` is set from cycle
``w + 2``.

The register file takes every end-of-line beat at its handshake on
``m_axis`` and acts on it in the next cycle (its event cycle). Counters, log,
``LAST_*`` and the interrupt status read the new values from the cycle after
that. Input-side events (a line taken, discarded or found after a gap, a
packet lost) and changes of ``STATUS`` and ``CURRENT`` are registered the same
way and read from the second cycle after the block acts on them. They come
in input order, before the output line they belong to leaves.

``STATUS.IDLE`` is set when all of these hold: the block has stopped
running, the end-of-line beat of the last processed line has been taken at
``m_axis``, and 64 cycles have passed since the block took that line's
input end-of-line beat. It reads 1 from the second cycle after that, and
falls when the first line after a new ``ENABLE`` begins.
