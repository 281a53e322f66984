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

``make synth`` builds the product size (``NCH`` = 64, ``NBEAM`` = 4) and
``make synth NBF_NCH=16 NBF_NBEAM=2`` builds the reduced size used for layout.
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

Both sizes ran on commit ``a4011f8``, whose RTL is the release's: the reset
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
error log (17 to 20 levels) is the one the register file's layout is short
on (see Layout on the release RTL).

Layout
------

The reduced build is about 300,000 cells after fanout repair, which is far
more than the flow can route here in a working day (about 30,000 cells route
in an hour). We therefore lay out the block unit by unit, each unit at the
smallest size its parameters allow, with the same ``syn/config.mk`` and
``syn/constraint.sdc`` as synthesis. ``make pnr UNIT=<unit>`` runs one unit
from RTL to a routed and filled layout in ``build/pnr/<unit>``, and ``make
pnr`` runs every unit in turn. ``make pnr-report`` prints the summary table
again from the flow's reports, and a unit without reports shows as failed.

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

The I/Q and color-flow processor is 209,653 cells at four beams
(``make synth-flow``), so it is laid out unit by unit too, from the children
of ``nbf_flow_top`` at one beam, the smallest count the register file
accepts. These units take the processor's file list, and the mixer and the
output take its memory limit for the sine table and the output FIFO. The
transmit beamformer is laid out whole at 16 elements (unit ``tx``).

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

Layout results
~~~~~~~~~~~~~~

The runs below were made on a shared machine with two or three cores each.
Six runs reached the end of the flow, and ``make pnr-report`` prints their
summary lines (every unit but the register file passes):

.. code-block:: text

   unit           cells macros   area um2 setup slow setup fast hold slow hold fast   DRC unrouted  result commit
   stream_out     22052      0     387354      2.055      5.126     0.356     0.154     0        0  met    ad009fe
   regs           18996      0     366739     -0.425      1.679     0.359     0.172     0        0  FAIL   b768dc6
   ingest          2762      0      41606      2.941      5.170     0.392     0.176     0        0  met    c47dd3c
   delay_gen       3262      0      50460      1.430      2.468     0.386     0.182     0        0  met    8743ff3
   sample_mem      9003      2     340376      0.757      4.283     0.303     0.118     0        0  met    8743ff3
   sum             7797      0     127150      0.722      4.298     0.379     0.162     0        0  met    810b5cd

For the runs that did not reach the end of the flow, the figures come from the
flow's metrics (``logs/.../*.json``) and reports of the last stage that each
run finished. Slack after global routing is the flow's estimate from the
global routes.

