Nagoya-BF synthesis and timing
==============================

We synthesize ``nbf_top`` with Yosys in the stock OpenROAD flow for IHP
SG13G2 and time the netlist with OpenSTA inside OpenROAD at 96 MHz. The SRAM
macros are black boxes from the PDK (``sg13g2_sram``), selected in
``nbf_sram_1p`` and ``nbf_sram_2p`` by the define ``NBF_SRAM_MACRO``. There
is no placement at this stage, so wires are estimated with the wire load
models of the standard cell library and the clock is ideal.

Running it
----------

``make synth`` synthesizes and times the three blocks at their full size, one
after the other: ``make synth-rx`` the receive beamformer (``NCH`` = 64,
``NBEAM`` = 4), ``make synth-tx`` the transmit beamformer (64 elements) and
``make synth-flow`` the processor (4 beams). A block fails the target when a
setup path fails at the slow corner, and hold is left to the layout. ``make
synth-rx NBF_NCH=16 NBF_NBEAM=2`` builds the reduced receive size that the
gate-level check uses.
Each size has its own folders under ``build/syn`` (``results``, ``logs``,
``reports`` and ``objects``, then ``ihp-sg13g2/nbf_<NCH>x<NBEAM>/base``), so
the two builds can sit side by side. The summary of a run is printed and
written to ``build/syn/summary_nbf_<NCH>x<NBEAM>.txt`` and to
``build/syn/summary.txt``, and the full setup and hold path reports are
written beside it. ``syn/synth.sh --sta-only`` times an existing netlist again
without synthesizing it, with the same ``NBF_NCH`` and ``NBF_NBEAM`` variables
in the environment.

Every run starts with the flow's ``clean_synth``, because the flow does not
see changes to ``syn/config.mk`` or to the included headers. The flow and
OpenROAD use 4 threads.

Flow settings
-------------

.. list-table::
   :header-rows: 1

   * - Setting
     - Value
     - Reason
   * - ``SYNTH_HDL_FRONTEND``
     - ``slang``
     - the RTL uses packed structs, enums and package imports
   * - ``SYNTH_ARGS``
     - ``-noabc``
     - abc inside the generic synthesis script turns adders into ripple
       chains, the flow's later abc pass does not
   * - ``VERILOG_DEFINES``
     - ``-D NBF_SRAM_MACRO``
     - selects the macros in the SRAM wrappers
   * - SRAM views
     - every ``RM_IHPSG13_*`` name found in the two wrappers
     - LEF, GDS and the slow, fast and typical Liberty come from the PDK
   * - ``CORNERS``
     - ``slow fast``
     - setup at the slow corner, hold at the fast corner
   * - ``SYNTH_MEMORY_MAX_BITS``
     - 4096 (flow default)
     - an array above this size stops the run, because it must be a macro

Constraints
-----------

The constraints are in ``syn/constraint.sdc``.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``core_clock`` on ``clk_i``
     - 10.417 ns (96 MHz)
   * - Clock uncertainty
     - 0.25 ns, setup and hold
   * - Input delay on every input but ``clk_i``
     - 3.5 ns max, 0.3 ns min
   * - Output delay on every output
     - 3.5 ns max, 0.3 ns min
   * - Input drive on every input but ``clk_i``
     - ``sg13g2_buf_2``
   * - Load on every output
     - 20 fF
   * - False path
     - from ``rst_ni``

The drive and the load stand for the neighbour's flop and the wire to it, so
the port paths are timed into a real load and from a real edge. They are the
same for units and block tops. The configuration exports ``NBF_SDC_SCOPE``,
``block`` for a block top (``nbf_top``, ``nbf_tx_top``, ``nbf_flow_top``)
and ``unit`` for a unit laid out alone, and the SDC stops when it is missing.

