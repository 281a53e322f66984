Nagoya-BF transmit beamformer interface specification
=====================================================

The transmit beamformer drives the 64 high-voltage pulser channels of the
probe. For every transmit event each enabled element plays the event's
waveform after its own delay, and the block pulses the receive beamformer's
trigger. The events of a frame are described in memory, one descriptor per
event, which the block fetches over AXI4 and checks with a CRC-32 and a set of
format rules before it may drive anything. This document specifies everything
that can be seen at the ports and registers of ``nbf_tx_top``. A reference
model written from it must match the block in every cycle on every output.

The block never drives an element from a descriptor that failed a check, never
drives both polarities of an element at once, and stops driving a fixed number
of cycles after an inhibit.

.. list-table:: Parameters and constants
   :header-rows: 1

   * - Name
     - Value
     - Meaning
   * - ``NCH``
     - 64
     - elements (reduced builds use 16 or fewer)
   * - ``FireLatency``
     - 4
     - cycles from a slot start to the first level of an element with delay 0
   * - ``DescLatency``
     - 2
     - cycles from the last beat of a descriptor to the first slot start that
       can use it
   * - ``SyncLatency``
     - 3
     - cycles from a rising edge of ``sync_i`` to the slot start it allows
   * - ``InhibitLatency``
     - 4
     - cycles from a rising edge of ``inhibit_i`` to the first forced output
       cycle
   * - ``MIN_INTERVAL``
     - 256
     - shortest event interval in cycles

Cycle numbers below count rising edges of ``clk_i``. Cycle ``c`` is the clock
period that begins with edge ``c``. An input that changes in cycle ``c`` (after
edge ``c``) is first sampled by edge ``c + 1``.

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
   * - ``tx_pos_o``, ``tx_neg_o``, ``tx_clamp_o``
     - out
     - ``NCH`` each
     - pulser controls of each element, from flops, at most one high
   * - ``rx_trig_o``
     - out
     - 1
     - receive trigger, a one-cycle pulse from a flop
   * - ``rx_skip_o``
     - out
     - 1
     - high with ``rx_trig_o`` when the slot's event did not fire, low
       otherwise
   * - ``sample_i``
     - in
     - 1
     - ADC sample grid, high in every other cycle, same clock
   * - ``sync_i``
     - in
     - 1
     - external sync, asynchronous, rising edge, high and low for at least two
       ``clk_i`` cycles each
   * - ``inhibit_i``
     - in
     - 1
     - inhibit from the supply or thermal supervisor, asynchronous, level, high
       and low for at least two ``clk_i`` cycles each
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
   * - AXI4 read master
     - out, in
     -
     - ``m_axi_araddr_o`` (32), ``m_axi_arlen_o`` (8), ``m_axi_arsize_o``
       (3), ``m_axi_arburst_o`` (2), ``m_axi_arid_o`` (1),
       ``m_axi_arvalid_o``, ``m_axi_arready_i``, ``m_axi_rdata_i`` (64),
       ``m_axi_rresp_i`` (2), ``m_axi_rlast_i``, ``m_axi_rid_i`` (1),
       ``m_axi_rvalid_i``, ``m_axi_rready_o``

``sync_i`` and ``inhibit_i`` pass through two-flop synchronizers. In the
cycle numbers below they are taken to change just after a clock edge, as the
testbench drives them. A real asynchronous edge can land one cycle later.

Reset
-----

Inside the block ``rst_ni`` is sampled by two flops and retimed by one more
flop at the entry of every unit and of the ``sync_i`` and ``inhibit_i``
synchronizers, so the internal reset is asserted on the third rising edge of
``clk_i`` after ``rst_ni`` falls and ends on the third rising edge after it
rises, on the same edge everywhere. The receive beamformer and an APB master
that keep running while this block is reset alone therefore see its outputs
change only on clock edges. The pulser outputs are the exception. They drive
the high-voltage pulsers, not clocked logic, so their flops are cleared as
soon as ``rst_ni`` falls, without waiting for a clock, and leave reset with
the rest of the block.

