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
     - ``tx_frame_t``
     - settings of the running frame, stable between frame starts
   * - ``frame_start_o``
     - logic
     - pulse in the cycle a frame starts, with ``frame_o`` already valid.
       The fetch drains a running burst, drops its entries and starts at
       event 0 of frame 0.
   * - ``flush_o``
     - logic
     - pulse at a stop or abort. The fetch drains a running burst, drops
       its entries and fetches nothing until the next ``frame_start_o``.
   * - ``slot_o``, ``slot_frame_o``, ``slot_event_o``
     - logic, [15:0], [15:0]
     - pulse in cycle ``S`` with the slot's frame number and event index.
       The fetch frees the slot's entry or, if the slot's descriptor is not
       fetched yet, never fetches it.
   * - ``fire_o``
     - logic
     - pulse in cycle ``S`` when the event fires. The array takes the head
       entry's elements and waveform at the edge that ends cycle ``S``.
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
The array takes ``ABORT_CLAMP`` from it too.
