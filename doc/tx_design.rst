Nagoya-BF transmit beamformer design
====================================

The transmit beamformer is built from four units behind one top level. The
descriptor fetch reads and checks one descriptor per event into a two-entry
buffer. The sequencer owns the running frame and the slot timer, decides in
each slot start whether the event fires, and writes one record per slot. The
channel array holds one delay counter and waveform player per element with the
output interlock. The register file holds the settings, the records'
statistics and the interrupt. The block's ports and registers are specified in
the Nagoya-BF transmit beamformer interface specification, and this page
fixes only what passes between the units.

.. code-block:: text

   APB4 --> nbf_tx_regs --(ctrl, committed set)--> nbf_tx_seq --(fire, abort)--> nbf_tx_array --> tx_pos/neg/clamp
                 ^                                   |    ^   \                       ^
                 +------------(records)--------------+    |    +--> rx_trig, rx_skip   | (elements, waveform)
                                                          |                            |
   AXI4 read <--> nbf_tx_fetch --(head entry)-------------+----------------------------+
   sync_i, inhibit_i --> nbf_sync --> nbf_tx_seq

Unit interfaces
---------------

Cycle ``S`` is a slot start, the cycle in which the sequencer raises
``slot_o``. Every signal below is driven from flops unless it is marked
combinational. The types are those of ``nbf_tx_pkg``.

.. list-table:: Register file to sequencer
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``enable_o``
     - logic
     - ``CTRL.ENABLE``
   * - ``commit_o``, ``stop_o``, ``abort_o``
     - logic
     - one-cycle pulses in cycle ``w + 1`` of a write whose access phase
       completes in cycle ``w``, with the precedence of the specification
       already applied. ``abort_o`` also pulses for a write that clears
       ``ENABLE``.
   * - ``committed_o``
     - ``tx_frame_t``
     - the committed set with effective values, updated by the edge that
       ends cycle ``w``, so it is valid with ``commit_o``

.. list-table:: Sequencer to register file
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``record_valid_o``, ``record_o``
     - logic, ``tx_record_t``
     - one record per slot, in the cycle the slot ends or the one after
   * - ``sync_early_o``
     - logic
     - one pulse per early sync
   * - ``frame_done_o``
     - logic
     - one pulse when a frame ends without a committed one following
   * - ``status_o``
     - ``tx_status_t``
     - ``running``, ``waiting``, ``commit_pending`` and ``inhibit`` from the
       sequencer; the top fills ``fetch_busy`` and ``array_busy``
   * - ``current_frame_o``, ``current_event_o``
     - logic [15:0]
     - the next slot's frame number and event index

.. list-table:: Sequencer to fetch and array
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``frame_o``
     - ``tx_frame_t``, combinational
     - settings of the running frame, stable between frame starts. In the
       cycle of a frame start it already carries the new settings, so the
       fetch can request event 0 at once.
   * - ``frame_start_o``
     - logic, combinational
     - pulse in the cycle a frame starts, with ``frame_o`` already valid.
       The fetch drains a running burst, drops its entries and starts at
       event 0 of frame 0. A frame that follows a pending commit starts in
       the cycle its slot would have begun, which is decided in that cycle.
   * - ``flush_o``
     - logic, combinational
     - pulse at a stop or abort, in the cycle it acts. The fetch drains a
       running burst, drops its entries and fetches nothing until the next
       ``frame_start_o``.
   * - ``slot_o``, ``slot_frame_o``, ``slot_event_o``
     - logic (combinational), [15:0], [15:0]
     - pulse in cycle ``S`` with the slot's frame number and event index.
       The fetch frees the slot's entry or, if the slot's descriptor is not
       fetched yet, never fetches it. The pulse is combinational because
       slot 0 begins in the first cycle ``head_valid_i`` is high, an abort
       acting in ``S`` stops the slot, and ``ALIGN`` reads ``sample_i`` in
       ``S``.
   * - ``fire_o``
     - logic, combinational
     - pulse in cycle ``S`` when the event fires, for the same reasons as
       ``slot_o``. The array takes the head entry's elements and waveform at
       the edge that ends cycle ``S``.
   * - ``abort_clamp_o``
     - logic [5:0]
     - ``ABORT_CLAMP`` of the running frame from the frame register, so it
       changes in the cycle after a frame start
   * - ``array_abort_o``
     - logic
     - high in cycle ``c`` makes the array force its outputs from cycle
       ``c + 1``. It stays high while the inhibit lasts.

