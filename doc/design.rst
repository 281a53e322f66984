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
     - reset synchronizer (two flops that sample ``rst_ni``, so the reset
       asserts and releases on a clock edge)
   * - ``nbf_rst_retime``
     - one reset flop at the entry of every unit below, which takes the
       synchronizer's output on the next edge, so every unit enters and leaves
       reset on the same edge and its reset tree starts beside it. The outputs
       that another block samples fall with this flop through a timed path:
       ``m_axi_rready_o`` and ``pready_o`` are the flop itself, and
       ``m_axis_tvalid_o``, ``m_axi_arvalid_o`` and ``irq_o`` are gated by it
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
   * - ``nbf_token_delay``
     - line control token carried along the interpolator and summation
       latency, in ``nbf_interp`` and ``nbf_sum``
   * - ``nbf_line_ctrl``
     - line queue, cuts, swap decisions
   * - ``nbf_line_fetch``
     - table fetch schedule: pick, start, cancel, results, descriptors of
       untriggered lines, good table until its swap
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
lands in the sample period of the words beside it at the ports.
``trig_skip_i`` is registered beside it, and ``nbf_line_trigger`` keeps its
phase 0 level, so the qualifier of a trigger counted at a tick is the OR of
its two levels in that sample period. ``health_swap`` is a one-cycle pulse at the tick of every swap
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

Fetch start and cancel
----------------------

``start`` and ``cancel`` come from line control late in the cycle, so inside
the table fetch they only make the last choice in front of each register
they change. The fetch control makes its verdicts from registers (a failed
word, a matching CRC), and start and cancel gate them only for the result
and the good mark. The reader's stop is the ungated verdict or a cancel,
because a start overrides it there anyway. In the reader a start loads the
fetch registers, and a start or stop picks between the beat and burst counts
of the running fetch and those of the flushed one and keeps ``ARVALID`` low.

The burst address and length load for every burst that is ready, so only
``ARVALID`` waits for a start or stop, and ``m_axi_araddr_o`` and
``m_axi_arlen_o`` can change while ``ARVALID`` is low. The next address and
the issued count likewise advance in the cycle of a stop, which is harmless
because nothing reads them until the next start loads them. The
parser sets its CRC one cycle after a start, which is safe because the
start's kill leaves stage 2 empty in that cycle. The unit's large hold
margin puts hold buffers on the paths from ``start_i`` (see Nagoya-BF
synthesis and timing, Unit floorplans), and short paths leave room for
them.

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

``nbf_stream_out`` registers the token and beat on arrival and works on them
one cycle later. Its ports then feed flops directly, and the record and
truncation logic in front of the output FIFO has a whole cycle. It ORs the
beat flags of a line and its truncation into the line's record, fills in the
delivered count and moves the record into the line status queue.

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

A trigger with the skip qualifier puts ``TX_SKIPPED`` into the flags of its
new entry and nowhere else, so the line it cuts or empties keeps its own
flags, and a retirement, which builds its entry or joins a run without a
trigger, never carries it. Line control keeps the qualifier of the newest
triggered line in ``cut_skip_q``, beside the copies of its ``w0`` and length.
When a trigger empties that line and it joins the empty run of the entry
before it, the qualifier is ORed into the run's ``empty_skipped`` bit, and
``nbf_line_records`` adds ``TX_SKIPPED`` to the flags of every line of the
empty run when that bit is set. A count has room for one set of flags, and
unlike the table flags of a retired run the qualifier must not be lost on a
marked line, so the run keeps the OR. A line made empty that keeps an entry of
its own keeps its own ``TX_SKIPPED``. The merge counter of the stream output
ORs ``TX_SKIPPED`` like every other flag.