.. list-table::
   :header-rows: 1

   * - Outputs
     - Low when ``rst_ni`` falls in cycle ``f``
   * - ``tx_pos_o``, ``tx_neg_o``, ``tx_clamp_o``
     - at once, within cycle ``f``
   * - ``rx_trig_o``, ``rx_skip_o``, ``irq_o``, ``m_axi_arvalid_o``,
       ``m_axi_rready_o``, ``pready_o`` (``prdata_o`` and ``pslverr_o`` 0)
     - from cycle ``f + 3``

All of them stay low until the internal reset ends, so no APB access
completes and no read is issued or accepted. Through cycle ``f + 2`` the rest
of the block runs on, and a receive trigger due in those cycles is still sent
although the pulse of its event may have been cut short. A fall close to an
edge can be taken one cycle later. The clock must run while ``rst_ni`` is
low, and ``rst_ni`` must stay low for at least two cycles. After power-up the
pulser outputs are low as soon as ``rst_ni`` is low, and the other outputs are
undefined until the third rising edge with ``rst_ni`` low.

When ``rst_ni`` rises in cycle ``r``, cycle ``r + 3`` is the first cycle out
of reset. In it ``m_axi_rready_o`` is high, an APB access phase completes
(also one held in wait states across the release), and the levels of
``sync_i`` and ``inhibit_i`` in it are the first the block takes. Their
synchronizers restart low, so a level that is high across the release counts
as a rising edge in cycle ``r + 3``. For example, ``inhibit_i`` held high
through a reset raises ``INHIBIT`` in ``IRQ_STATUS`` after the release.

Reset clears every register to the values in the register map, empties the
descriptor buffer and ends any frame. The AXI slave must be reset together
with the block. If it still delivers beats of a burst issued before the
reset, they are not accepted during the reset, and after it the event index
check rejects any stale descriptor that arrives in a new burst.

Pulser outputs
--------------

Each element has three outputs. The level of an element in a cycle is one
of the following.

.. list-table::
   :header-rows: 1

   * - Level
     - Code
     - ``tx_pos_o``
     - ``tx_neg_o``
     - ``tx_clamp_o``
   * - off
     - 0
     - 0
     - 0
     - 0
   * - positive
     - 1
     - 1
     - 0
     - 0
   * - negative
     - 2
     - 0
     - 1
     - 0
   * - clamp
     - 3
     - 0
     - 0
     - 1

An element is off outside its events. Positive and negative are never high
together, and a cycle at positive is never directly followed by a cycle at
negative or the other way round. The output stage enforces this whatever the
waveform player asks for, by showing off in place of the second level. A
descriptor that passed its checks never needs it.

Descriptor
----------

Descriptor ``k`` of a frame is 22 little-endian 64-bit words at
``FRAME_BASE + k * FRAME_STRIDE``. The format always has 64 element slots. A
build with ``NCH`` below 64 checks and CRCs every slot but ignores slots
``NCH`` to 63 otherwise.

.. list-table:: Descriptor words
   :header-rows: 1

   * - Word
     - Bits
     - Field
   * - 0
     - 15:0
     - tag, 0x5854
   * - 0
     - 31:16
     - event index, must equal ``k``
   * - 0
     - 37:32
     - step count, 1 to 32
   * - 0
     - 38
     - invert
   * - 0
     - 39
     - receive-trigger flag
   * - 0
     - 63:40
     - interval in cycles, 256 to 16,777,215
   * - 1 to 4
     - 8 per step
     - step ``i`` in byte ``i mod 8`` of word ``1 + i / 8``: bits 5:0 hold
       count (1 to 63), bits 7:6 level code
   * - 5 to 20
     - 16 per element
     - element ``e`` in bits ``16 * (e mod 4)`` upwards of word
       ``5 + e / 4``: bit 15 enable, bits 14:13 reserved, bits 12:0 delay
   * - 21
     - 31:0
     - CRC-32 of words 0 to 20
   * - 21
     - 63:32
     - reserved

The CRC is the one of the receive beamformer's tables (IEEE 802.3, reflected,
initial value and final inversion 0xFFFFFFFF, as zlib computes it) over the 168
bytes of words 0 to 20 in address order. Steps past the step count are ignored
and not checked. The waveform length ``W`` is the sum of the hold counts of
the steps in the count, and the drive time is the sum of the hold counts of
the positive and negative steps among them.