.. list-table::
   :header-rows: 1

   * - Unit
     - Size
     - Cells
     - Result
     - Command and commit
   * - ``stream_out``
     - no parameters
     - 12,330 after synthesis, 21,159 after clock tree synthesis and hold
       repair (5,323 hold buffers)
     - failed setup, -0.233 ns at the slow corner after global routing
       (hold +0.205 ns). Detailed routing was unfinished, with 8,763
       violations after its first iteration, when the run was stopped
     - ``make pnr UNIT=stream_out``, ``bba29df``
   * - ``stream_out``, second run
     - no parameters
     - 12,819 after synthesis, 22,052 at the end (5,820 hold buffers),
       387,354 um2
     - passes. Every net routed, no DRC violation, setup +2.055 ns (slow)
       and +5.126 ns (fast), hold +0.356 ns (slow) and +0.154 ns (fast).
       Detailed routing went from 9,393 violations to none in five
       iterations. The run took about 115 minutes
     - ``NBF_PNR_CORES=2 make pnr UNIT=stream_out``, ``ad009fe``
   * - ``regs``, first run
     - NCH = 2
     - 11,899 after synthesis, 18,941 after clock tree synthesis and hold
       repair (2,298 hold buffers), 18,996 at the end, 366,739 um2
     - failed setup, -0.425 ns slow and +1.679 ns fast at the end (-0.543 ns
       after global routing, every failing endpoint a bit of ``prdata_o``),
       hold +0.359 ns slow and +0.172 ns fast, no DRC violation, no
       unrouted net. Detailed routing went from 14,269 violations after its
       first iteration (mostly shorts and spacing on Metal2) to none after
       the seventh. The run took 2 hours 42 minutes
     - ``NBF_PNR_CORES=2 make pnr UNIT=regs``, ``b768dc6``
   * - ``regs``, second run
     - NCH = 2
     - 18,695 after clock tree synthesis and hold repair (4,367 hold
       buffers), 18,752 after global routing
     - failed setup, -0.020 ns at the slow corner after global routing (TNS
       -0.150 ns, 8 endpoints, all recovery checks of the reset), hold
       +0.200 ns. We stopped the run at the start of detailed routing
     - ``make pnr UNIT=regs``, ``5c6fde5``
   * - ``ingest``
     - NCH = 2
     - 2,190 after synthesis, 2,762 after clock tree synthesis and hold
       repair (522 hold buffers) and at the end, 41,606 um2
     - passed. Setup +2.941 ns slow and +5.170 ns fast, hold +0.392 ns slow
       and +0.176 ns fast, no DRC violation after the fifth iteration of
       detailed routing, no unrouted net. The run took 17 minutes
     - ``make pnr UNIT=ingest``, ``c47dd3c``
   * - ``line_ctrl``
     - NCH = 2, NBEAM = 2
     - 36,959 after synthesis
     - no result. Setup -0.909 ns at the slow corner after detailed
       placement, before clock tree synthesis and timing repair (33,440
       cells). We stopped the run in clock tree synthesis after about
       50 minutes, and its worst paths were not analysed
     - ``make pnr UNIT=line_ctrl``, ``c47dd3c``
   * - ``line_ctrl``, after the fetch pick was registered
     - NCH = 2, NBEAM = 2
     -
     - no result. The run was started on ``66cb1fd`` and stopped in
       synthesis, because a unit of this size could not finish in the
       time that was left. After floorplan the unit's worst setup slack
       is +0.19 ns at 24 levels (``tf_result_i`` to ``fetch_ptr_q``),
       against +0.36 ns at 21 levels before the change
     - ``syn/pnr.sh line_ctrl floorplan``, ``937c03d``
   * - ``line_ctrl``, third run
     - NCH = 2, NBEAM = 2
     - 37,245 after synthesis
     - stopped in detailed routing to start the fourth run. Setup -1.13 ns
       after detailed placement (``swap_ptr_q`` through the swap test to the
       descriptors ``pend_q``), -0.20 ns after clock tree synthesis
       (``tf_result_i`` through the fetch pointer updates to
       ``fetch_ptr_q``), and -0.291 ns after global routing and timing repair
       (``period_i`` into ``cut_q``), with 933 failing endpoints before the
       repair
     - ``make pnr UNIT=line_ctrl``, ``810b5cd``
   * - ``line_ctrl``, fourth run, with the swap test, the cut copies and the
       fetch pointer changes
     - NCH = 2, NBEAM = 2
     - 41,915 after synthesis, 44,794 after global routing
     - no result. Setup -0.70 ns after detailed placement, 0.00 ns after
       clock tree synthesis, and -0.081 ns after global routing and timing
       repair at one endpoint (``period_i`` through the trigger permission of
       ``nbf_line_trigger`` into the queue entries), hold +0.201 ns. The run
       was in the first iteration of detailed routing when the results were
       written down
     - ``make pnr UNIT=line_ctrl``, ``6f8810f``
   * - ``line_ctrl``, floorplan only, before and after the registered trigger
       permission and the shared read ports
     - NCH = 2, NBEAM = 2
     - 41,867 after synthesis on ``4c6dee1``, 42,177 with the skip qualifier
       (``efa37d2``), 39,004 after the changes (``02cae76``), 674,088 um2
       and 640,564 um2 of cells before and after
     - floorplan with ideal wires, cells on the path with buffers. Worst
       setup +1.461 ns at 31 cells (``tf_result_i`` to ``fetch_ptr_q``) on
       ``4c6dee1``, +1.184 ns at 33 cells on ``efa37d2`` and +1.813 ns at 28
       cells on the same path after. From ``period_i`` into the queue
       entries +2.922 ns at 27 cells and +2.423 ns at 31 cells before, no
       path after. The worst path from any input into the queue entries is
       then +3.151 ns at 25 cells (``commit_i``), against +3.237 ns at 23
       cells from ``enable_i`` and ``locked_i`` before. No layout run has
       been made on the changes
     - ``syn/pnr.sh line_ctrl floorplan``, ``4c6dee1``, ``efa37d2``,
       ``02cae76``
   * - ``delay_gen``
     - NCH = 2, NBEAM = 2
     - 2,338 after synthesis, 3,262 at the end, 50,460 um2
     - passes. Setup +1.430 ns slow and +2.468 ns fast, hold +0.386 ns slow
       and +0.182 ns fast, no DRC violation, no unrouted net. The run took
       65 minutes
     - ``make pnr UNIT=delay_gen``, ``8743ff3``
   * - ``sample_mem``
     - NCH = 2, NBEAM = 2, two ``RM_IHPSG13_2P_256x32_c2_bm_bist``
     - 5,363 after synthesis, 9,003 at the end (2,634 timing repair
       buffers), 340,376 um2 of which 192,533 um2 are the macros
     - passes. Setup +0.757 ns slow and +4.283 ns fast, hold +0.303 ns slow
       and +0.118 ns fast, no DRC violation, no unrouted net. The power
       check finds every shape of ``VDD`` and ``VSS`` connected, with a
       worst IR drop of 2.85 mV on ``VDD`` at the slow corner. The run took
       2 hours 18 minutes on a machine loaded about twofold
     - ``make pnr UNIT=sample_mem``, ``8743ff3``
   * - ``table_fetch``, first run
     - NCH = 16, NBEAM = 2, eight 1P macros
     - 14,222 routed nets after timing repair
     - failed global routing with congestion after 30 extra iterations.
       Average use was 17 %, but Metal2 (2,522), Metal3 (1,085) and Metal4
       (1,093) had overflowing edges, at most 3 tracks each, where
       placement had packed the cells against the macro pins at the
       platform's density of 0.65. The second run places at 0.40
     - ``make pnr UNIT=table_fetch``, ``66cb1fd``
   * - ``table_fetch``, second run
     - NCH = 16, NBEAM = 2, eight 1P macros
     - 8,728 after synthesis
     - no result. Placement at a density of 0.40 reached a weighted
       routing congestion of 1.77 and the run was stopped in global routing
     - ``make pnr UNIT=table_fetch``, ``612f560``
   * - ``interp``
     - NCH = 2, NBEAM = 2
     - 36,178 after synthesis
     - no result. Setup +0.275 ns and hold +0.201 ns at the slow corner after
       global routing. Detailed routing had reached 60 % of its first
       iteration with 13,341 violations after 31 minutes when the run was
       stopped
     - ``make pnr UNIT=interp``, ``8743ff3``
   * - ``interp``, second run
     - NCH = 2, NBEAM = 2
     - 36,178 after synthesis, 31,485 after global routing
     - no result. Setup +0.275 ns and hold +0.201 ns at the slow corner after
       global routing, with no setup repair needed. Detailed routing ended
       its first iteration with 30,524 violations after 30 minutes and
       was in the second when the results were written down
     - ``make pnr UNIT=interp``, ``810b5cd``
   * - ``sum``
     - NCH = 2, NBEAM = 2
     - 6,025 after synthesis, 7,797 at the end, 127,150 um2
     - passes. Setup +0.722 ns slow and +4.298 ns fast, hold +0.379 ns slow
       and +0.162 ns fast, no DRC violation after the fifth iteration of
       detailed routing, no unrouted net. The run took 72 minutes
     - ``make pnr UNIT=sum``, ``810b5cd``