The only exception is the false path from ``rst_ni``. The pin drives nothing
but the first of the two flops in ``nbf_rst_sync``, which synchronize it, so
its timing to the clock does not matter. The synchronized reset itself is
timed (setup at the retiming flop of every unit, recovery and removal at every
register). OpenSTA does not time through the clear pins of flops, so the
outputs that another block samples are gated by the retiming flop of their
unit, and their fall in reset is timed as a data path.

How the netlist is timed
------------------------

The netlist that Yosys writes is not ready for timing. Nets such as the
synchronized reset and ``phase`` (12,731 and 2,478 pins in the reduced build)
are driven by a single flop with no buffer tree, and abc puts a buffer after
most gates. Timed as it is, the reduced build shows a setup WNS of -311 ns that is all
fanout. We therefore run ``remove_buffers`` and ``repair_design
-pre_placement`` in OpenROAD before timing and report that slack as the
result. The flow does the same later (it removes the abc buffers at floorplan
and builds fanout trees after global placement). The slack of the raw
netlist is still printed in the summary.

Logic depth in the path tables counts the cells after the launch register,
leaving out buffers. The team's budget is roughly 25 gate levels per stage.

Leaf modules
------------

The interpolation engine, the delay lane and the lane reader are the same
logic in every channel and lane, but slang gives each instance a module of its
own, so the flow would map the 128 engines one by one. ``syn/synth.sh``
therefore synthesizes each of the three as a design of its own, keeps them as
black boxes in ``nbf_top`` (``SYNTH_BLACKBOXES``), and joins the four netlists
into one database before timing (``syn/link_leaves.tcl``). The top and the
leaves run side by side. ``syn/strip_leaf_params.py`` removes the parameter
lists from the leaf instances in the top netlist, because the leaves are mapped
without them.

Results
-------

``make synth-rx``, ``make synth-tx`` and ``make synth-flow`` ran on commit
``24a1a1f`` with two threads each, beside two layouts, and all three meet
setup at the slow corner. The receive beamformer at 64 channels and 4 beams
has 1,990,826 cells after fanout repair and +2.342 ns of setup slack with no
failing endpoint (the worst path runs from ``penable_i`` to ``prdata_o``),
after 1,131 s of synthesis and about two hours in all. Line control changed
after that run (``3adca65``). The table below gives the other two blocks,
and the receive figures further down are from ``a4011f8``.

.. list-table::
   :header-rows: 1

   * - Figure
     - Transmit beamformer, 64 elements
     - Processor, 4 beams
   * - Synthesis run time
     - 963 s
     - 1,276 s
   * - Standard cells as synthesized and after fanout repair
     - 92,728 and 51,569
     - 408,993 and 215,981
   * - Standard cell area after fanout repair
     - 1,049,766 um2
     - 3,374,769 um2, plus 16 macros (2,401,638 um2)
   * - Setup WNS and failing endpoints, slow corner
     - +2.109 ns, 0
     - +1.504 ns, 0
   * - Hold WNS before clock tree synthesis, fast corner
     - -0.127 ns
     - -0.462 ns

The processor's worst paths run from the decimator's tail flag into the
accumulators of its filter lanes (35 cell levels).

The receive beamformer's runs below used ``make synth``, which then built that
block alone and is now ``make synth-rx``. Both sizes ran on commit ``a4011f8``, whose RTL is the release's: the reset
retiming flops, the skip qualifier and line control with the registered
trigger permission and the shared queue read ports. The runs shared the
machine with five unit layouts. The last column is the earlier product run on
``b768dc6``, before the fetch pick of line control and the APB read path were
registered.