The retired run also keeps the table flags of its lines, taken from the
rejected table that each retirement drops. We keep only the flags that every
line of the run has (the first retirement sets them, each later one ANDs its
own in), because a count has room for one set of flags and a flag must never
be reported for a line whose own table did not set it. A retirement that takes
an entry of its own puts its table flags into the entry's flags.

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
entries, which ``queue_worst`` reaches. The ``line_queue`` proof is written
for this bound but is still undecided at product size. At ``GAP`` = 2,
``LAG`` = 7, ``MAX_LEN`` = 6 and a queue of 4 entries, where the same
derivation gives 2 + floor(7 / 3) = 4, the same harness proves it
(``line_queue_small``, see below). ``LAG``, ``GAP``, ``MAX_LEN`` and the
queue depth are parameters of ``nbf_line_ctrl`` and the modules under it for
that purpose, with the package values as defaults, and the depth must be a
power of two.

A line of length 0 would never close its window, so its entry would never
leave and the queue would fill. A commit therefore clamps the frame length to
1 .. 16384, which also keeps every line within the 14-bit output index.

Fetch schedule
--------------

``nbf_line_fetch`` schedules the table fetches of line control and starts one
at a time. It fetches for the oldest queued line whose table is still open or,
when there is none, for the next untriggered line of the frame. An
untriggered line whose fetch has started keeps its descriptor in one of four
pending slots until its trigger, its retirement or a commit or stop, and the
tag of a new untriggered fetch is the next line number plus the number of
slots in use.

Line control shows the fetch schedule the queue entry at the fetch pointer
and the events of the cycle: swap, trigger, empty line, retirement,
activation, commit and stop. It gets back whether the swapping line's table
is good, the oldest pending descriptor for a new entry, whether a trigger
cancels a fetch that cannot finish in time, and which result belongs to the
queued line at the fetch pointer. A retirement cancels the running fetch of an
untriggered line only while the fetch pointer is at the tail after any swap
in the same cycle, so line control works out that pointer as well.

The next table is picked one cycle before its start and held in ``pick_q``,
so the start decision only gates registered values into the fetch registers.
A fetch starts when the pick is valid, no fetch is running, no good table is
waiting for its swap, and the cycle has no commit, stop, swap, trigger,
retirement or activation. Because a tick changes the pick in a few known ways
only, the pick is worked out for the state after the tick rather than read
from the state before it. A queued line at the fetch pointer keeps the pick,
with its new length when a trigger cuts it. A trigger that pushes a line with
its table still open hands the pick to that line. Otherwise the pick is the
next untriggered line after the tick, with the table address one step on when
the tick takes a table. So a fetch can start in the cycle after any tick, and
triggers or retirements in every sample period never hold it back. Only a
fetch start, a result for a queued line and a swap of the line at the fetch
pointer leave the pick invalid for one cycle. A commit or stop is folded into
the pick as well, so a fetch that meets a commit starts one cycle later for
table 0 of the new frame. ``PickCurrent`` checks that a valid pick equals the
pick made from the current state, and ``StartNotHeldBack`` that a table that
can be fetched waits at most two cycles for its start.

The tick also works from values registered in phase 0. ``period_q`` is the
write index, which the ingest holds through the sample period. ``cut_q`` holds
the cut of the newest triggered line by a trigger at the next tick: whether
the trigger falls within that line and its gap, whether the line becomes
empty, and its new length. The newest line and its ``w0`` only change at a
tick, so both are exact at the tick (``PeriodHeldAtTick``, ``CutHeldAtTick``).
The cut reads copies of that line's ``w0`` and length (``cut_w0_q``,
``cut_length_q``), written when the line is pushed, instead of its queue
entry (``CutCopyMatches``). In the same way ``swap_ready_q`` holds the swap
test of every entry, made in phase 0 from the entry's ``w0`` and swap flag,
and the tick selects the bit at the swap pointer (``SwapReadyAtTick``). The
entries compare their ``w0`` with a register, ``swap_w0_q`` (see Read ports
of the queue), so no path runs from ``period_i`` into them. A
fetch result for a queued line steps the fetch pointer, and the tick's other
pointer updates follow. Line control carries the pointer through those
updates both with and without a result for the running fetch and selects one
at the end, so the tag compare of the result does not lead the pointer
compare chain. These three changes came from the layout run of line control
on ``810b5cd``, where
the worst setup paths started at ``swap_ptr_q`` after placement (-1.13 ns),
at ``tf_result_i`` after clock tree synthesis (-0.20 ns) and at ``period_i``
into ``cut_q`` after global routing (-0.29 ns). ``swap_w0_q`` came from the
fifth run, whose worst path after global routing (-0.014 ns) still ran from
``period_i`` through the shared subtractor into ``swap_ready_q``.
``nbf_line_trigger`` registers ``WATCHDOG - 1`` and whether ``WATCHDOG`` is 0
in the same way, so a write to ``WATCHDOG`` takes effect one cycle later.
The write index part of the trigger permission (index not 0, or past the
first period of the lock) is registered every cycle as ``index_ok_q``, and the
tick takes it from the copy made in phase 0 (``IndexOkHeldAtTick``). The
index holds through the sample period and ``past_first_q`` changes only at a
tick or while unlocked, so the copy is exact. ``ENABLE`` and the lock stay
live at the tick, because a ``CTRL`` write can land between phase 0 and the
tick, and they reach the tick at the depth of ``phase_i``, ``commit_i`` and
``stop_i``. This came from the layout run on ``6f8810f``, whose worst path
after global routing (-0.081 ns) ran from ``period_i`` through the
permission into the queue entries.