The first ``regs`` run failed on the APB read path. ``prdata_o`` was
combinational from ``paddr_i`` through the address decode and the read mux,
so the path had to fit between the two 3.5 ns port budgets. The worst bit
(``paddr_i[2]`` to ``prdata_o[10]``) took 3.7 ns for a mux4, eight cell levels
and the buffers of the address fanout. The read mux, ``mapped`` and
``writable`` are now registered in every cycle, and the access phase returns
the value registered in the cycle before it (the setup phase, when
``paddr_i`` is already stable). A read therefore sees the registers one cycle
earlier than before. The error log pop now also needs the valid bit of the
registered entry, because a push in the setup phase of an empty log would
otherwise be popped without being read. The top-level tests ``registers``,
``regs_reset_access``, ``regs_irq_sources``, ``regs_log_counters``,
``regs_shadow_timing``, ``regs_commit_fetch``, ``reset_first_cycle``,
``reset_all_ports``, ``watchdog`` and ``random_errors`` pass on the change, as
do ``make lint`` and ``make elab``.

In the second run the read path is no longer among the twelve worst paths of
the clock group, whose worst path has +0.15 ns and ends at
``coef_shadow_q`` (from the global routing result, timed again with its
parasitics). The remaining failure is the recovery check of the reset at the
coefficient outputs (``coef_o[7xx]``), 8 endpoints at -0.020 ns. The unit's ``rst_ni`` enters
with the 3.5 ns input budget and reaches about 3,000 flops through a chain of
16 buffers (``place*`` cells, mostly ``sg13g2_buf_1``) that placement built
instead of a balanced tree, so the miss is in the reset buffering and not in
the logic. In the first run the same check had 0.76 ns of slack. Both
attempts of this unit are used. Its best figure is the -0.020 ns of the
second run after global routing, and the best figure at the end of the flow is
the -0.425 ns of the first run.