The block checks a descriptor while its beats arrive and gives it exactly one
outcome.

.. list-table:: Descriptor outcome, first match
   :header-rows: 1

   * - Outcome
     - Condition
   * - ``AXI``
     - any beat of the burst has ``rresp`` SLVERR or DECERR
   * - ``FORMAT``
     - ``rlast`` comes before beat 22 or is missing on beat 22
   * - ``CRC``
     - the CRC in word 21 does not match
   * - ``FORMAT``
     - any of the format rules below fails
   * - good
     - otherwise

The format rules:

- the tag is not 0x5854, or the event index is not ``k``,
- the step count is 0 or over 32,
- a step in the count has a hold count of 0,
- a reserved bit is set (element bits 14:13 of any of the 64 slots, word 21
  bits 63:32),
- the interval is below 256,
- the interval is odd and the frame has ``ALIGN`` set,
- ``FireLatency + D + W > interval - 16``, where ``D`` is the largest delay of
  the enabled elements below ``NCH`` (0 when none is enabled),
- ``FireLatency + T0_OFFSET >= interval``,
- the drive time exceeds ``MAX_ON``,
- a positive and a negative step are separated by fewer than ``DEAD_TIME``
  cycles. Going through the steps in order, the separation is the sum of the
  hold counts of the off and clamp steps between a positive or negative step
  and the next positive or negative step of the other polarity. For example,
  with ``DEAD_TIME`` 3 the steps positive 4, off 1, clamp 1, negative 4 fail
  and positive 4, off 2, clamp 1, negative 4 pass.

A descriptor is trusted when its outcome is good. For a descriptor that is not
trusted, or that has not arrived by its slot, the block uses
``FALLBACK_INTERVAL`` in place of its interval and ``RX_TRIG_DEFAULT`` in
place of its receive-trigger flag, and it never takes its delays or waveform.

Fetch
-----

The block reads descriptor ``k`` with one INCR burst of 22 beats
(``arlen`` 21, ``arsize`` 3, ``arid`` 0) at ``FRAME_BASE + k * FRAME_STRIDE``.
Because base and stride are multiples of 256 bytes, a burst never crosses a
4 KB boundary. One burst is outstanding at a time, and ``m_axi_rready_o`` is
high whenever the block is out of reset, also while a burst is drained.

Descriptors are fetched in event order, across the frame repeats of a frame.
The block holds two entries. An entry is taken when its fetch starts and freed
when its slot begins. Descriptor ``j`` is fetched when an entry is free, the
previous burst has ended with its ``rlast`` beat, slot ``j`` has not begun
and the frame still has an event ``j``. ``m_axi_arvalid_o`` rises within 2
cycles of these conditions, and the block fetches every descriptor at most
once. A descriptor whose slot begins before its fetch started is not fetched.
One whose slot begins while it is being fetched is drained: its beats are
accepted up to ``rlast`` and discarded.

A burst that has no ``rlast`` on beat 22 is drained up to its ``rlast`` beat,
however long, before the next burst is issued. Beats that come while no burst
is outstanding are accepted and ignored.

A descriptor whose ``rlast`` beat is accepted in cycle ``R`` is ready for a
slot that begins in cycle ``R + DescLatency`` or later. A slot that begins
in cycle ``R + 1`` or earlier finds it not ready.

Frames
------

Software writes the frame settings, then sets ``CTRL.COMMIT``. A commit copies
every frame setting, with ``CTRL.EXTERNAL`` and ``CTRL.ALIGN``, into the
committed set, taking the effective values given in the register map. The
committed set becomes the running frame in one of two ways:

- when no frame is running and ``CTRL.ENABLE`` is set after the write, the
  frame starts at once, in the cycle after the write,
- when a frame is running, the new frame starts at the next slot boundary of
  the running one, which is the cycle in which its next slot would begin.