.. list-table:: Fetch to sequencer and array
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``head_valid_o``
     - logic
     - the oldest entry is the next slot's descriptor and is ready: its
       ``rlast`` beat was accepted in cycle ``c - 2`` or earlier
   * - ``head_o``
     - ``tx_desc_info_t``
     - outcome, frame, event, interval, receive flag and span of the oldest
       entry, valid with ``head_valid_o``
   * - ``head_elements_o``
     - ``tx_element_t [NCH]``
     - enable and delay of elements 0 to ``NCH - 1`` of the oldest entry
   * - ``head_wave_o``
     - ``tx_wave_t``
     - invert, step count and the 32 steps of the oldest entry
   * - ``busy_o``
     - logic
     - a burst is outstanding

.. list-table:: Array to sequencer
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``clamp_pending_o``
     - logic, combinational allowed
     - high in cycle ``c`` when some element will show an abort clamp in
       cycle ``c`` or later
   * - ``busy_o``
     - logic
     - some element counts a delay, plays or clamps (for ``STATUS``)

The frame settings that the fetch checks against (``DEAD_TIME``, ``MAX_ON``,
``T0_OFFSET``, ``ALIGN``, the event count and repeats) come from ``frame_o``.
The array takes ``ABORT_CLAMP`` from ``abort_clamp_o`` instead, to keep the
64 channels off the frame start logic. The registered value lags ``frame_o``
only in the cycle of a frame start, and no element holds a level then. Every
event of the old frame has either ended (a slot boundary comes at least 16
cycles after its last driven cycle) or been cut by the abort that ended the
frame. An assertion in the channel checks that the setting does not change
in the cycle after an abort takes a level.

Sequencer
---------

The sequencer keeps the running frame in a small state machine (idle, waiting
for slot 0, in the gap after a slot, in a sync window, deferred by one cycle
for ``ALIGN``). One down-counter times whatever comes next: the deadline of
slot 0 at ``F + FALLBACK_INTERVAL``, the due cycle ``S + I`` of the next slot,
or the end of a sync window. It is loaded in the cycle that starts the wait
and raises a registered tick in the cycle the wait ends, so the 24-bit compare
never sits in front of the slot decision.

The slot decision itself is combinational. It looks at the tick, the
synchronized sync edge, ``sample_i``, ``head_valid_i``, ``clamp_pending_i``,
the synchronized inhibit level and any CTRL action of the cycle, and raises
``slot_o`` and ``fire_o`` in the same cycle. The table follows one slot that
fires, with an element of delay ``d`` and the receive trigger enabled. Pin
times count from the cycle in which the pin changes.

.. list-table:: Slot start pipeline
   :header-rows: 1

   * - Cycle
     - What happens
   * - ``S - 3``
     - a rising edge on ``sync_i`` is driven (external mode)
   * - ``S - 2``
     - the descriptor's ``rlast`` beat is accepted at the latest. The
       ``inhibit_i`` pin level of this cycle is the one that counts.
   * - ``S - 1``
     - the synchronizer shows the sync edge as a level
   * - ``S``
     - the sequencer sees the registered sync edge, the head entry and the
       synchronized inhibit. It raises ``slot_o`` and ``fire_o``, loads the
       slot timer with the interval and the trigger timer with
       ``T0_OFFSET + 3``, and opens the slot's record. The fetch frees the
       entry, and the array copies the waveform and loads every delay at the
       edge that ends the cycle.
   * - ``S + 1``
     - the delay counters run, and the previous slot's record goes to the
       register file if it was still open
   * - ``S + 1 + d``
     - the delay counter reaches 0
   * - ``S + 2 + d``
     - the player is at step 0 and its level is written to the level
       register
   * - ``S + 3 + d``
     - the output stage applies the interlock and any abort to that level
   * - ``S + 4 + d``
     - the pins show step 0 (``FireLatency`` is 4)
   * - ``S + 4 + T0_OFFSET``
     - ``rx_trig_o`` is high for one cycle
   * - ``S + I``
     - the timer ticks and the next slot is due