Detailed routing is the slow part of every run here. The first iterations of
the first ``regs`` run took about 21 minutes each on the shared machine. Global
routing reports no overflow on any layer, and the violations of the first
iterations were cleared by the detailed router itself.

In the first run of the stream output, the failing path started at ``tok_i``
(the line number of the token from the summation) and ended at the FIFO
entries (``u_out_fifo.mem_q[*][*]``). It compared the token's line number with
``cur_line_q``, decided ``fifo_push`` and decoded the write enable of the 32
entries, 12 cell levels after the 3.5 ns input budget plus a buffer tree for
the fanout. The token and beat inputs of ``nbf_stream_out`` are now
registered before any use, so every decision is made one cycle later from
registers. In the second run the worst setup path starts at ``cur_line_q``
and goes through the same compare and decode with +1.50 ns after global
routing. That run predates one later change to the unit, which counts only
registered tokens that carry data or a record in ``busy_o`` (two gates on an
output), and was not repeated.

The power grid over the SRAM macros went through the ``sample_mem`` run.
Placement of the grid gave 32 warnings that no Metal4 to Metal5 via fits
where a stripe only grazes the end of a ``VDD!`` rail (0.07 um of overlap),
and the flow's power check afterwards found every shape of ``VDD`` and
``VSS`` connected.

Layout with the reset retiming flop
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Commit ``92a1c88`` gives every unit a retiming flop for its reset
(``nbf_rst_retime``) and moves the unit's ``rst_ni`` budget to 7.0 ns (see
Constraints at unit level). Commits ``989685f`` and ``ea00ed3`` change the
floorplans of the interpolator and the table fetch and nothing else, and
``716e302`` only documentation, so the runs on all four commits have the same
RTL and constraints. The runs below used ``syn/pnr.sh`` with ``NBF_PNR_CORES=2``, at
most three at once, on the shared machine, whose load average stood between
18 and 34 on its eight cores during these runs, so every step took two to
three times as long as in the runs above. Line control, the register file and
the stream output were not run, because their RTL is changing on another
branch, and the sample memory had no free slot before the results were
written down.