A commit while ``ENABLE`` stays clear only copies the settings. A second
commit before the boundary replaces the first. When a frame starts, the block
drains any running fetch, discards every buffered descriptor of the old frame
without a record, and fetches event 0 of the new frame.

A frame plays events 0 to ``FRAME_EVENTS - 1`` and then repeats from event 0.
It plays ``FRAME_REPEAT`` times, or until stopped when ``FRAME_REPEAT`` is 0.
A frame that has played its last slot ends in the cycle in which its next slot
would be due, and a committed frame starts there.
Frame numbers count from 0 at the start of the frame and wrap at 16 bits.

Slot timing
-----------

Time is divided into slots, one per event. Slot ``k`` begins in cycle
``S(k)``. In that cycle the block decides whether event ``k`` fires. The
interval used for slot ``k`` is ``I(k)``, the event's interval when the
descriptor is trusted and ``FALLBACK_INTERVAL`` otherwise. Slot ``k + 1`` is
due in cycle ``due(k + 1) = S(k) + I(k)``, across frame repeats too.

The first slot of a frame has no predecessor. Let ``F`` be the cycle in which
the frame starts and ``R0`` the cycle of the ``rlast`` beat of event 0's
descriptor. When the descriptor is ready by ``F + FALLBACK_INTERVAL``, that is
``R0 + 2 <= F + FALLBACK_INTERVAL``, slot 0 is due at ``R0 + 2``. Otherwise
slot 0 begins at ``F + FALLBACK_INTERVAL`` as a not-ready slot, in both modes
and without waiting for the sample grid or a sync. Slot 0 also begins no
earlier than the cycle after the last receive trigger of the previous frame.

In internal mode a slot begins in its due cycle. In external mode a slot
begins at a sync. A rising edge of ``sync_i`` in cycle ``t`` lets a slot begin
in cycle ``t + 3``. A slot due in cycle ``d`` begins in the first cycle ``s >=
d`` that such an edge allows, when ``s < d + SYNC_TIMEOUT``. When there is
none, the slot begins in cycle ``d + SYNC_TIMEOUT`` with the ``SYNC_MISSING``
flag. An edge that would allow a cycle after ``S(k)`` and before
``due(k + 1)`` is early. It is ignored and counted in ``CNT_SYNC_EARLY``. An
edge that allows the cycle of a ``SYNC_MISSING`` slot start is early too.
An edge is judged before a ``CTRL`` write that acts in the same cycle, so an
edge that allows the cycle in which ``ABORT`` or clearing ``ENABLE`` ends the
frame is early, and so is one that allows the timeout cycle of a waiting slot
in which such a write acts. With ``ALIGN``, an edge that allows ``d +
SYNC_TIMEOUT`` or ``d + SYNC_TIMEOUT + 1`` of a slot that times out is early.
Edges while a frame waits for its first slot to become due are ignored without
a count, and so are all edges in internal mode.

With ``ALIGN`` set in the running frame, every slot begins in a cycle in which
``sample_i`` is high. A slot that would begin in a cycle with ``sample_i`` low
begins one cycle later. This applies after every rule above except the
not-ready first slot. With ``ALIGN`` and even intervals the slots of internal
mode keep one phase to the sample grid.

A slot is skipped when any of these holds in ``S(k)``, and each that holds
adds its flag:

.. list-table:: Skip conditions
   :header-rows: 1

   * - Flag
     - Condition at the slot start
   * - ``NOT_READY``
     - the descriptor is not ready (not fetched, being fetched, or its
       ``rlast`` beat came after cycle ``S(k) - 2``)
   * - ``CRC``, ``AXI``, ``FORMAT``
     - the descriptor is ready with that outcome
   * - ``INHIBITED``
     - ``inhibit_i`` was high in cycle ``S(k) - 2``
   * - ``BUSY``
     - some element shows an abort clamp in cycle ``S(k)`` or later
   * - ``SYNC_MISSING``
     - the slot began at its sync timeout

Otherwise the event fires. Element ``e``, when enabled, then shows step 0 of
the waveform from cycle ``S(k) + FireLatency + delay(e)``, holds each step for
its hold count and is off again after the last step. With the invert flag set,
positive and negative are exchanged. Disabled elements stay off. The event
ends in cycle ``E(k) = S(k) + FireLatency + D + W - 1``, its last driven cycle,
which the interval check keeps at least 16 cycles before the next slot.