A result does more than step the pointer. It ends the running fetch and
decides the descriptor of an untriggered line, and both change whether a
trigger at the same tick pushes its line with the table still open, which the
pointer updates and the pick read. A path from ``tf_result_i`` through the
tag match and the pick into ``fetch_ptr_q`` would follow the 3.5 ns input
budget with about 25 cell levels. ``nbf_line_fetch`` therefore works out
the whole cycle twice, without and with a result for the running fetch: the
descriptors, the running fetch, the good table, the cancel, the swap verdict,
the open table of a pushed line and the pick. Both come from the registers and
the other inputs, and the tag match of the result only selects one. Line
control gets the open table of a pushed line for both outcomes
(``push_open_o``) and uses each in its own copy of the pointer updates. With a
result, the good table takes ``tag_q`` as its tag, which the result's tag
equals whenever it matches. For example, a trigger that comes with the
rejection of its line's table pushes the line closed and moves a fetch pointer
at the tail past it, while the same trigger without the result pushes it open
and leaves the pointer on it. Both pointers are ready before the result's tag
is compared.

Read ports of the queue
~~~~~~~~~~~~~~~~~~~~~~~

Every read of a queue entry by a pointer is a 32-way multiplexer per bit, so
line control keeps their number down where the schedule allows.

.. list-table::
   :header-rows: 1

   * - Port
     - Index
     - Reads
   * - fetch
     - ``fetch_ptr_q``, every cycle
     - table open, line number, settings and table address for the pick
   * - line
     - ``swap_ptr_q`` when its entry's swap test is set, else the running
       line's slot
     - line number, ``w0``, settings and table flags of the swapping line, or
       the running line's length. At a tick with a swap no run goes on into
       the next period, because the running line's last compute comes at the
       latest in the period before the swap period (``SwapEndsRun``). Line
       timing reads either only at the tick, so the select leaves out the
       phase
   * - near
     - the head in phase 0, the newest entry at the tick
     - line number, done and status. The records read the head in phase 0
       only, and the retirement, the cut and the empty line read the newest
       entry at the tick only. The newest triggered line is the newest entry
       whenever there is one (``LastTriggerAtTail``). The select is
       ``tick_q``, which loads the inverse of ``phase_i`` and equals it in
       every cycle but the first of a lock, when the queue is empty
       (``PhaseCopyMatches``), so the input budget of ``phase_i`` stays out of
       the port
   * - before the newest
     - ``tail_q - 2``, at the tick
     - the empty run and its ``TX_SKIPPED``, where an empty line joins
   * - swap flag
     - ``swap_ptr_q``
     - the swap flag, one bit, for the pointer steps in every cycle