.. code-block:: text

   unit           cells macros   area um2 setup slow setup fast hold slow hold fast   DRC unrouted  result commit
   ingest          2848      0      42520      2.303      2.804     0.426     0.178     0        0  met    92a1c88
   delay_gen       3271      0      51184      1.693      2.581     0.423     0.176     0        0  met    92a1c88

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Command and commit
   * - ``ingest``
     - 2,848 at the end, 42,520 um2
     - passes. Setup +2.303 ns slow and +2.804 ns fast, hold +0.426 ns slow
       and +0.178 ns fast, no DRC violation, no unrouted net. The worst
       setup check is now the recovery of the retiming flop from ``rst_ni``
       with its 7.0 ns budget (+2.30 ns slow). The worst path through logic
       has +2.96 ns at the slow corner. About 50 minutes
     - ``syn/pnr.sh ingest``, ``92a1c88``
   * - ``delay_gen``
     - 3,271 at the end, 51,184 um2
     - passes. Setup +1.693 ns slow and +2.581 ns fast, hold +0.423 ns slow
       and +0.176 ns fast, no DRC violation, no unrouted net. About 50
       minutes
     - ``syn/pnr.sh delay_gen``, ``92a1c88``
   * - ``sum``
     - 7,863 after global routing
     - no result. Setup +0.751 ns and hold +0.201 ns at the slow corner
       after global routing, no overflow. Detailed routing ended its first
       iteration with 3,685 violations and was stopped in the second. The
       unit was run again to the end on the release RTL (below)
     - ``syn/pnr.sh sum``, ``716e302``
   * - ``interp``, third run, pins at four tracks
     - 34,984 after synthesis, 30,806 after clock tree synthesis, 30,919
       after global routing
     - no result. Setup -0.009 ns (TNS -0.015 ns) and hold +0.201 ns at
       the slow corner after global routing, no overflow. The run was
       stopped at the start of the first iteration of detailed routing,
       after 2 hours 9 minutes
     - ``syn/pnr.sh interp``, ``ea00ed3``
   * - ``table_fetch``, third run, macros in rows at the top and bottom edge
     - 8,728 after synthesis, 13,684 after clock tree synthesis (2,070 hold
       buffers), 13,832 after global routing
     - no result. Global routing routed every net with no overflow (both
       earlier runs failed there). Setup -0.205 ns (TNS -0.238 ns) and hold
       +0.200 ns at the slow corner after global routing. The run was
       stopped in the first iteration of detailed routing (3,796 violations
       at 90 % of it), after 1 hour 39 minutes
     - ``syn/pnr.sh table_fetch``, ``716e302``

Interpolator
^^^^^^^^^^^^