Receive trigger
---------------

When the slot's receive-trigger flag is set (the descriptor's flag when
trusted, ``RX_TRIG_DEFAULT`` otherwise), ``rx_trig_o`` is high in cycle
``S(k) + FireLatency + T0_OFFSET``, and ``rx_skip_o`` is high in that cycle
when the slot was skipped. Both are low in every other cycle. The format
check and the effective ``FALLBACK_INTERVAL`` keep every trigger before the
next slot begins. A trigger is sent also when the frame ended after its slot
began.

Inhibit, stop and abort
-----------------------

An abort forces the array. It comes from a rising edge of ``inhibit_i`` in
cycle ``t``, and then it is applied from cycle ``A = t + InhibitLatency``. It
also comes from a write of ``CTRL.ABORT`` or a write that clears
``CTRL.ENABLE``, whose APB access phase completes in cycle ``w``. That abort
is applied from cycle ``A = w + 3``. From cycle ``A`` on:

- an element that would show a level of its waveform in cycle ``A`` shows
  clamp in cycles ``A`` to ``A + ABORT_CLAMP - 1`` and is off after them,
- every other element is off, and no element starts its waveform,
- an element already clamping keeps its own clamp count.

While ``inhibit_i`` stays high no event fires. An abort changes nothing on an
idle array.

The event of the last slot that fired is in flight until ``E(k)``. An abort
applied in a cycle ``A <= E(k)`` gives that slot the ``ABORTED`` flag, and an
inhibit also gives it ``INHIBITED``.

``CTRL.STOP`` ends the frame after the current slot. The frame ends at the
slot boundary, where the next slot would be due. A stop that acts while the
frame waits for its first slot, or after the due cycle while an external slot
waits for its sync, ends the frame in the cycle it acts. ``CTRL.ABORT`` and clearing
``ENABLE`` end the frame in cycle ``w + 1``. A stop or an abort also cancels a
pending commit, whose settings stay in the committed set. From the stop or the abort on, no
further descriptor is fetched, a running fetch is drained and the buffered
descriptors are discarded without a record. An inhibit does not end the frame,
and its slots go on, skipped. The abort of ``CTRL.ABORT`` or of clearing
``ENABLE`` gives the slot in flight ``ABORTED`` when ``w + 3 <= E(k)``,
although the frame ended in ``w + 1``. An inhibit abort applied after the cycle
in which the frame ended adds no flag to the frame's last record.

Meetings in one cycle
---------------------

Writes to ``CTRL`` act in the sequencer in cycle ``w + 1`` for an access phase
in cycle ``w``, and an edge or level of ``sync_i`` and ``inhibit_i`` acts as
given above. Where such an action falls in the cycle of a slot start:

.. list-table::
   :header-rows: 1

   * - Meeting in cycle ``S(k)``
     - Outcome
   * - ``STOP`` acting in ``S(k)``
     - the slot begins and is the frame's last
   * - ``ABORT`` or ``ENABLE`` cleared acting in ``S(k)``
     - the slot does not begin, has no record and no receive trigger, and the
       frame ends
   * - ``COMMIT`` acting in ``S(k)``
     - the slot begins in the running frame, and the new frame starts at the
       next boundary
   * - ``inhibit_i`` high in ``S(k) - 2``
     - the slot is skipped with ``INHIBITED``
   * - ``inhibit_i`` rising in ``S(k) - 1``
     - the event fires, the abort is applied from ``S(k) + 3`` before any
       element drives, and the slot gets ``ABORTED`` and ``INHIBITED``
   * - ``inhibit_i`` rising in ``S(k) - 4`` and low in ``S(k) - 2``
     - the event fires, the abort is applied from ``S(k)`` before any element
       drives, and the slot gets ``ABORTED`` and ``INHIBITED``
   * - descriptor's ``rlast`` in ``S(k) - 2``
     - ready, the event can fire
   * - descriptor's ``rlast`` in ``S(k) - 1``
     - ``NOT_READY``, and the descriptor is discarded