.. list-table::
   :header-rows: 1

   * - Figure
     - NCH = 16, NBEAM = 2, ``a4011f8``
     - NCH = 64, NBEAM = 4, ``a4011f8``
     - NCH = 64, NBEAM = 4, ``b768dc6``
   * - Command
     - ``make synth NBF_NCH=16 NBF_NBEAM=2``
     - ``make synth``
     - ``make synth``
   * - Wall time of the command, synthesis and timing
     - 38 min
     - 98 min
     - 115 min
   * - Synthesis run time
     - 1,422 s
     - 1,943 s
     - 1,183 s
   * - Standard cells as synthesized
     - 400,629 (121,172 buffers)
     - 2,155,580 (396,654 buffers)
     - 2,150,463 (393,790 buffers)
   * - Standard cell area as synthesized
     - 5,458,238 um2
     - 29,365,059 um2
     - 29,291,583 um2
   * - SRAM macros and their area
     - 24, 2,231,683 um2
     - 80, 9,018,077 um2
     - 80, 9,018,077 um2
   * - Standard cells and area after fanout repair
     - 317,401 and 5,027,216 um2
     - 1,989,256 and 29,256,369 um2
     - 1,987,885 and 29,233,446 um2
   * - Setup WNS, slow 1p08V 125C
     - +2.395 ns
     - +2.051 ns
     - +1.151 ns
   * - Setup TNS and failing endpoints
     - 0 ns and 0
     - 0 ns and 0
     - 0 ns and 0
   * - Setup WNS of the raw netlist
     - -346.4 ns
     - -950.8 ns
     - -937.1 ns
   * - Hold WNS, fast 1p32V, before clock tree synthesis
     - -0.503 ns (26,483 endpoints)
     - -0.503 ns (113,305 endpoints)
     - -0.503 ns (112,112 endpoints)

Both builds meet setup at the slow corner at 96 MHz with more than 2 ns to
spare. Setup is timed at the slow corner and hold at the fast corner, with
both libraries loaded. Hold fails by up to 0.5 ns before clock tree
synthesis. The worst hold paths end at the data pins of the ring macros
(``u_sample_mem.g_chan[*].u_ring``), whose hold time at the fast corner is
0.37 ns on top of the 0.25 ns uncertainty. The flow fixes hold with buffers
after clock tree synthesis.

Registers per unit on ``a4011f8``:

.. list-table::
   :header-rows: 1

   * - Unit
     - NCH = 16, NBEAM = 2
     - NCH = 64, NBEAM = 4
   * - ``u_interp``
     - 8,384
     - 65,392
   * - ``u_sample_mem``
     - 8,499
     - 61,367
   * - ``u_delay_gen``
     - 1,918
     - 14,586
   * - ``u_ingest``
     - 1,701
     - 6,568
   * - ``u_line_ctrl``
     - 5,719
     - 6,055
   * - ``u_regs``
     - 3,245
     - 3,437
   * - ``u_stream_out``
     - 2,502
     - 3,046
   * - ``u_table_fetch``
     - 1,570
     - 2,828
   * - ``u_sum``
     - 833
     - 2,330

Worst paths
-----------

The table gives the worst path of each of the ten register groups with the
least slack in the product build on ``a4011f8``, at the slow corner after
fanout repair. Indices are folded, so one line stands for every bit and every
channel or lane copy of a register, and the ``Ends`` column counts them. Every
register group that is not in the table has at least 2.729 ns of slack.

.. list-table::
   :header-rows: 1

   * - Slack (ns)
     - Depth
     - Ends
     - Start
     - End
   * - 2.051
     - 36
     - 52
     - ``u_sum`` contribution tree, level 4
     - ``u_sum`` contribution tree, ``sum_o``
   * - 2.222
     - 25
     - 64
     - ``u_table_fetch.u_parser.hdr``
     - ``u_table_fetch.u_parser.crc_q``
   * - 2.260
     - 20
     - 1,024
     - ``paddr_i``
     - ``u_regs.cnt_q``
   * - 2.369
     - 3
     - 512
     - code macro ``A_DOUT``
     - ``u_table_fetch.u_buffers.seg_codes_o``
   * - 2.369
     - 3
     - 256
     - code macro ``A_DOUT``
     - ``u_table_fetch.u_buffers.codes_low_q``
   * - 2.475
     - 3
     - 32
     - ``penable_i``
     - ``prdata_o``
   * - 2.592
     - 35
     - 54
     - ``u_sum`` engine ``gain_q``
     - ``u_sum`` engine ``part_low_q``
   * - 2.703
     - 17
     - 480
     - ``paddr_i``
     - ``u_regs.log_mem_q``
   * - 2.708
     - 36
     - 78
     - ``u_sum`` engine ``sum2_q``
     - ``u_sum`` engine ``part_high_q``
   * - 2.729
     - 18
     - 32
     - ``paddr_i``
     - ``u_regs.log_lost_q``