The empty merge reads the entry before the newest one (``tail_q - 2``) on a
port of its own, because a copy of its run would be a register that the
``line_records`` proof knows nothing about. For the same reason the record,
the retired run and the empty run also check ``tick_q`` for their side of the
near port, and the empty run checks that the newest triggered line is the
newest entry, which changes nothing in a reachable state. A cut marks its
line ``ABORTED`` at once, and the
window close of an invalid line clears the flag again, so no cut bit is read
at the window close. The swap test of each entry compares its ``w0`` with the
one ``w0`` that swaps now (``period_i - (LAG - GAP - 1)``), because a pending
line swaps at exactly that age and is never older, so the entries share one
subtractor (``SwapReadyAtTick`` checks the test against the age at every
tick). The subtractor works one cycle ahead and loads ``swap_w0_q``, which
the entries compare with. At a locked tick it adds one, because the ingest
steps the write index at the same edge, so the register equals
``period_i - (LAG - GAP - 1)`` in every locked cycle (``SwapW0Current``).
At write index 600 with the product values, for example, the tick of period
599 loads 600 - 487 = 113, and phase 0 of period 600 tests every entry for
``w0`` = 113. In the cycle after the lock is lost the register is stale,
but the lock is lost only while line control is idle, so no entry waits for
its swap. A result for the swapping line in the cycle of its swap is taken
from the fetch result instead of the next state of the queue.

Formal proofs
-------------

``make formal`` runs every SymbiYosys file in ``dv/formal``, one proof per
file, and fails on any verdict but a pass.

Register file
~~~~~~~~~~~~~

The register proofs are
k-inductions on the real modules, with every input free except where the
table says otherwise, so they hold from any reachable state and not only
near reset. The modules are built with 16 channels, which only narrows the
channel mask ports. Each property compares a cycle with the one or two before it,
and the depth only has to cover that history and the reset. The same
properties are written as concurrent assertions in the RTL, which run in
every Verilator test.

The register file decodes the address in every cycle and registers the
decode beside the read mux: the write target (one flag per writable
register or group), the error log pop, the coefficient index, ``mapped`` and
``writable``. An access phase then reads, writes and answers from the copy
made in the cycle before it, which is the setup phase or a wait state, so
``paddr_i`` only reaches flops. This relies on the requester keeping the
address stable from the setup phase to the end of the access, as APB4
requires (``TargetHeld`` checks it in simulation). A write to ``CTRL`` in
the access phase of cycle A, for example, still sets ``ENABLE`` in cycle
A+1. The proofs below therefore all drive the APB4 protocol at the ports.
The decode moved into registers after the third layout run of the unit,
which failed by -0.011 ns after global routing from ``paddr_i`` into the
error log.

.. list-table::
   :header-rows: 1

   * - Proof
     - Module
     - Property
     - Depth
   * - ``regs_counters``
     - ``nbf_regs`` under the APB4 protocol
     - The 16 event counters at their full 32 bits and the 16-bit lost count
       of the error log step by at most one, hold at their top value and
       never wrap. A clear with an event leaves 1. A counter stepping to
       0xFFFFFFFF sets ``COUNTER_SAT``. Counter events and clears match the
       end-of-line beat and the APB write at the ports
     - 4
   * - ``regs_irq``
     - ``nbf_regs`` under the APB4 protocol
     - An interrupt event sets its status bit even when its clear lands in
       the same cycle, a clear alone drops the bit, a bit with neither holds,
       and ``irq_o`` is the OR of the enabled bits. Events and clears match
       the ports
     - 4
   * - ``regs_commit``
     - ``nbf_regs`` under the APB4 protocol, ``activate_i`` free
     - ``frame_o`` always equals the frame shadow as written with its byte
       strobes, ``commit_o`` and ``stop_o`` pulse in the cycle after their
       ``CTRL`` write, and the frame is steady in the commit cycle. A
       ``COEF_COMMIT`` that meets an activate stays pending and the activate
       takes the earlier bank
     - 4
   * - ``regs_commit_line``
     - ``nbf_line_ctrl``
     - No fetch starts in the cycle of a commit
     - 3

