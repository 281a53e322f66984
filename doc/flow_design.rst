Nagoya-BF I/Q and color-flow processor design
=============================================

The processor is a straight pipeline with one branch point. The framer takes
beamformed lines from the input stream, decides what each line is for and
passes its beats on at most one every two cycles. The mixer and the decimator
turn every line into decimated complex samples. From there an I/Q line goes to
the output through a fixed delay, while a flow line goes through the
autocorrelator and the estimator, whose latency the delay matches, so lines
reach the output FIFO in input order. No unit after the framer can stall. The
framer alone decides when a beat may enter, by the rules below, so the
pipeline never needs to wait. The ports, registers and arithmetic are
specified in the Nagoya-BF I/Q and color-flow processor interface
specification, and this page fixes only what passes between the units.

.. code-block:: text

   s_axis --> nbf_flow_framer --> nbf_flow_mixer --> nbf_flow_decimator --+--> nbf_flow_corr --> nbf_flow_estimator --+
                ^    ^    |                              ^                |                                          |
                |    |    +--(events, state, apply)--+   | coef           +-----------(I/Q branch)-------------+     |
                |    |                               v   |                                                   v     v
                |    +--(committed set, ctrl)---- nbf_flow_regs <--(line done)---------------------- nbf_flow_output --> m_axis
                |                                   APB4, irq_o                                              |
                +----------------------(output FIFO count, push)---------------------------------------------+

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``nbf_flow_regs``
     - APB4 register file, shadow settings and FIR bank, commit check,
       committed set, status, interrupts, last line, error log, counters
   * - ``nbf_flow_framer``
     - input FIFO, beat pacing, end-of-line parsing, line numbers, frame
       position with its remainder unit, line roles and packets, discards,
       long lines, output credits, commit apply, idle
   * - ``nbf_flow_mixer``
     - per-line NCO, quarter-wave sine table, complex mix of every lane
   * - ``nbf_flow_decimator``
     - transposed polyphase low-pass filter and decimation of every lane,
       line tails, rounding and saturation
   * - ``nbf_flow_corr``
     - wall filter and lag-zero and lag-one sums across the ensemble, with one
       ensemble memory per beam and one shared datapath
   * - ``nbf_flow_estimator``
     - range average, normalization, CORDIC phase and magnitude, log2 of both
       sums, threshold flag
   * - ``nbf_flow_output``
     - I/Q branch delay, beat formatting, end-of-line beats, output FIFO,
       AXI4-Stream master
   * - ``nbf_flow_top``
     - reset synchronizer (``nbf_rst_sync``), connections

Conventions
-----------

There is one clock and every unit takes its reset from its own
``nbf_rst_retime``. Types and constants are those of ``nbf_flow_pkg``. ``B``
is the beam count of a line, ``D`` its decimation, both powers of two
(``B = 2^beams_log2``, ``D = 2^decim_log2``), and ``NBEAM`` is the top
parameter. Lanes at or above ``B`` carry zeros and are ignored downstream.
Every signal below is driven from flops unless it is marked combinational.

Between the framer and the output every link carries one line at a time as
three valid-qualified events, each a one-cycle pulse:

- ``start`` with the line descriptor (``flow_line_t``),
- ``sample`` (or ``data``, ``sum``, ``est``) with the payload,
- ``eol`` with the end-of-line token (``flow_eol_t``).

A line's ``start`` comes before or in the same cycle as its first payload
event, its payload comes before its ``eol``, and the next line's ``start``
comes after that ``eol``. At most one of the three is high in a cycle, except
that ``start`` may share the cycle of the first ``data`` or ``eol`` at the
framer and the mixer. A unit takes what it needs from the descriptor at
``start`` and keeps it until the ``eol``. The descriptor carries the
settings in force for the line (``flow_cfg_t``), so a commit that lands
between lines never reaches a line already in the pipeline. The FIR bank is
the one exception (see the line start rule).