No path fails, so nothing has to change in the RTL for synthesis at either
size. Line control, which led the table on ``b768dc6`` with its fetch pick
(30 to 33 levels, +1.53 ns), is no longer in it, and its worst group has at least
2.729 ns. The APB read path (``prdata_o``) is registered in the setup phase and
keeps only the gate by ``penable_i``. In the reduced build the worst path runs
from ``m_axi_arready_i`` to ``discard_beats_q`` of the table fetch reader (22
levels, +2.395 ns). Deep paths remain in the summation (35 and 36 levels,
above the team's budget of about 25, but with 2 ns to spare at the slow
corner) and the CRC of a whole 64-bit word in one cycle in the parser (25
levels). The APB write decode from ``paddr_i`` into the counters and the
error log (17 to 20 levels) is the one the register file's layout was short
on before its write decode was registered in the APB setup phase.

Layout
------

Each block is past the 40,000 cells that the requirements allow for a whole
layout. The reduced receive build is about 300,000 cells after fanout repair
and the processor 215,981 at four beams (146,700 in its units at one beam),
so both are laid out unit by unit, each unit at the smallest size its
parameters allow. The transmit beamformer is laid out whole at 16 elements
(unit ``tx``, about 37,000 cells). Every unit uses the same
``syn/config.mk`` and ``syn/constraint.sdc`` as synthesis.

``make pnr`` lays out every unit of ``syn/config.mk`` from RTL to a routed
and filled layout in ``build/pnr/<unit>``. It runs ``PNR_JOBS`` units at once
(two by default), each with its share of ``JOBS`` threads, writes the flow's
output of each unit to ``build/pnr/<unit>.log`` and ends with the summary of
``make pnr-report``, which fails the target when any unit misses or has no
reports. ``make pnr UNIT="<unit> ..."`` runs the units named.

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Size
   * - ``stream_out``
     - ``nbf_stream_out``
     - no parameters
   * - ``line_ctrl``
     - ``nbf_line_ctrl``
     - NCH = 2, NBEAM = 2
   * - ``regs``
     - ``nbf_regs``
     - NCH = 2
   * - ``ingest``
     - ``nbf_ingest``
     - NCH = 2
   * - ``delay_gen``
     - ``nbf_delay_gen``
     - NCH = 2, NBEAM = 2
   * - ``sum``
     - ``nbf_sum``
     - NCH = 2, NBEAM = 2
   * - ``interp``
     - ``nbf_interp``
     - NCH = 2, NBEAM = 2
   * - ``sample_mem``
     - ``nbf_sample_mem``
     - NCH = 2, NBEAM = 2, two 2P macros
   * - ``table_fetch``
     - ``nbf_table_fetch``
     - NCH = 16, NBEAM = 2, eight 1P macros
   * - ``tx``
     - ``nbf_tx_top``
     - NCH = 16, the whole transmit beamformer
   * - ``flow_regs``
     - ``nbf_flow_regs``
     - NBEAM = 1
   * - ``flow_framer``
     - ``nbf_flow_framer``
     - NBEAM = 1
   * - ``flow_mixer``
     - ``nbf_flow_mixer``
     - NBEAM = 1
   * - ``flow_decimator``
     - ``nbf_flow_decimator``
     - NBEAM = 1
   * - ``flow_corr``
     - ``nbf_flow_corr``
     - NBEAM = 1, four 1P macros
   * - ``flow_estimator``
     - ``nbf_flow_estimator``
     - NBEAM = 1
   * - ``flow_output``
     - ``nbf_flow_output``
     - NBEAM = 1