The second half of the commit rule, that the delayed fetch reads table 0 of
the new frame, is not proved. Its induction fails from unreachable queue
states in which a queued line carries the next line number, and we would
have to state the queue invariants to close it. The top-level test
``regs_commit_fetch`` covers it instead by moving a commit across the fetch
start one cycle at a time. Counter saturation cannot be reached in
simulation, so ``COUNTER_SAT`` is raised only in ``regs_counters``.

Table fetch
~~~~~~~~~~~

Each table-fetch wrapper
drives its unit from free inputs and an abstract AXI4 read slave. The slave
keeps the accepted bursts in order and delivers a beat of the oldest one
whenever its free ``rvalid`` input is high, so latency and gaps are arbitrary,
with free data and free responses. Line control is replaced by free start,
cancel and activate inputs that keep only its own rules: an activate comes
only for a good table and never with a cancel or a start. The slave marks
each burst with the fetch that requested it, and the properties compare the
unit against those marks.

.. list-table::
   :header-rows: 1
   :widths: 14 24 40 22

   * - Proof
     - Unit and size
     - Shows
     - Kind
   * - ``fetch_reader``
     - ``nbf_tf_reader``, bursts of 4 beats, 4 outstanding
     - A beat goes to the running fetch exactly when that fetch requested its
       burst, and its index counts the fetch's own beats. Beats of a stopped
       fetch are counted as discards until the last one arrives, and the
       reader is idle exactly when no burst is in flight. At most four bursts
       are in flight. Nothing past ``2 + Bs * As`` words is requested before
       the header is accepted, nor past ``WORDS`` after it.
     - unbounded, k-induction of length 2
   * - ``fetch_tags``
     - ``nbf_table_fetch``, one beam, bursts of 2 beats, 2 outstanding, CRC
       and segment buffers cut out with free outputs
     - A result carries the tag of the latest started fetch and comes once
       per fetch. A good result follows no cancel and no error response
       inside the table, and leaves no burst in flight. The good mark belongs
       to the latest fetch and drops at a cancel. Lane parameter writes come
       only from beats of the latest fetch before it was cancelled or
       answered, never in the clear cycle.
     - bounded, depth 16 (see below)

The depth of ``fetch_tags`` is chosen so that it holds the longest case it
is meant for. A fetch is cancelled with both bursts in flight, the next one
starts, the old beats drain and the new fetch's table arrives whole and is
found good. A cover run of the wrapper reaches that good result at cycle 13,
and the shortest good table alone takes about 11 cycles. With four
outstanding bursts the same case needs about 20 cycles, which took too long
to prove, so the limit of four and the discard accounting behind it are left
to ``fetch_reader``, which has no bound.

Cutting out the CRC and the buffers can only add behaviour (any CRC verdict,
any busy time), so a property that holds with them cut holds for the real
units. In simulation the corresponding rules run as concurrent assertions
on the units' own state: ``BeatsMatchBursts``, ``BeatsWithinBursts``,
``NoBeatOverflow`` and ``NoBurstOverflow`` in ``nbf_tf_reader``, and
``ResultTagOfFetch``, ``LaneWriteAfterHeader``, ``GoodLeavesNoBeats`` and
``BusyOrGood`` in ``nbf_table_fetch``.

Line control and stream output
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

These proofs read the RTL without its concurrent assertions, which run in
Verilator, and check immediate assertions in a small harness beside each
unit. Each one is an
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
   * - ``line_records_0`` to ``line_records_3``
     - ``nbf_line_ctrl`` at product size with 16 channels
     - Every trigger and retirement is covered by exactly one record, in line
       order, for any inputs, with the outputs of line timing and the window
       unit left free. The queue is assumed to hold at most 30 entries, which
       ``line_queue`` is written to show. The invariants are split by queue
       slot among the four proofs.
     - passes (induction, depth 1), under 3 minutes each
   * - ``line_queue``
     - ``nbf_line_ctrl`` with line timing and the window unit, at product
       size with 16 channels
     - The queue never holds more than 30 entries (``QueueWithinBound``), and
       every queued line leaves as its record by ``w0 + L + LAG + 2``, or one
       period later as the second record of a split entry
       (``LineRecordInTime``). Any register value, trigger pattern, commit,
       stop and mask input, and any verdict on a line's table at its swap.
       The write index counts as the ingest makes it, and the lock drops
       only while the block is disabled and idle.
     - undecided: the induction (depth 1) did not finish in 42 minutes of
       CPU time without a limit, and ``make formal`` stops it after 10
       minutes
   * - ``line_queue_small``
     - as ``line_queue``, at ``GAP`` = 2, ``LAG`` = 7, ``MAX_LEN`` = 6 and a
       queue of 4 entries
     - The queue never holds more than 4 entries, the bound derived as for
       the product, and every queued line leaves as its record by
       ``w0 + L + LAG + 2``, so every record is out within ``LAG + MAX_LEN +
       3`` = 16 periods. Same assumptions as ``line_queue``.
     - passes (induction, depth 1), 119 s at a load of about 20