Slot 0 has no predecessor, so it is due in the cycle ``head_valid_i`` first
rises, and a flag remembers whether that happened by the deadline. When the
descriptor was late, slot 0 begins at the deadline with whatever the head
shows in that cycle and skips the sync window and the sample grid. In both
cases slot 0 waits until the old frame's receive trigger has been sent. As an
example, with ``FALLBACK_INTERVAL`` 300 and an old trigger 1,400 cycles after
the frame start, a descriptor that is ready at ``F + 400`` does not make the
slot due. Slot 0 begins in the cycle after the trigger and fires, even in
external mode with no sync.

A CTRL abort acting in cycle ``w + 1`` and a synchronized inhibit rise are
each held on ``array_abort_o`` for two cycles, so the array forces its
outputs from ``A``. A held inhibit keeps ``array_abort_o`` high until the
synchronized level falls.

Channel array
-------------

The array keeps one shared copy of the waveform, taken at a fire with the
invert already applied, and one channel per element. A channel is a delay
counter, a player that walks the shared steps and holds each for its count,
a level register and an output stage. The output stage shows off in place of
a level that would directly follow the opposite polarity.

An abort reaches every channel in the cycle ``array_abort_o`` is high and
forces the outputs from the next cycle. A channel whose level register holds
a level of its waveform in that cycle loads ``ABORT_CLAMP`` and shows clamp
for that many cycles. Every other channel goes off. A channel that is already
clamping keeps its own count through a held or repeated abort.
``clamp_pending_o`` is high from the abort cycle until the last clamp cycle,
so the sequencer can mark a slot ``BUSY`` without waiting for the clamp to
show on the pins.

Register file
-------------

We decode the APB address in every cycle and register the result, so the
access phase works from flops. These registers hold the read data, the two
flags behind ``pslverr_o``, one write select per writable register and the
select of ``ERRLOG_POP``. APB holds the address from the setup phase into the
access phase, so the registered decode always belongs to the access, and every
access still completes without wait states. This keeps ``paddr_i``, which
arrives late under its input budget, off the write enables of the settings,
the counters, the error log and the interrupts. Each counter has its own
address compare, and the read mux takes the counters as an AND-OR of these
selects, which is shallower than an index computed from the address behind a
range check. The decode registers have no reset, so an access held across the
release of reset still sees the decode of its own address.

The eleven event counters are 32 bits wide and saturate. A counter steps with
its event only while it is below 0xFFFFFFFF, and the step onto 0xFFFFFFFF
raises ``COUNTER_SAT``. A counter clear loads the count of its own cycle, so a
clear that meets an event leaves 1. No simulation of sensible length brings a
counter near the top, so the saturation rests on the ``tx_counters`` proof. It
shows on ``nbf_tx_regs`` at full width, by induction, that every counter steps
by one exactly with its event from the ports, holds at the top without
wrapping and raises ``COUNTER_SAT`` only on the step onto it, and that the
lost count of the error log saturates at 0xFFFF in the same way. The test
``counter_saturation`` checks the counts against the model below the top.

Reset
-----

``nbf_rst_sync`` samples ``rst_ni`` with two flops in the top. Every unit
(``nbf_tx_regs``, ``nbf_tx_fetch``, ``nbf_tx_seq`` and ``nbf_tx_array``)
takes that reset through its own ``nbf_rst_retime`` flop at its entry, which
follows it one edge later, and the two pin synchronizers of the top share one
more. The checker inside the fetch and the channels inside the array run on
the retimed reset of their unit. Every flop of the block therefore enters
reset on the third edge after ``rst_ni`` falls and leaves it on the third
edge after ``rst_ni`` rises, and the reset tree of each unit starts at a flop
beside it instead of at the synchronizer. A receive block or an APB master
that keeps running sees the outputs it samples fall on that edge through a
timed path: ``m_axi_rready_o`` and ``pready_o`` are the retiming flop of
their unit, and ``rx_trig_o``, ``rx_skip_o``, ``m_axi_arvalid_o`` and
``irq_o`` are gated by it.