NCH = 2 is the smallest size at which every unit elaborates (the summation
tree needs two inputs). The table fetch stays at NCH = 16 because its code
rows are NCH bits wide and the smallest 1,024-word macro is 16 bits wide.

The processor's units are the children of ``nbf_flow_top`` at one beam, the
smallest count its register file accepts. They take the processor's file
list, and the mixer and the output take its memory limit for the sine table
and the output FIFO.

A unit passes when every net is routed, the detailed router reports no DRC
violation, and setup and hold slack are zero or more at both the slow
(1.08 V, 125 C) and the fast (1.32 V, -40 C) corner after extraction. The
summary script ``syn/pnr_report.py`` reads these figures from the flow's
metrics (``6_report.json``, ``5_2_route.json``) and from
``6_nbf_signoff.rpt``, which ``syn/pnr_signoff.tcl`` writes at the end of the
flow with the slack per corner and the count of unrouted nets. A missing
report or a line it cannot parse fails the unit.

Constraints at unit level
~~~~~~~~~~~~~~~~~~~~~~~~~

Every port of a unit gets the budgets of the top-level ports (3.5 ns max and
0.3 ns min on either side), so a path between two units is covered by the
output budget of one and the input budget of the other. The neighbours of a
unit are registers on the same clock tree, so the budgets are taken from the
clock pin of one of the unit's own registers (``-reference_pin``) rather than
from the ideal clock. After clock tree synthesis the tree delay is about
0.5 ns at the fast corner. Timed from the ideal clock, that delay had to be
made up by hold buffers on every register fed from a port, and in the stream
output those buffers then broke setup (-0.74 ns after global routing at the
FIFO entries, which timing repair did not recover).

``rst_ni`` of a unit is the synchronized reset and stays timed. It enters the
unit only at the data pin of the unit's retiming flop (``nbf_rst_retime``),
which asserts and releases every unit on the third edge after the top's
``rst_ni`` changes and drives the unit's own flops from beside them. The
inside of the unit is therefore one wire into one flop, and the outside gets
7.0 ns of the period instead of 3.5 ns for the wire from the synchronizer of
the top to the retiming flops of its units. This is the only port budget that
differs from the others, and the SDC gives the reason beside it. Every unit in
the table has such a flop. Before the retiming flop, the register file's reset
input reached about 3,000 flops through a chain of 16 buffers inside the
3.5 ns budget and missed recovery by 0.020 ns.
The false path from ``rst_ni`` and the budgets from the ideal clock apply to
the block tops only.

Hold repair still adds a buffer to many short paths, because the 0.25 ns
uncertainty also applies to hold and the flow repairs to a 0.2 ns margin.
``syn/pnr_repair.tcl`` therefore raises the resizer's limit on new buffers
from 20 % to 60 % of the cells. The first stream output run stopped at the
default limit after 3,168 hold buffers.

Power grid
~~~~~~~~~~

``syn/pdn.tcl`` adds a grid over the SRAM macros to the platform's grid. The
macro supply pins ``VDD!``, ``VDDARRAY!`` and ``VSS!`` are Metal4 rails, so
horizontal Metal5 stripes (2 um wide, 10 um pitch) cross them and connect to
the TopMetal1 stripes of the core grid. Both ``VDD!`` and ``VDDARRAY!`` join
the core ``VDD``. The macros keep a 10 um placement halo.

Unit floorplans
~~~~~~~~~~~~~~~

Most units take the platform's defaults at 40 % utilization. The others
differ as ``syn/config.mk`` gives with its reasons:

- The sample memory, the table fetch and the autocorrelator have fixed dies
  for their macros. The table fetch and the autocorrelator place their macros
  in rows along the top and the bottom edge with their pin edges facing the
  logic (``syn/tf_macros.tcl``, ``syn/corr_macros.tcl``), and their I/O pins
  go on the left and right edges.
- The interpolator, the register file and line control use 30 % utilization
  and a placement density of 0.40, and the interpolator and the register file
  put their pins four tracks apart. The first two have 1,606 and 1,307 ports,
  most of them the coefficient bank, and at the defaults detailed routing kept
  about 10,000 Metal2 shorts and spacing violations for hours.
- The table fetch repairs hold to a margin of 0.7 ns, because after detailed
  routing the clock reaches its macros later than global routing estimated,
  and the macros' hold time is 0.99 ns at the slow corner.
- The transmit block and the table fetch keep 0.3 ns of setup slack in timing
  repair (``SETUP_SLACK_MARGIN``). Hold repair otherwise fills the port paths
  with delay cells until their setup slack is zero, and detailed routing then
  takes a little more.

Layout results
~~~~~~~~~~~~~~

The table gives the latest layout of each unit that reached the end of the
flow. Every unit in it has every net routed and no DRC violation. The units
of the stream output, the ingest, the delay generator, the summation and the
sample memory ran on the commits named, and neither their RTL nor their
settings have changed since. The interpolator ran on ``2451661`` with the
floorplan settings that ``syn/config.mk`` now gives it. The runs used
``syn/pnr.sh`` with four threads, two at a time, beside simulations, on an
eight-core machine.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Setup slow / fast (ns)
     - Hold slow / fast (ns)
     - Result
     - Commit
     - Run time
   * - ``stream_out``
     - 22,136
     - +1.830 / +2.817
     - +0.393 / +0.157
     - met
     - ``29204d7``
     - 42 min
   * - ``ingest``
     - 2,728
     - +1.306 / +2.805
     - +0.447 / +0.178
     - met
     - ``29204d7``
     - 12 min
   * - ``delay_gen``
     - 3,225
     - +1.346 / +2.439
     - +0.419 / +0.176
     - met
     - ``29204d7``
     - 6 min
   * - ``sum``
     - 7,870
     - +1.238 / +2.799
     - +0.392 / +0.168
     - met
     - ``29204d7``
     - 13 min
   * - ``sample_mem``
     - 9,019 and 2 macros
     - +0.512 / +2.970
     - +0.344 / +0.127
     - met
     - ``4251fdd``
     - 17 min
   * - ``interp``
     - 31,839
     - +0.420 / +2.861
     - +0.371 / +0.080
     - met
     - ``2451661``
     - 168 min
   * - ``flow_framer``
     - 7,148
     - +0.541 / +2.487
     - +0.385 / +0.139
     - met
     - ``a3ab7b9``
     - 45 min
   * - ``regs``
     - 21,118
     - +0.651 / +2.368
     - +0.368 / +0.139
     - met
     - ``801b1b7``
     - 76 min
   * - ``tx``
     - 36,940
     - +0.320 / +2.104
     - +0.621 / +0.142
     - met
     - ``24a1a1f``
     - 159 min
   * - ``table_fetch``
     - 17,337 and 8 macros
     - +0.769 / +2.286
     - +0.576 / +0.192
     - met
     - ``a3ab7b9``
     - 53 min

Detailed routing of the interpolator went from 23,050 violations after the
initial route to 11,192 and 10,316 in the first two optimization iterations,
616 in the third and none in the fifth, and that of the register file from
15,133 to 7,482, 6,577, 343, 3 and none. The
table fetch at a hold margin of 0.5 ns met setup (+0.862 ns slow, +2.529 ns
fast) but missed hold at its macro inputs after routing, -0.078 ns at the
slow corner and -0.029 ns at the fast one (``24a1a1f``), where global routing
had estimated +0.500 ns. That path runs from ``bound1_row_data_q`` to
``A_DIN`` of a boundary macro, whose library hold time is 0.99 ns. Its margin
is 0.7 ns since.