The four ``line_records`` proofs replace a single one that took 432 s on a
quiet machine and 1,541 s in ``make formal``, close to its limit of 1,800 s.
Each of them checks the invariants of eight queue slots, the first also those
of the record stage, and assumes that all invariants of the four held in the
cycle before. The first cycle in which an invariant failed would follow a
cycle in which all held, and there the proof that checks it shows that it
cannot fail, so the four together prove what the single proof did. The
harness also names the head and the newest entry slot by slot rather than
reading them through an index, which shortens the induction step, and the
proofs skip the two ``check`` passes of ``prep``, which took 30 of the 38
seconds before the solver starts (``make elab`` checks the design).

``line_records`` leaves the write index and line timing free, so on its own
the queue could fill up there, and it needs the bound as an assumption.
``line_queue`` keeps the real line timing and the write index instead, and
does not assume the bound. Its base case passes, but its induction step has
not been decided yet at product size. Until it is, the bound and the record
time of the product rest on the derivation above, on ``queue_worst`` and on
the two assertions, which run in every simulation, and on
``line_queue_small``, which proves them with the same harness at the smallest
line timing at which triggers, retirements, empty lines and cuts still meet.
There ``GAP`` = 2 is the least the trigger's quiet counter of
``clog2(GAP)`` bits allows. ``LAG`` must be at least ``2 GAP + 2`` so that
the last trigger that makes a line empty comes before the tick that decides
its swap: at ``LAG`` = 5 a bounded run of the harness fails in 13 steps with
a line made empty in the tick of its swap, which line timing then runs.
``LAG`` = 7 also leaves one period in which a trigger cuts a line before that
tick, and ``MAX_LEN`` = 6 = ``LAG - GAP + 1`` is the shortest line that a
trigger can cut while it computes. A queue of 4 entries is the smallest power
of two that holds the bound. One-off cover runs at these values reached the
queue at 4 entries, a split record of a cut entry, cuts before and at the
swap tick and during the run, empty lines and retirements both folded into
the entry before them and in entries of their own. Earlier runs of the
harness with fewer invariants ended in induction counterexamples within
minutes, each an unreachable state that the invariants now exclude. Checked
one at a time, the invariants that stay open at product size are the age and
position bounds, which name every queue slot.

The harness states where each queued line is in its life, as a function of
its age ``period - w0`` and its length. A line waits for its swap up to age
487. Then it is in exactly one stage of line timing (the swap period, its run,
the close, the mask query or the masks) at the ages that the line timing
gives. Once done, it is the head and leaves in the next phase 0, or one
period later when it sends two records, so no line ever waits behind another
done line. Neighbouring lines are at least ``GAP + 1`` periods apart, and a
line that is not done is older than the next one by at least its length plus
``GAP``. The successor of the head is then at most 491 periods old, and the
ages of the other entries count the queue down to 30. Retired and empty lines
keep an entry of their own only at the head and only for the cycle before
they leave. A line's record leaves line control in the token of the period
after its entry leaves, which gives the bound in the interface
specification. Lines made empty or retired go out with the entry before
them, so the same ages cover them.