The pulser flops of the channels (``pos_q``, ``neg_q``, ``clamp_q``) must go
low without a clock. A second ``nbf_rst_sync`` with ``ASYNC_ASSERT`` set clears
its flops as soon as ``rst_ni`` falls, and a retiming flop of the same kind in
the array clears the pulser flops from beside them. This reset releases on the
same edge as the other. Between the fall and the third edge the channels run
on with their pulser flops held, so ``AbortClampShown`` is gated by both
resets. This is for the recovery paths into the channel flops, which
missed setup in the first layout of the block. As in the receive beamformer,
the assertions of a unit are gated by the synchronized reset, one cycle
before the unit leaves reset.

The pin synchronizers must leave reset with the units. Released a cycle
earlier, they would hand the sequencer and the register file a sync or
inhibit level sampled while those were still held, and a level held high
across the release would no longer count as an edge in the first cycle out of
reset.

The proofs of the sequencer, the fetch and the register file drive the
unit's ``rst_ni`` one cycle ahead and start their checks from the reset
inside the unit.

Gate-level check
----------------

``make gls`` checks the transmit netlist of ``make synth-tx NBF_NCH=16``
beside the receive one. It reads
``build/syn/results/ihp-sg13g2/nbf_tx_16/joined/nbf_tx_top_joined.v``, which
must have been built from the RTL of the work tree, as
``build/syn/commit_nbf_tx_16.txt`` records. ``NBF_GLS_BLOCKS`` selects ``rx``,
``tx`` or both (the default), and a run without both fails.

The reset check (``dv/gls/nbf_gls_tx_reset.sv``) runs the netlist in Icarus
with the PDK cell models, so every flop starts unknown. It holds ``rst_ni``
low for eight cycles with idle inputs, releases it, runs 200 cycles and reads
the ID register. It fails if any output is unknown or any pulser or trigger
output is high at a falling edge from the second cycle of reset on, if
``pready_o`` and ``m_axi_rready_o`` are not high from exactly the third edge
after the release, or if the ID read does not return 0x4E42_5458.

The scoreboard test runs ``normal_frame`` seed 2 of the transmit testbench on
the netlist in Verilator, with ``NBF_GLS`` defined so that the testbench takes
the netlist's built-in size. Yosys rebuilds every cell from its Liberty
function and flattens the netlist, which has no leaf modules. The scoreboard
compares every element, the receive trigger and ``irq_o`` with the model in
every cycle, as in RTL simulation, because the testbench never reaches into
the design.

On the netlist of commit ``d0f0323`` (31,476 cells, setup slack +1.795 ns at
the slow corner) the whole transmit part took 2 minutes 19 seconds with two
jobs.
Formal proofs
-------------

``make formal`` runs the transmit proofs beside the receive ones. Each is a
k-induction on the real unit with every input free except as the table says,
so it holds from any reachable state and for any length of run. The
properties of the sequencer and the fetch are kept in ``nbf_tx_seq_props``
and ``nbf_tx_fetch_props``, which the proof harnesses instantiate and the
coverage build of the transmit testbench binds into the design.

.. list-table::
   :header-rows: 1

   * - Step
     - Result on ``d0f0323``
     - Run time
   * - Reset from X, Icarus 13
     - passed, 215 checks of every output with none unknown and no pulser or
       trigger output high, ``pready_o`` and ``m_axi_rready_o`` high from the
       third edge after the release, ID register reads 0x4E42_5458
     - 8 s, build and run
   * - Netlist for Verilator, Yosys
     - written
     - 14 s
   * - Testbench build, Verilator 5.052
     - built
     - 116 s
   * - ``normal_frame`` seed 2
     - passed, 4,285 cycles, 68,432 element checks (2,594 driven), no
       mismatch
     - 1 s