Within one write, ``ABORT`` takes precedence over ``STOP`` and ``STOP`` over
``COMMIT``. The settings of a commit are copied in any case, but a lower
action in the same write does not act.

Records
-------

Every slot that begins yields exactly one record, in slot order: the frame
number, the event index, whether the event fired, whether a receive trigger
was sent, and the flags. The record is complete when the slot ends, which is
the cycle in which the next slot begins or the frame ends. The register file
takes it in the cycle after, and Register timing below gives the cycle in
which each register shows it.

.. list-table:: Event flags
   :header-rows: 1

   * - Bit
     - Flag
     - Set when
   * - 0
     - ``NOT_READY``
     - the descriptor was not ready at the slot start
   * - 1
     - ``CRC``
     - the descriptor failed its CRC
   * - 2
     - ``AXI``
     - the descriptor had an AXI error response
   * - 3
     - ``FORMAT``
     - the descriptor failed a format rule or the ``rlast`` framing
   * - 4
     - ``INHIBITED``
     - the slot was skipped for an inhibit, or its event was aborted by one
   * - 5
     - ``BUSY``
     - the array still clamped from an abort
   * - 6
     - ``SYNC_MISSING``
     - no sync came within ``SYNC_TIMEOUT``
   * - 7
     - ``ABORTED``
     - the fired event was aborted while in flight

A skipped slot has at least one of flags 0 to 6. A slot that fired can carry
only ``ABORTED``, together with ``INHIBITED`` when an inhibit caused the abort,
so the fired bit of the record, not the flags, tells the two apart. A slot with
any flag is flagged and goes into the error log.

APB4 register file
------------------

The access rules are those of the receive beamformer. Out of reset every
access completes in its first access phase. ``pslverr_o`` is set for an
unmapped address and for a write to a read-only register, and such a write
changes nothing. Byte lanes with ``pstrb_i`` low are not written. Address
bits 1:0 are ignored. A read returns the value the register held in the
cycle before the access phase completes, which is the setup phase. Write-1
bits of ``CTRL`` act only where their byte lane is written.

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
     - 0x4E425458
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
       reads 0); 3 ``ABORT`` (write 1, reads 0); 4 ``EXTERNAL`` (1 for
       external sync); 5 ``ALIGN``. Bits 4 and 5 take effect at a commit.
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - 0 ``RUNNING`` (a frame is running); 1 ``FETCH_BUSY`` (a burst is
       outstanding); 2 ``ARRAY_BUSY`` (an element is in an event or clamps);
       3 ``INHIBIT`` (synchronized ``inhibit_i``); 4 ``COMMIT_PENDING``;
       5 ``WAITING`` (the first slot of the frame has not begun)
   * - 0x010
     - ``FRAME_BASE``
     - RW shadow
     - 0
     - 31:8 descriptor base address, bits 7:0 read 0
   * - 0x014
     - ``FRAME_STRIDE``
     - RW shadow
     - 0x100
     - 31:8 byte distance between descriptors, bits 7:0 read 0
   * - 0x018
     - ``FRAME_EVENTS``
     - RW shadow
     - 1
     - 15:0 events per frame, 0 counts as 1
   * - 0x01C
     - ``FRAME_REPEAT``
     - RW shadow
     - 1
     - 15:0 frames to play, 0 plays until stopped
   * - 0x020
     - ``T0_OFFSET``
     - RW shadow
     - 0
     - 15:0 cycles from ``FireLatency`` to the receive trigger
   * - 0x024
     - ``DEAD_TIME``
     - RW shadow
     - 1
     - 3:0, 0 counts as 1
   * - 0x028
     - ``MAX_ON``
     - RW shadow
     - 2047
     - 10:0 largest drive time of a waveform in cycles
   * - 0x02C
     - ``ABORT_CLAMP``
     - RW shadow
     - 8
     - 5:0 clamp cycles after an abort
   * - 0x030
     - ``FALLBACK_INTERVAL``
     - RW shadow
     - 4096
     - 23:0. The effective value is the largest of the register, 256 and
       ``FireLatency + T0_OFFSET + 1``.
   * - 0x034
     - ``SYNC_TIMEOUT``
     - RW shadow
     - 0x10000
     - 23:0, 0 counts as 1
   * - 0x038
     - ``RX_TRIG_DEFAULT``
     - RW shadow
     - 1
     - 0, receive-trigger flag of slots without a trusted descriptor
   * - 0x040
     - ``IRQ_STATUS``
     - RW1C
     - 0
     - see interrupt events
   * - 0x044
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x050
     - ``LAST_STATUS``
     - RO
     - 0
     - 7:0 flags; 8 fired; 9 receive trigger sent; 31 valid (a record was
       taken since reset)
   * - 0x054
     - ``LAST_EVENT``
     - RO
     - 0
     - 15:0 event index; 31:16 frame number of the last record
   * - 0x058
     - ``CURRENT``
     - RO
     - 0
     - 15:0 event index; 31:16 frame number of the next slot
   * - 0x080
     - ``ERRLOG_HEAD``
     - RO
     - 0
     - 15:0 event index; 31:16 frame number of the oldest entry (no pop)
   * - 0x084
     - ``ERRLOG_POP``
     - RO, read pops
     - 0
     - 7:0 flags of the oldest entry; 8 fired; 31 entry valid
   * - 0x088
     - ``ERRLOG_STATUS``
     - RO
     - 0
     - 4:0 entries held; 8 overflow; 31:16 entries lost
   * - 0x08C
     - ``COUNTER_CLEAR``
     - WO
     - 0
     - write 1 to bit 0 clears all counters; write 1 to bit 1 empties the
       error log and clears its overflow flag and lost count (reads 0)
   * - 0x090 - 0x0B8
     - counters
     - RO
     - 0
     - ``CNT_FIRED``, ``CNT_SKIPPED``, ``CNT_NOT_READY``, ``CNT_CRC``,
       ``CNT_AXI``, ``CNT_FORMAT``, ``CNT_INHIBITED``, ``CNT_BUSY``,
       ``CNT_SYNC_MISSING``, ``CNT_ABORTED``, ``CNT_SYNC_EARLY``, 4 bytes apart