Line control registers its fetch pick, the write index of the tick and the
cut of the newest line, so the harness also states that each of them equals
what line control would work out from the state at the cycle it is used. A
valid pick matches the pick logic for the current queue or frame, and the
write index and the cut in phase 1 match the current period and newest line.
Without them, the induction step fails at the length bound of the pending
descriptors, which a fetch start copies from the pick. Since the pick is
worked out for the state after the tick, the harness also bounds the fetch
pointer: it stays within the queue, never behind the swap pointer, past every
line that is done, and at an open table only before that line's swap. The copies of the
newest line's ``w0`` and length that the cut works from match that line's
entry. While locked the registered swap ``w0`` is the period minus
``LAG - GAP - 1``, and in phase 1 the registered swap test of every entry
matches its swap flag and age, and the registered trigger permission matches the period
and the first-period flag. While the queue holds an entry, the phase copy
that selects the shared read ports equals the phase. A line that is not older than the next one by its length
plus ``GAP`` is an invalid line that was done before the next trigger could
cut it, and the harness names it by the age of its masks. A bound on its age
would do at product size but at small ``GAP`` also admits a valid line of
length 1, and the small proof then fails in the induction step.

The datapath that carries the tokens from line control to the stream output
is not part of any proof. The scoreboard checks the end-of-line beat at the
stream port in simulation and allows ``w0 + L' + LAG + 64`` periods plus the
stalled cycles.

Sample memory
~~~~~~~~~~~~~

The data check of the pair write lives in the harness only. Every other
property of this proof is also a concurrent assertion in the RTL.

.. list-table::
   :header-rows: 1
   :widths: 16 12 40 32

   * - Proof
     - Size
     - Properties
     - Method
   * - ``sample_mem``
     - 1 channel, 4 beams
     - Every completed pair is written on port A in the cycle after its odd
       sample, at its own ring slot and with its own two samples, and nothing
       else is written (``A_PairWritten``, ``A_PairWriteOnPortA``,
       ``A_WriteOnlyForPair``). A lane reads only pairs that are written and
       not yet overwritten (``A_ReadWritten``, ``A_ReadNotOverwritten``).
     - Bounded, 80 cycles from a full ring with no lane started.

The sample memory proof runs under the specification's legal timing. The
write index advances by one per period and starts 16 periods before it wraps.
A line starts at any period at least two periods after the previous line's
last output, each lane takes any delay from 0 to ``TAU_MAX`` at the start, and
at every output the delay moves by at most 8 sixteenths (twice the largest unit) and
stays in range. The step is derived from that delay, so the read position
moves by 0, 1 or 2 samples. Lines can stop after any output, which also covers
aborted lines. The proof starts with a ring that has been written for longer
than it is deep and with no lane started, because reaching that state from
reset takes over 500 periods. Lines that start before the ring is first full
after a lock are therefore not covered by the proof, only by the simulation
assertions. The SRAM contents stay out of the proof because none of the
properties depends on them.

The 80 cycles hold a whole first line of up to 24 outputs, which is three
rotations of the 8-period slot pattern, or a short first line, the refill of
its lookahead after it and the start and first outputs of a second line.
Every start period, slot offset, delay and step sequence is free within those
cycles. Longer lines are not covered by the proof. We argue that they add
nothing new, because while a line runs a lane keeps a fixed distance to the
write index. The harness asserts this along with the properties: the read
pointer, lookahead count, pending reads, half-pair flag and window deficit of
each lane always add up to the sample its window must reach, and that sample
trails the write index by ``LAG - 3`` minus the coarse delay while the line
runs. Within 6 idle periods after a line the lookahead is full and the window
needs nothing, so an idle lane never reads.

We also tried an unbounded proof by k-induction with these invariants. It did
not finish within 40 minutes at depth 16 and was dropped. The proof also does
not show that the window is full at every compute (``A_WindowFullAtCompute``),
which did not close by induction at depth 20, so that property is checked only
in simulation. The limit of 8 sixteenths per output matters here. When the
harness allowed any step of 0 to 2 on every output, a bounded run found a
compute with the window short. That is expected, because steps of 2 on
consecutive outputs need 2 samples per period and each beam of a four-beam
build gets 7 read slots in 4 pair periods, which is 1.75 samples per period.