To see that the scoreboard catches a netlist fault, we removed the inverter in
front of the ``tx_pos_o`` flop of element 3 in a copy of the Verilator
netlist and ran the same test on it. It failed with element 3 at positive
where the model expects off, from the first cycle out of reset.

The five reset retiming flops come out of synthesis merged into one, because
Yosys shares identical flops once the block is flattened and the ``keep`` on
the flop's net in ``nbf_rst_retime`` does not stop that. The netlist is
correct, but it still drives the reset of every unit from one flop. In a small
test a ``keep`` attribute on the ``always_ff`` of the flop kept the copies
apart.
   * - Proof
     - Unit
     - Property
     - Assumptions
     - Verdict
   * - ``tx_channel``
     - ``nbf_tx_channel``
     - Outputs are one-hot or off and never change polarity without off
       between, nothing drives before ``FireLatency + delay``, and after an
       abort only the clamp shows, once and for at most ``ABORT_CLAMP``
       cycles
     - none
     - passes (induction, depth 4)
   * - ``tx_seq``
     - ``nbf_tx_seq``
     - Every slot gives exactly one record, in slot order and by the cycle
       after the slot ends, with the flags of its slot start and the aborts
       during its event. A slot fires only with a good head entry of its own
       event and never with an inhibit, a clamp or a missing sync. Every slot
       with the receive flag gives exactly one trigger, ``FireLatency +
       T0_OFFSET`` after it, and no other trigger comes. Slots begin within
       their interval, sync window and grid cycle, in event order, and never
       past the frame's last or after a stop.
     - Any effective settings: ``FALLBACK_INTERVAL`` and every descriptor
       interval above ``FireLatency + T0_OFFSET``, ``SYNC_TIMEOUT`` of at
       least 1, a span above ``FireLatency`` and within its interval. A
       valid head is the next slot's descriptor and is not valid in the
       cycle after a frame start. One CTRL action a cycle, ``sample_i``
       toggles.
     - passes (induction, depth 1), 62 s at a load of about 20
   * - ``tx_fetch``
     - ``nbf_tx_fetch`` at 2 elements, the checker replaced by a free
       outcome
     - Every fetch starts at the next descriptor in event order, at most once
       and at most two ahead of the next slot, never for a slot that has
       begun or past the frame, and within 2 cycles once it can. One burst is
       outstanding with its address held. Every beat of the live burst
       reaches the checker at its own index and no other beat does. The
       buffer holds at most two entries, and the head is valid exactly when
       the next slot's descriptor had its ``rlast`` beat two cycles before or
       earlier.
     - Any event and repeat count at base 0 and stride 256, a free AXI slave
       (``rlast`` on any beat, beats with no burst outstanding), slots in
       order while a frame runs.
     - passes (induction, depth 1), 20 s at a load of about 20

The properties alone are not inductive, so each harness adds helper
invariants that tie the unit's registers to the shadow state the properties
keep. In the sequencer, the slot timer holds ``I + 1`` less the cycles since
the last slot, and in a sync window ``I + SYNC_TIMEOUT + 1`` less them. The
receive trigger timer is one below the cycles the properties count to the
trigger, and the open record and the flight counter match the newest slot in
the queue of the properties. Slot 0 may wait for the old frame's trigger, so
there the invariants bound the wait by the limit the properties allow rather
than fix it. In the fetch, the entries are the next slot and the one after
it, the fetch position is as many descriptors ahead of the next slot as the
buffer holds, and an entry is complete exactly when the properties have seen
the ``rlast`` beat of its burst. With these invariants both proofs close at
depth 1.

The fetch properties compare positions only for equality. The last fetch
counts as ahead of the slots, and a descriptor as complete, only until its
slot begins. A frame that repeats forever wraps its 16-bit frame number, and
an order comparison would then take a descriptor of the new lap for one of
the old.