Reading a shadow register returns the shadow value, not the committed one.
Every record is counted in ``CNT_FIRED`` or ``CNT_SKIPPED`` and in the counter
of each of its flags. An early sync is counted in ``CNT_SYNC_EARLY``. The
counters saturate at 0xFFFFFFFF and never wrap. A counter clear in the same
cycle as a counted event leaves that counter at 1.

An error log entry is written for every flagged record. The log holds 16
entries. A flagged record that finds it full is lost, which sets the overflow
flag and adds one to the lost count (saturating at 0xFFFF). A read of
``ERRLOG_POP`` removes the entry it returns, so a read that finds the log
empty in its setup phase removes nothing, also when an entry arrives during
its access phase. A pop in the same cycle as a new entry is taken first, so a
full log still accepts the entry. A log clear in the same cycle as a new entry
leaves just that entry.

.. list-table:: Interrupt events
   :header-rows: 1

   * - Bit
     - Name
     - Set by
   * - 0
     - ``FRAME_DONE``
     - the end of a frame that is not followed at once by a committed one
   * - 1
     - ``SKIPPED``
     - a record of a skipped slot
   * - 2
     - ``DESC_ERROR``
     - a record with ``CRC``, ``AXI`` or ``FORMAT``
   * - 3
     - ``ABORTED``
     - a record with ``ABORTED``
   * - 4
     - ``SYNC_EARLY``
     - an early sync
   * - 5
     - ``INHIBIT``
     - a rising edge of the synchronized inhibit
   * - 6
     - ``LOG_OVERFLOW``
     - a flagged record lost because the error log was full
   * - 7
     - ``COUNTER_SAT``
     - a counter stepping to 0xFFFFFFFF

Interrupt status bits are cleared by writing 1. An event in the same cycle as
the access phase of the clear of its bit leaves the bit set. ``irq_o`` is high
when any enabled status bit is set and changes in the same cycle as those
bits.

Register timing
---------------