Size. Of the 34,984 cells after synthesis (36,178 in the earlier runs),
10,831 are buffers that abc inserts and the flow removes at placement, so the
unit places 29,022 cells, of which 983 are tie cells (the reset pin of every
flop without reset, because the library's flops all have one) and about 1,500
port buffers. Clock tree synthesis and hold repair (1,593 hold buffers) bring
it to 30,806. The logic is the two engines, and in a generic mapping (Yosys
``synth -noabc``, then abc to simple gates) one engine is 9,276 gates, most of
them the five multipliers of 14 x 14 bits (four taps and the apodization):
3,810 NAND, 2,169 XOR and 1,490 AND gates. The coefficient select of an engine
maps to fewer than 800 multiplexers. Written as a select of one of 16 rows of 56
bits it gave 9,200 gates, the same size, so the 896-bit bus and its 16:1
selects are not what makes the unit big, and the RTL stays as it was. The
multipliers also set the critical path, about 9.4 ns at the slow corner from
``coef_q`` to ``product_q``.

Pins. The unit has 1,606 ports, 896 of them the coefficient bank, on a die of
1,095 um at ``CORE_UTILIZATION`` 40. At the default spacing of two tracks the
pin placer had 4,874 slots and put the pins next to the engines: 446
coefficient pins in 450 um of the left edge and 450 in 400 um of the top edge,
104 to 119 pins per 100 um, which is every slot, each with an input buffer.
The die edge as a whole holds the pins, but this corner of the die took 1,792
coefficient wires at full pin density. The third run places the pins at four
tracks (``PLACE_PINS_ARGS`` in ``syn/config.mk``, 2,440 slots), and the
coefficient pins then cover the whole top and left edges at 52 to 60 pins per
100 um. The die size did not change.

Routing. Global routing of the third run has no overflow, but it puts the
wires on the two lowest layers: 24.8 % of Metal2 and 23.3 % of Metal3 are
used against 2.2 % of Metal4 and 2.1 % of Metal5, and Metal2 is also where
every cell pin is reached. Where the violations of the earlier runs sat is not
recorded: both were stopped before the detailed router wrote its first DRC
report (after its fifth iteration). Setup after global routing is -0.009 ns at
the slow corner (TNS -0.015 ns) on the multiplier path above, which carries a
0.78 ns hold delay cell on the output of ``coef_q``. The earlier runs had
+0.275 ns there.

Table fetch
^^^^^^^^^^^

Both macro types have every signal pin on their lower edge, on Metal2 (110
pins on the 1024 x 16, 346 on the 256 x 64, at 2.3 um average spacing), and
their supply rails are vertical Metal4, so the macros can be mirrored but not
turned without losing the crossing with the Metal5 stripes of
``syn/pdn.tcl``. The unit has 2,251 tie cells for 8,728 cells after synthesis:
the byte mask and BIST inputs of the macros (about 200 per boundary memory and
60 per code memory) and the reset pins of the flops without reset. With the
automatic macro placement, those pins and their ties sat inside the core and
global routing overflowed next to them (first run) or did not converge
(second run, weighted congestion 1.77 in placement at a density of 0.40).

``syn/tf_macros.tcl`` now places the macros in one row along the top edge
(``R0``, pins down) and one along the bottom edge (``MX``, pins up): boundary,
code, code, boundary, with 52 um channels between neighbours, on a die of
2,250 x 950 um and a core 900 um high, so the band between the code memories
is 219 um high and the band between the boundary memories 662 um. The I/O
pins are on the left and right edges between the rows. The placement density
stays 0.40. Placement's routability mode ended at a weighted congestion of
1.16 (target not reached), and global routing then routed every net with no
overflow on any layer (12.2 % of Metal2, 18.7 % of Metal3, 0.5 % of Metal4,
2.6 % of Metal5), where both earlier runs had failed.

The new floorplan costs setup on the input ports: -0.205 ns at the slow corner
after global routing (TNS -0.238 ns), from ``start_i`` through the start
decode of the reader into ``u_reader.issued_q`` (14 cell levels after the
3.5 ns input budget, with a chain of buffers). The pins sit on the left and
right edges of a die that is now 2,250 um wide, so a port can be more than
1,000 um from the logic it feeds. After clock tree synthesis the unit had
+0.002 ns.

Layout on the release RTL
~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit but the interpolator and the table fetch ran again on commit
``a4011f8``, whose RTL is the release's (the units' files have not changed
since). The interpolator and the table fetch had had three runs each, the
last on their release files (only the package has changed since, in the line
flags and the counter count), and were not run again. Their misses are
listed above. Five ran side by side from the start with two cores each, and the
ingest and the delay generator joined an hour later, beside the two
syntheses of the whole block. ``make pnr-report`` on the work folders gives:

.. code-block:: text

   unit           cells macros   area um2 setup slow setup fast hold slow hold fast   DRC unrouted  result commit
   stream_out     22256      0     389632      1.895      2.816     0.356     0.140     0        0  met    a4011f8
   ingest          2848      0      42520      2.303      2.804     0.426     0.178     0        0  met    a4011f8
   delay_gen       3271      0      51184      1.693      2.581     0.423     0.176     0        0  met    a4011f8
   sum             7874      0     128207      1.605      2.771     0.382     0.168     0        0  met    a4011f8
   sample_mem      9132      2     345409      0.990      2.917     0.416     0.123     0        0  met    a4011f8

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Result
     - Run time
   * - ``stream_out``
     - 12,992 after synthesis, 22,256 at the end
     - passes. Detailed routing went from 9,538 violations to none in eight
       iterations
     - 91 min
   * - ``ingest``, ``delay_gen``
     - 2,848 and 3,271 at the end
     - pass, with the same figures as on ``92a1c88``. Their files had not
       changed, but the package had (the line flag ``TX_SKIPPED`` and one
       more counter), so they ran again
     - 20 min each
   * - ``sum``
     - 6,103 after synthesis, 7,874 at the end
     - passes. 3,861 violations after the first iteration of detailed
       routing, none after the ninth
     - 68 min
   * - ``sample_mem``
     - 5,139 after synthesis, 9,132 at the end
     - passes. The power check finds every shape of ``VDD`` and ``VSS``
       connected, with a worst IR drop of 3.50 mV on ``VDD`` and 2.94 mV on
       ``VSS``
     - 66 min
   * - ``regs``, third run
     - 11,994 after synthesis, 18,792 after clock tree synthesis and hold
       repair, 18,808 after global routing
     - no result. Setup +0.035 ns after clock tree synthesis and -0.011 ns
       after global routing (slow corner), on the APB write decode from
       ``paddr_i`` into ``log_mem_q`` of the error log, 17 cell levels after
       the 3.5 ns input budget, whose endpoint also carries a 0.62 ns hold
       delay cell for a short path from another port. Hold +0.201 ns. The
       reset recovery behind the retiming flop has +1.58 ns. Detailed
       routing went from 13,222 violations to 57 in five iterations and
       stayed at 57 through the 20 stubborn-tile iterations that followed, where it
       was when this was written. Registering the write decode in the setup
       phase, as the read path already is, would take ``paddr_i`` off these
       paths
     - more than 2 hours
   * - ``line_ctrl``, fifth run
     - 38,594 after synthesis, 42,291 after clock tree synthesis and hold
       repair, 42,422 after global routing
     - no result. Setup -0.209 ns after placement (``commit_i`` into the
       queue entries), +0.012 ns after clock tree synthesis and timing repair,
       and -0.014 ns (TNS -0.02 ns) after global routing, from ``period_i``
       into the registered swap tests ``swap_ready_q``, which compare every
       entry's ``w0`` with ``period_i`` minus a constant. Hold +0.195 ns.
       Detailed routing had 47,842 violations after its first iteration
       when this was written. Comparing with one register made from the
       period in phase 0 would take the input off that path
     - more than 2 hours


Layout after the timing fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The register file and line control now have the fixes named above. The
register file decodes the APB address into registers in the setup phase, so
the access phase writes from flops (commit ``86772a8``), and every queue entry
of line control compares its ``w0`` with ``swap_w0_q``, a register loaded the
cycle before from the period (commit ``7082c3c``). Neither has been laid out
since. The table fetch reader takes ``start_i`` and ``stop_i`` only as the
select between two sets of counts made without them (commit ``13abafe``, the
same logic as before by a Yosys equivalence check). The table fetch and the
interpolator ran side by side with four threads each,
beside simulations that kept the machine loaded about threefold.

.. code-block:: text

   unit           cells macros   area um2 setup slow setup fast hold slow hold fast   DRC unrouted  result commit
   table_fetch    13941      8     915073      0.716      2.837    -0.207    -0.141     0        0  FAIL   13abafe

.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Run time
   * - ``table_fetch``, fourth run
     - fails on hold. Global routing had no overflow and 0.00 ns of setup
       slack (an output path into ``remaining_o``, after the start path was
       fixed), detailed routing went from 7,252 violations to none in five
       iterations, and the antenna repair routed again to none. At the end
       122 endpoints miss hold, the data and address inputs of the SRAM
       macros (worst -0.207 ns at ``A_DIN`` of a boundary macro, library hold
       time 0.98 ns, data arriving 1.97 ns after the clock edge against 2.18
       ns required). Hold is repaired with a margin of 0.2 ns up to global
       routing (79 endpoints, 78 buffers there) and not after detailed
       routing. A larger hold margin for this unit or a hold repair after
       detailed routing is the next step
     - 2 h 37 min
   * - ``interp``, fourth run
     - stopped. +0.050 ns of setup after global routing (the -0.009 ns of
       the third run is gone), but the first iteration of detailed routing
       was at 20 % after 45 minutes, so it could not have finished in the
       time available and was stopped. It counts as no attempt
     - stopped after 2 h