Units not laid out
~~~~~~~~~~~~~~~~~~

Line control and six of the processor units have not been laid out on the
RTL of main, and ``make pnr`` fails for them until they are. No run of line
control has finished detailed routing. Its fetch cycle is now worked out with
and without a fetch result and the result's tag match only selects
(``3adca65``). At floorplan, after fanout repair, the path from
``tf_result_i`` into ``fetch_ptr_q`` has +4.58 ns, against +1.05 ns before,
and the worst path of the unit runs from ``period_i`` into ``cut_q``
(+1.99 ns). The processor units but the framer have been run to floorplan
only (see below).

Processor units at floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The seven processor units were run to the end of floorplan first, with ``NBF_PNR_CORES=2 syn/pnr.sh <unit> floorplan``, two at a time on the
shared machine. The autocorrelator ran on ``09430fc``, the estimator on
``2571ed1`` (with its entry registers) and the other units on ``3b5c27d``,
whose RTL and settings for them are the same. The cells are those of the
synthesis report. The setup slack is the worst at the slow
corner on the floorplan database, first as the flow leaves it (its metric
``floorplan__timing__setup__ws``) and then after ``remove_buffers`` and
``repair_design -pre_placement``, which build the fanout trees as
``syn/sta.tcl`` does. At this stage the clock is ideal and there are no wires.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells after synthesis
     - Setup slack at floorplan (ns)
     - After fanout repair (ns)
   * - ``flow_regs``
     - 11,772
     - -26.725
     - +2.165
   * - ``flow_framer``
     - 5,835
     - +1.013
     - +2.229
   * - ``flow_mixer``
     - 7,375
     - +1.358
     - +1.523
   * - ``flow_decimator``
     - 35,336
     - +2.870
     - +2.967
   * - ``flow_corr``
     - 35,075 and four macros
     - +1.481
     - +1.862
   * - ``flow_estimator``
     - 35,183
     - +2.967
     - +2.967
   * - ``flow_output``
     - 16,124
     - +2.052
     - +2.792

The register file's figure at floorplan is fanout. Its retiming flop drives
the reset pins and the ready term of the APB access decode (``pready_o``),
with no buffer tree before placement. With the trees built, its worst path
runs from ``penable_i`` to ``prdata_o``. The estimator's worst path used to
run from ``sum_beam_i``, after the 3.5 ns input budget, through the beam
select of the sum history and the first pair sum of the range average into
``av1_r0_q`` (27 cell levels, -0.178 ns at floorplan and +0.059 ns after
fanout repair on ``3b5c27d``), which left no margin for placement and wires.
The estimator now registers its sums and start at its entry and keeps its
latency with one output stage less, so every input ends at a flop after at
most two cells. Its worst figure is then the reset budget of its retiming
flop, and its worst logic path runs from the pair sums to the totals of the
average (``av1_r0_q`` to ``av2_r0_q``, 23 levels, +4.114 ns after fanout
repair).

The decimator, the autocorrelator and the estimator are close to 40,000 cells,
and one beam is their smallest size. The seven units add up to 146,700 cells,
so the whole processor at one beam is far past that size (it has not been
synthesized whole at one beam). The autocorrelator's floorplan placed its four
macros in the two rows of ``syn/corr_macros.tcl``, and its cells fill about
37 % of the core beside the macros.


Gate-level check
----------------

``make gls`` checks the netlist of ``make synth-rx NBF_NCH=16 NBF_NBEAM=2`` in
two ways. It reads the joined netlist that ``syn/synth.sh`` writes to
``build/syn/results/ihp-sg13g2/nbf_16x2/joined/nbf_top_joined.v``, which is
the top with the netlists of the interpolation engine, delay lane and lane
reader appended. The netlist must have been built from the RTL of the current
work tree, which ``syn/synth.sh`` records in
``build/syn/commit_nbf_16x2.txt``.