.. list-table:: Line descriptor ``flow_line_t``
   :header-rows: 1

   * - Field
     - Meaning
   * - ``role``
     - ``RoleIq`` or ``RoleFlow``. Discarded lines never enter the pipeline.
   * - ``member``
     - member index in the packet, from the position
   * - ``proc``
     - members of this packet processed before this line (the ensemble
       index ``k`` of the specification)
   * - ``fresh``
     - ``proc`` is 0, so corr takes zero entries in place of the memory
   * - ``last``
     - the line is member ``ENSEMBLE - 1`` and gives the flow line
   * - ``limit``
     - smallest coverage of the packet's earlier processed members, at most
       ``flow_length`` (``flow_length`` for a fresh member). Corr sends depth
       ``j`` of the last member only when ``j < limit``.
   * - ``cfg``
     - settings in force, effective values with log2 fields

The end-of-line token ``flow_eol_t`` carries the input line number, the
upstream flags (for a last member the OR over the packet's processed members)
and the block flags. The framer fills ``line_gap``, ``long_line``,
``member_invalid``, ``short_member`` and ``packet_damaged`` (for a flow line
from the whole packet, the last member's own coverage included). The
decimator ORs in the line's ``iq_sat``, corr replaces it by the packet's, and
the estimator ORs in ``flow_sat``.

Every unit keeps the latency given for it here exactly, for every event
kind, because the I/Q branch delay and the hazard rule are computed from
these numbers.

.. list-table:: Latencies
   :header-rows: 1

   * - Unit
     - Constant
     - Cycles
     - From, to
   * - mixer
     - ``FlowMixLat``
     - 4
     - every input event to the same output event
   * - decimator
     - ``FlowDecLat``
     - 6
     - ``start`` in to ``start`` out, and the sample that completes output
       ``m`` to output ``m``
   * - decimator tail
     - ``FlowTailFirst``, ``FlowTailSpacing``
     - 2, 4
     - tail output ``u`` at ``e + 6 + 2 + 4u``, ``eol`` out at
       ``e + 6 + 2 + 4T``, for an ``eol`` in at ``e`` and ``T`` tail outputs
   * - corr
     - ``FlowCorrLat``
     - 8
     - ``start`` and ``eol`` in to out, sample in at ``s`` to the sums of
       beam ``b`` at ``s + 8 + b``
   * - estimator
     - ``FlowEstLat``
     - 28
     - every input event to the same output event, beam by beam
   * - output, I/Q branch
     - ``FlowIqDelay``
     - 36
     - decimator output event to the same event at the beat formatter
   * - output
     -
     - 1
     - beat formatter input to the FIFO push (``eol`` and flow estimates),
       I/Q sample to its first beat, second beat one cycle later

Line start rule
---------------

The framer passes beats at most one every ``FlowBeatSpacing`` = 2 cycles,
data and end-of-line beats alike. The first beat of a processed line (its
first data beat, or its end-of-line beat when it has no data) is passed no
earlier than ``FlowLineGap`` = 32 cycles after the latest of

- the cycle in which the framer popped the previous end-of-line beat,
  processed or discarded,
- the cycle in which ``enable_i`` last changed,
- the cycle of an ``apply_o`` while the framer was not running.

Beats of discarded lines are never held by this rule. Together with the
credit rule below this is the only reason the framer holds a beat. We keep
the whole line boundary work inside the 32 cycles, and every unit must finish
its part of a line by the cycle given here, counted from the cycle ``e`` in
which the framer passed the line's end-of-line beat.

.. list-table:: Work after the end of a line
   :header-rows: 1

   * - Work
     - Done by
     - Next use
   * - decimator multiply-adds with the old FIR bank
     - ``e + 4``
     - a pending commit applies no earlier than ``e + FlowApplyAfterEol``
       (``e + 8``)
   * - decimator tail (up to 4 outputs) and its ``eol``
     - ``e + 4 + 6 + 2 + 16 = e + 28``
     - the next line's first sample reaches the decimator at ``e + 36``
   * - remainder unit (position and member after an alignment or a gap)
     - ``e + FlowRemBudget`` (``e + 24``)
     - the next line's role is decided at ``e + 32``
   * - corr writes of the last depth
     - ``e + 24 + 8 + 3 = e + 35``
     - the next line's first depth reaches corr at ``e + 56`` at the earliest
       (``D = 2``)

The cost is 32 cycles per line boundary, which is 16 sample periods of a
stream with one beat every other cycle. The receive beamformer puts at least
17 sample periods between the last data beat of one line and the first of the
next, with its end-of-line beat in between, so the framer falls at most a few
beats behind that stream and the 8-entry input FIFO absorbs them. A run of
empty input lines (end-of-line beats only) is taken at one line per 32
cycles.

Framer
------

.. list-table:: Framer ports
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``s_axis_tvalid_i``, ``s_axis_tready_o``, ``s_axis_tdata_i``,
       ``s_axis_tuser_i``, ``s_axis_tlast_i``
     - 1, 1, 64, 8, 1
     - input stream into an ``nbf_fifo`` of ``FlowInFifoDepth`` = 8 beats
       (65 bits, the data and ``tuser[0]``). ``s_axis_tready_o`` is the
       FIFO's not-full and is low in reset. ``tlast`` and ``tuser[7:1]`` are
       not used.
   * - ``frame_i``
     - ``flow_frame_t``
     - committed set, changes only at the edge that ends an ``apply_o`` cycle
   * - ``enable_i``, ``check_numbers_i``
     - logic
     - ``CTRL.ENABLE`` and ``CTRL.CHECK_NUMBERS``, changed from the cycle
       after the access phase of the write
   * - ``commit_pending_i``
     - logic
     - ``STATUS.COMMIT_PENDING``
   * - ``apply_o``
     - logic
     - one-cycle pulse, combinational from ``commit_pending_i`` and framer
       flops, because a commit found idle applies in the cycle after its
       write. The register file copies the shadow settings and bank into the
       committed set at the edge that ends this cycle
   * - ``fifo_count_i``
     - logic [6:0]
     - output FIFO occupancy in this cycle
   * - ``push_i``
     - logic
     - a beat enters the output FIFO at the edge that ends this cycle
   * - ``start_o``, ``line_o``
     - logic, ``flow_line_t``
     - first beat of a processed line, in the cycle of its ``data_o`` or
       ``eol_o``
   * - ``data_valid_o``, ``data_o``
     - logic, logic [63:0]
     - data beat, beam ``b`` in bits ``16b+15:16b``. Beats at least 2 cycles
       apart.
   * - ``eol_o``, ``eol_info_o``
     - logic, ``flow_eol_t``
     - end-of-line token of a processed line with the line number, the
       upstream flags and the block flags known at the framer
   * - ``events_o``
     - ``flow_events_t``
     - pulses: an end-of-line beat popped (``input_line``), a discarded line
       ended, a gap found, a packet lost
   * - ``state_o``
     - ``flow_state_t``
     - ``idle``, ``running``, ``aligned``, next position and last line
       number for ``STATUS`` and ``CURRENT``

The framer decides the fate of a line when it pops the line's first beat.
The line is processed when ``enable_i`` is high in that cycle, the framer
knows the line boundary (an end-of-line beat was popped since reset) and the
line start rule allows it. Otherwise the line is discarded to its end. A
processed line is processed to its end whatever ``enable_i`` does, and the
framer stops running in the first cycle in which it is between lines with
``enable_i`` low. An open packet is then cut (``lost_packet``).

The position of the next line is kept in ``FlowPosW`` bits, with the member
index of a flow position beside it. Both step by one at every processed
end-of-line beat. They are recomputed by a sequential remainder unit inside
the framer after an alignment (the first processed line after ``enable_i``
rises or after an ``apply_o`` while not running), and after a gap. The
dividend is at most 17 bits (``P + 1 + g`` or the line number difference),
the divisor the frame length, and then the member index is the remainder of
``P - IQ_LINES`` by the ensemble. Both runs must be done within
``FlowRemBudget`` = 24 cycles of the event that started them, which two
compare-subtract steps per cycle meet. No divide operator is used.

A pending commit is applied (``apply_o``) in the first cycle in which
``commit_pending_i`` is high and either the framer is idle, or it is running,
between lines, at least ``FlowApplyAfterEol`` = 8 cycles past the last
end-of-line beat it popped, and the next position is 0. A first beat is never
popped in a cycle in which a commit could apply, so the line that starts the
frame always runs with the new set.

Every beat the framer passes owes the output FIFO an exact number of beats,
computed from the line's descriptor and the framer's own counts: the data
beat index ``i``, the data beats passed ``L`` (at most 16,384) and the
outputs completed so far. A data beat completes decimated output
``m = (i + 1)/D - 4`` when ``(i + 1) mod D = 0`` and ``i + 1 >= 4D``. With
``P = ceil(B/2)``, ``M = ceil(L/D)`` and ``done = max(0, floor(L/D) - 3)``:

.. list-table:: Beats owed
   :header-rows: 1

   * - Beat
     - I/Q line
     - Last member of a packet
     - Other flow member, discarded line
   * - data beat completing ``m``
     - ``P``
     - ``B`` when ``FLOW_START <= m < FLOW_START + limit``, else 0
     - 0
   * - other data beat
     - 0
     - 0
     - 0
   * - end-of-line beat
     - ``P * (M - done) + 1``
     - ``B`` times the outputs ``done <= m < M`` inside the same window,
       plus 1
     - 0

The framer keeps ``owed``, the beats promised and not yet pushed. A beat
with ``w`` owed is passed in cycle ``c`` only when ``64 - fifo_count_i -
owed >= w``, both values of cycle ``c``, and ``owed`` steps by ``w -
push_i``. No beat owes more than ``FlowMaxOwe`` = 17 (a flow tail of four
depths of four beams and its end-of-line beat), so a draining FIFO always
lets the next beat in, and the FIFO can never overflow. A short member owes
nothing beyond its own beats, and a member that is not last owes nothing.

The framer is idle (``state_o.idle``) when it is not running, ``owed`` is 0,
the output FIFO is empty and at least ``FlowIdleDelay`` = 64 cycles have
passed since it popped the end-of-line beat of its last processed line.

Mixer
-----

.. list-table:: Mixer ports
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``start_i``, ``line_i``, ``data_valid_i``, ``data_i``, ``eol_i``,
       ``eol_info_i``
     - from the framer
     -
   * - ``start_o``, ``line_o``
     - logic, ``flow_line_t``
     - ``start_i`` delayed by 4
   * - ``sample_valid_o``, ``sample_o``
     - logic, ``flow_iq_t [NBEAM-1:0]``
     - mixed sample of every lane, 4 cycles after its data beat
   * - ``eol_o``, ``eol_info_o``
     - logic, ``flow_eol_t``
     - ``eol_i`` delayed by 4

The phase accumulator loads 0 with the first data beat after ``start_i`` and
adds ``demod_freq`` after every data beat. The quarter-wave table is a
constant of 1,025 entries of 15 bits, produced by the table generator in
``dv/py`` and kept beside the RTL, never computed by the RTL. One table
lookup per beat serves all lanes. The product of the spec cannot leave
-32767 to 32767, so the mixer has no saturation flag. One multiplier per
lane serves both products, so the phase runs two beats ahead and the table is
read between beats (cosine in the cycle after a beat, minus sine after that),
and a beat only selects registered values. The four stages are select,
``x * cos``, ``x * -sin`` with the rounding of I, and the rounding of Q.

Decimator
---------

.. list-table:: Decimator ports
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``coef_i``
     - logic [63:0][15:0]
     - committed FIR bank, entry ``k`` at ``[k]``
   * - ``start_i`` ... ``eol_info_i``
     - from the mixer
     -
   * - ``start_o``, ``line_o``
     - logic, ``flow_line_t``
     - ``start_i`` delayed by 6
   * - ``sample_valid_o``, ``sample_o``, ``sample_index_o``
     - logic, ``flow_iq_t [NBEAM-1:0]``, logic [12:0]
     - decimated output ``m`` of every lane with its index ``m``. Outputs are
       at least 4 cycles apart.
   * - ``eol_o``, ``eol_info_o``
     - logic, ``flow_eol_t``
     - end of the line, at least 4 cycles after its last output, with
       ``flags.iq_sat`` set when any output of the line saturated

A sample that arrives in cycle ``t`` has its eight coefficients read into
flops in ``t``, its I products formed in ``t + 1`` and its Q products in
``t + 2``, and they are added in ``t + 2`` and ``t + 3``, so every lane does
its 16 multiply-adds with eight multipliers and the bank is read only in
``t``. The eight coefficient reads of a sample are shared by all lanes. The
tail outputs are the open accumulators, emitted one every 4 cycles without
zero samples fed in. The bank may change from ``e + 8`` on (see the line
start rule) and no tail reads it.

Autocorrelator
--------------

.. list-table:: Corr ports
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``start_i`` ... ``eol_info_i``
     - from the decimator
     -
   * - ``start_o``, ``line_o``
     - logic, ``flow_line_t``
     - ``start_i`` delayed by 8, for the last member of a packet only
   * - ``sum_valid_o``, ``sum_o``, ``sum_beam_o``, ``sum_depth_o``
     - logic, ``flow_sums_t``, logic [1:0], logic [8:0]
     - final sums of depth ``j`` of beam ``b`` in cycle ``s + 8 + b``, for
       the last member and ``j < limit`` only
   * - ``eol_o``, ``eol_info_o``
     - logic, ``flow_eol_t``
     - ``eol_i`` delayed by 8, for the last member only, with
       ``flags.iq_sat`` the OR over the packet's processed members

Corr ignores I/Q lines. A sample with index ``m`` inside the line's window
updates entry ``j = m - flow_start`` of every beam in use. Each beam has its
own memory of ``FlowMemMacros`` = 4 ``nbf_sram_1p`` of ``FlowMemDepth`` x
``FlowMemWidth`` (512 x 64), entry bits ``64q+63:64q`` in macro ``q``
(layout ``flow_entry_t``). A member with ``fresh`` set uses an all-zero entry
in place of the one it reads. Each depth is read once and written once per
member, and samples are at least 4 cycles apart, so the one port has two free
cycles per depth and beam. One datapath of six multipliers serves the beams
in turn, beam ``b`` in the cycle after beam ``b - 1``. Samples are at least
4 cycles apart but not on a fixed slot, so macro 0 (the sample history) is
written back 2 cycles after its read, and macros 1 to 3 (``y1``, the sums and
``SAT``) 6 cycles after it. When the next sample's read falls in that cycle,
the read goes first and the sums are written one cycle later from the output
register. The packet's ``iq_sat`` is kept in corr, cleared at a
``fresh`` start.

Estimator
---------

.. list-table:: Estimator ports
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``start_i`` ... ``eol_info_i``
     - from corr
     -
   * - ``est_valid_o``, ``est_o``, ``est_beam_o``, ``est_depth_o``
     - logic, ``flow_est_t``, logic [1:0], logic [8:0]
     - result of one depth and beam, 28 cycles after its sums
   * - ``start_o``, ``line_o``, ``eol_o``, ``eol_info_o``
     - as in corr
     - delayed by 28, ``flags.flow_sat`` set when any result of the line has
       its saturation flag

The range average keeps the last 7 depths of sums per beam, cleared at a
start. The sums, their beam and depth and ``start_i`` are registered at the
entry of the unit, and the history and the first stage of the average work on
those registers. The beam select and the pair sums behind it are the deepest
logic of the unit, and a port in front of them would leave no margin after its
input budget. The line descriptor is still taken at ``start_i`` itself and
read one cycle after each sum. That is safe because a start never comes in the
same cycle as a sum. The 28 stages are split as below, one CORDIC iteration
per stage.

.. list-table:: Estimator stages
   :header-rows: 1

   * - Cycles after the sums
     - Registers
     - Work
   * - 1
     - ``entry_*``
     - sums, beam, depth and start from the ports
   * - 2, 3
     - ``av1_*``, ``av2_*``
     - range average, pair sums then totals
   * - 4 to 6
     - ``nm1_*`` to ``nm3_*``
     - magnitudes of the lag-one parts, leading one, shift to bit 21, log2 of
       the lag-zero sum less the range, threshold
   * - 7 to 21
     - ``u_cordic``
     - pre-rotation and 14 iterations
   * - 22, 23
     - ``u_log_r1``
     - log2 of the magnitude
   * - 24
     - ``out_*[0]``
     - shift, range and CORDIC gain taken out of the magnitude log
   * - 25 to 28
     - ``out_*[1]`` to ``out_*[4]``
     - delay

The log2 of the lag-zero sum runs beside the normalization, and its result
waits beside the CORDIC with the beam, depth and flags. The valid flag, the
start and the end of line are delayed by shift registers straight from the
ports, and the end-of-line fields wait in a two-entry queue.

Output
------

.. list-table:: Output ports
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - decimator events
     - as decimator outputs
     - the I/Q branch, delayed inside by ``FlowIqDelay`` = 36 cycles. Events
       of flow lines are dropped after the delay.
   * - estimator events
     - as estimator outputs
     - the flow branch
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``, ``m_axis_tdata_o``,
       ``m_axis_tuser_o``, ``m_axis_tlast_o``
     - 1, 1, 64, 8, 1
     - output stream from an ``nbf_fifo`` of ``FlowOutFifoDepth`` = 64 beats
       (64 data bits, ``tuser[1:0]``)
   * - ``push_o``, ``fifo_count_o``
     - logic, logic [6:0]
     - to the framer's credit count
   * - ``line_done_o``, ``line_status_o``
     - logic, ``flow_status_t``, combinational
     - an end-of-line beat is taken at ``m_axis`` in this cycle, with its
       fields decoded from the FIFO head

Samples are at least 4 cycles apart and a sample gives at most 2 I/Q beats,
flow results of one depth come in consecutive cycles, and an ``eol`` comes at
least one cycle after the last payload, so the formatter pushes at most one
beat per cycle and needs no buffer. The I/Q delay holds at most 10 samples
in flight, so it can be a small queue of samples with their arrival times
rather than a 36-stage shift register. The formatter counts the data beats of
a line for its end-of-line beat.

Register file
-------------

.. list-table:: Register file ports to the units
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``frame_o``, ``coef_o``
     - ``flow_frame_t``, logic [63:0][15:0]
     - committed set and FIR bank with effective values (log2 fields)
   * - ``enable_o``, ``check_numbers_o``
     - logic
     - ``CTRL`` bits
   * - ``commit_pending_o``
     - logic
     - set from cycle ``w + 1`` by a legal ``COMMIT`` write in cycle ``w``,
       cleared with the copy at ``apply_i``
   * - ``apply_i``, ``events_i``, ``state_i``
     - from the framer
     -
   * - ``line_done_i``, ``line_status_i``
     - from the output
     - registered, acted on in the next cycle

The legality check runs on the shadow registers in the access phase of the
``COMMIT`` write, so a rejection is visible from the next cycle, and shadow
writes are refused while a commit is pending. The committed set is therefore
exactly the one that was checked.

Top
---

``nbf_flow_top`` has the ports of the interface specification and the
parameter ``NBEAM`` (1, 2 or 4). It instantiates ``nbf_rst_sync`` once and
connects the units by name. The decimator's events go both to corr and to the
output.

Reset
-----

``nbf_rst_sync`` samples ``rst_ni`` with two flops in the top. Every unit
takes that reset through its own ``nbf_rst_retime`` flop at its entry, which
follows it one edge later, and the FIFOs, filter lanes, divider, CORDIC and
log2 units inside a unit run on the retimed reset of their unit. Every flop
of the block therefore enters reset on the third edge after ``rst_ni`` falls
and leaves it on the third edge after ``rst_ni`` rises, and the reset tree of
each unit starts at a flop beside it instead of at the synchronizer. A
neighbour or an APB master that keeps running sees the outputs it samples
fall on that edge through a timed path, because ``pready_o``, ``irq_o``,
``s_axis_tready_o`` and ``m_axis_tvalid_o`` are gated by the retiming flop of
their unit.

In a unit laid out alone, ``rst_ni`` reaches nothing but the data pin of its
retiming flop, which the reset budget of the unit constraints relies on. As
in the receive and transmit beamformers, the assertions of the seven unit
modules are gated by the synchronized reset, one cycle before the unit leaves
reset, and so are the checks of the top (unit latencies, output lines owed).
``ResetsAligned`` checks that the seven retimed resets are equal in every
cycle.