A read returns the value of its setup phase, and ``irq_o`` changes in the
same cycle as ``IRQ_STATUS`` and ``IRQ_ENABLE``. The table gives, for each
change, the first cycle in which a read whose setup phase falls in it, or
``irq_o``, shows the new value. A setup phase in the cycle before still shows
the old value.

.. list-table:: First cycle of each register change
   :header-rows: 1

   * - Cause
     - Registers
     - First cycle
   * - record of a slot that ends in cycle ``X``
     - ``LAST_STATUS``, ``LAST_EVENT``, the counters, ``ERRLOG_HEAD``,
       ``ERRLOG_POP``, ``ERRLOG_STATUS``, and in ``IRQ_STATUS`` the bits
       ``SKIPPED``, ``DESC_ERROR``, ``ABORTED``, ``LOG_OVERFLOW`` and
       ``COUNTER_SAT``
     - ``X + 2``
   * - frame end in cycle ``X``
     - ``STATUS.RUNNING`` and ``STATUS.WAITING`` low
     - ``X + 1``
   * - frame end in cycle ``X`` with no committed frame following
     - ``IRQ_STATUS.FRAME_DONE``
     - ``X + 2``
   * - frame start in cycle ``F``
     - ``STATUS.RUNNING`` and ``STATUS.WAITING`` high, ``CURRENT`` at frame
       0, event 0
     - ``F + 1``
   * - slot start in cycle ``S``
     - ``STATUS.WAITING`` low, ``CURRENT`` at the next slot
     - ``S + 1``
   * - slot start in cycle ``S`` whose event fires with an element below
       ``NCH`` enabled
     - ``STATUS.ARRAY_BUSY`` high
     - ``S + 1``
   * - last cycle ``L`` in which an element shows a level of its waveform or
       an abort clamp
     - ``STATUS.ARRAY_BUSY`` low
     - ``L + 1``
   * - ``m_axi_arvalid_o`` rising in cycle ``t``
     - ``STATUS.FETCH_BUSY`` high
     - ``t``
   * - ``rlast`` beat of the outstanding burst in cycle ``R``
     - ``STATUS.FETCH_BUSY`` low
     - ``R + 1``
   * - ``COMMIT`` whose access phase is in cycle ``w`` while a frame runs
     - ``STATUS.COMMIT_PENDING`` high
     - ``w + 2``
   * - the committed frame starting at the boundary ``B``, or a ``STOP`` or
       ``ABORT`` whose access phase is in cycle ``w``
     - ``STATUS.COMMIT_PENDING`` low
     - ``B + 1``, ``w + 2``
   * - edge of ``inhibit_i`` in cycle ``t``
     - ``STATUS.INHIBIT``
     - ``t + 2``
   * - rising edge of ``inhibit_i`` in cycle ``t``
     - ``IRQ_STATUS.INHIBIT``
     - ``t + 3``
   * - early edge of ``sync_i`` in cycle ``t``
     - ``CNT_SYNC_EARLY`` and ``IRQ_STATUS.SYNC_EARLY``
     - ``t + 5``
   * - write or read whose access phase is in cycle ``w``
     - what the access writes, clears or pops
     - ``w + 1``

``ARRAY_BUSY`` counts the off steps inside a waveform and the cycles of an
element's delay, but not an element that an abort has stopped: from the cycle
``A`` in which an abort is applied, only the elements that clamp keep it high.
An abort on an event whose elements have not yet started therefore drops
``ARRAY_BUSY`` in ``A``. ``FETCH_BUSY`` also covers a burst that is drained.

The register file takes each event in the cycle before it shows it: a record
and a frame end in ``X + 1``, an early sync in ``t + 4`` and an inhibit edge
for its interrupt in ``t + 2``. An access whose access phase falls in that
cycle is in the same cycle as the event for the rules above, an access phase
before it comes first and one after it comes last. For example, the record of
a slot that ends in cycle 1000 is counted in cycle 1001. A counter clear with
its access phase in cycle 1001 leaves the counter at 1, one in cycle 1002
leaves it at 0, and ``LAST_EVENT`` shows the record to a read whose setup
phase is in cycle 1002.