The scoreboard test runs the top-level testbench on the netlist in Verilator
with ``NBF_GLS`` defined, once for each beam mode of the reduced build
(``clean_b2`` seed 4 and ``clean_b1`` seed 3, two clean lines each). Verilator
cannot read the PDK cell models, so Yosys rebuilds each cell from its Liberty
function (``read_liberty -ignore_miss_func``) and flattens the cells into
their modules. The three leaf modules stay modules of their own, and the
script hands Verilator a ``no_inline`` entry for each of them, so each is
compiled once for all its instances. In ``make gls`` on the reduced build,
Yosys counts 780,723 gates in all, of which 239,315 are left in the top
module and 29,769 in one copy of each of the three leaves
(``build/gls/netlist.log``). The C++ is compiled at ``-O0``, because on a gate
netlist ``-O1`` takes the compiler several times as long and the tests run
for seconds only.

The SRAM macros are simulated by the behavioral models of ``nbf_sram_1p`` and
``nbf_sram_2p`` behind the macro port names (``dv/gls/nbf_sram_models.sv``).
Because the top is flat, the testbench cannot probe the lane delays of the
delay generator, so that check is off at gate level and the scoreboard alone
checks the output.

The reset check (``dv/gls/nbf_gls_reset.sv``) runs the netlist in Icarus with
the PDK cell models (``-gno-specify``), so every flop starts unknown. It
asserts ``rst_ni`` for eight cycles, releases it, runs 200 cycles with idle
inputs and then reads the ID register. It fails if any of ``pready_o``,
``pslverr_o``, ``irq_o``, ``m_axi_arvalid_o``, ``m_axi_rready_o``,
``m_axis_tvalid_o`` and ``m_axis_tlast_o`` is unknown at any falling edge
from the second cycle of reset on, or if the ID read does not return
0x4E42_4631.

``NBF_GLS_STEPS`` selects the steps (``reset``, ``scoreboard`` or both, the
default). A run with one step only prints the other as not run and fails.

Gate-level results
~~~~~~~~~~~~~~~~~~

``make gls JOBS=1`` passed on the netlist that ``make synth NBF_NCH=16
NBF_NBEAM=2`` built from the RTL of commit ``a4011f8``, which has the reset
retiming flops, the skip qualifier and the registered trigger permission of
line control, on a machine running five layouts and the product-size
synthesis beside it. The whole target took 14 minutes. It had passed before on
the netlists of ``810b5cd`` (22 minutes) and ``b768dc6``.

.. list-table::
   :header-rows: 1

   * - Step
     - Result on ``a4011f8``
     - Run time
   * - Reset from X, Icarus 13
     - passed, 215 checks of the control outputs with none unknown, ID
       register reads 0x4E42_4631
     - 73 s, build and run
   * - Netlist for Verilator, Yosys
     - written
     - 64 s
   * - Testbench build, Verilator 5.052
     - built
     - 596 s
   * - ``clean_b2`` seed 4
     - passed, 2 lines and 768 data beats compared
     - 8 s
   * - ``clean_b1`` seed 3
     - passed, 2 lines and 768 data beats compared
     - 10 s

To see that the gate-level scoreboard catches a netlist fault, we inverted
one gate output by hand in a copy of the Verilator netlist (the D input of
bit 20 of ``product_q[0]`` in the engine, so every engine is affected) and
built and ran the two tests on it with the commands of ``syn/gls.sh``. Both
tests failed with data mismatches from the first beat of the first line.

An earlier netlist failed the reset check because ``m_axis_tlast_o`` was
unknown in reset and for the 200 cycles after it. It came from the head entry
of the output FIFO, whose storage is not reset. The stream output now drives
TLAST and TUSER low while TVALID is low, and the check passes.