Layout with port drive and load
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every unit below ran with the drive and load of the constraints table, and
with the unit budgets chosen from the configuration rather than from the
design name. The ingest, the table fetch and line control had RTL changes of
their own (the lock start, the good verdict of the table fetch, the fetch
pick and the cancel of a given-up table), and every unit has the reset
retiming flop that samples the synchronized reset on the clock. The table
fetch and the first ingest run are on ``aecdd3e``, before that reset change.
Two or three layouts ran side by side with four threads each, beside the simulations
of the test suite.

.. code-block:: text

   unit           cells macros   area um2 setup slow setup fast hold slow hold fast   DRC unrouted  result commit
   ingest          2731      0      41249      1.487      2.799     0.401     0.185     0        0  met    aecdd3e
   table_fetch    16741      8     958996     -0.301      2.512     0.354     0.065     0        0  FAIL   aecdd3e
   ingest          2728      0      41125      1.306      2.805     0.447     0.178     0        0  met    29204d7
   delay_gen       3225      0      50317      1.346      2.439     0.419     0.176     0        0  met    29204d7
   sum             7870      0     128186      1.238      2.799     0.392     0.168     0        0  met    29204d7
   stream_out     22136      0     387879      1.830      2.817     0.393     0.157     0        0  met    29204d7
   sample_mem      9019      2     339870      0.512      2.970     0.344     0.127     0        0  met    4251fdd
   tx             37322      0     672063     -0.111      2.007     0.556     0.123     0        0  FAIL   4251fdd
.. list-table::
   :header-rows: 1

   * - Unit
     - Result
     - Run time
   * - ``table_fetch``, fifth run, hold margin 0.5 ns
     - fails on setup. The larger margin cleared hold at the macro inputs
       (+0.354 ns slow, +0.065 ns fast), but hold repair put 882 buffers in,
       three of them (2.1 ns) on the path from ``start_i`` through the
       reader's start select into ``m_axi_araddr_o``, which also has to meet
       setup after the 3.5 ns input budget. That path ends at -0.301 ns at
       the slow corner (TNS -2.77 ns), and a 1.54 ns transition on the
       select net, a drive-2 NAND into eight loads, adds about 1 ns. The
       margin applies to every endpoint of the unit, and the flow has no
       margin for the macro pins alone. This is the second counted attempt
       since the hold failure of the fourth run, so the unit is listed as
       missed
     - 35 min
   * - ``stream_out``, ``ingest``, ``delay_gen``, ``sum``, ``sample_mem``
     - pass. Setup slack at the slow corner is 0.07 to 1.0 ns lower than on
       ``a4011f8`` (the ingest +1.306 ns against +2.303 ns, the sample memory
       +0.512 ns against +0.990 ns). The port drive and load and the reset
       retiming flop both changed in between, and the runs do not separate
       the two
     - 42, 12, 6, 13 and 17 min
   * - ``tx``, second run
     - fails on setup, the first transmit run to reach the end of the flow.
       37,322 cells, detailed routing from 26,709 violations to none in eight
       iterations, no unrouted net. Setup -0.111 ns at the slow corner (TNS
       -0.13 ns) from ``paddr_i`` into the register file's read data
       register, after -0.03 ns after global routing into its error log
       memory, both through the APB address decode after the 3.5 ns input
       budget. Hold +0.556 ns slow and +0.123 ns fast. The reset recovery
       paths of the first run pass with +5.3 ns
     - 56 min
   * - ``line_ctrl``, sixth run
     - stopped. -0.78 ns of setup at the slow corner after global routing
       (TNS -44.86 ns), from ``tf_result_i`` through the tag match of the
       fetch result and the fetch pick, which is now worked out for the state
       after the tick, into ``fetch_ptr_q``, about 25 cell levels after the
       3.5 ns input budget. Detailed routing had 48,898 violations after its
       first iteration, as many as the fifth run, and the run was stopped in
       the second. Registering the result at the entry of line control would
       take the input off the path
     - stopped after 1 h 10 min

Processor units at floorplan
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The seven processor units have so far been run to the end of floorplan only,
with ``NBF_PNR_CORES=2 syn/pnr.sh <unit> floorplan``, two at a time on the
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

``make gls`` checks the netlist of ``make synth NBF_NCH=16 NBF_NBEAM=2`` in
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
