Nagoya-BF delay tables and beamforming accuracy
===============================================

The block never computes a focusing delay. It steps each lane's delay along a
stair given by the line's table, so the accuracy of a line rests on how those
tables are made. We make them in Python from the array geometry, check their
delays against the exact ones and measure the beamformed output of the RTL
against a double-precision delay-and-sum. This note describes how the tables
are built and reports what we measured.

Delay tables
------------

The method follows "Bounded error segmentation algorithm and focusing delay
generation" (Wang Ping et al.). There the segment boundaries come from the
delay error of the outermost channel (equations 9 and 10), the approximation
unit of a channel is tiered by its distance from the aperture centre
(equation 13) and every channel takes a stair step at each boundary
(equations 14 and 15). We keep the tiers and the stair but choose the
boundaries from every channel, because on a steered line the outermost
channel is not the one that runs out of bound first.

The geometry is a linear array with its elements centred on x = 0. Each
parallel beam leaves the line origin moved by its own offset along the array
and runs at the line angle. We take the transmit as a plane wave from the
line origin at the line angle, so output ``n`` of a beam is the point at
range ``R = (c n / fs - offset sin(angle)) / 2`` on that beam, and the delay
of a channel at distance ``d`` from that point is ``fs (d - R) / c`` samples.
A channel joins the dynamic aperture at the first output whose range is at
least ``2 F`` times its lateral distance from the beam origin (F-number
``F``), which is its start sample. Delays only fall with range for this
geometry, so every channel steps in one direction for the whole line.

Receive delays are negative on the far side of a steered line. We therefore
move the whole line by a whole number of samples (the line offset) so that
the lowest delay, less the bound, is at least one sixteenth. The generator
reports a line whose delays then do not fit under ``TAU_MAX``.

For a bound of ``b`` sixteenths the units are ``b`` on the outer third of the
half aperture, ``b/2`` on the middle third and ``b/4`` on the inner third,
rounded down and kept within 1 to 4. A channel's stair must stay within ``b``
of its ideal delay rounded to a sixteenth, which keeps it within
``b/16 + 1/32`` sample of the exact delay from its start sample on. Before
its start sample a channel holds its initial delay.

Each beam is segmented on its own. From a boundary we extend the segment
output by output while every channel that has started still has a code (0,
1 or 2 steps) that keeps it within bound since the boundary. The next
boundary goes on the first output where some channel has none left, so the
worst channel of each segment sets its length. Within the segment every
channel then takes the code whose value has the smallest largest error
against its exact delay. A channel that starts inside the segment takes its
initial delay the same way. The table's segment count is the largest over
its beams, and beams with fewer boundaries are padded with hold-only
boundaries past the end of the line.

The tables of an unsteered line with beams placed symmetrically about the
aperture centre come out mirror-symmetric, and we encode them as half tables
as well. A half table decodes to exactly its full table.

Accuracy scenario
-----------------

The scenario was fixed before any result was seen.

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Array
     - 64 elements, 0.30 mm pitch, aperture of all 64 channels
   * - Medium and sampling
     - c = 1540 m/s, fs = 48 MHz
   * - Lines
     - origin at the array centre, steered -20, 0 and +20 degrees, 6400
       outputs
   * - Parallel beams
     - 4, offset -3/8, -1/8, +1/8 and +3/8 of the pitch
   * - Apodization
     - Hann over the 64 channels, F-number 1.5 dynamic aperture
   * - Scatterers
     - depths 10, 30, 60 and 100 mm, at x = 0 (on axis) and x = 5 mm
   * - Echo pulse
     - raised-cosine spectrum from 2 to 6 MHz (0.125 fs), centred on 4 MHz
   * - ADC words
     - 14 bits, echo peak at 0.9 of full scale (gain 3693), no clipping
   * - Interpolator
     - least-squares set for content up to 0.125 fs

The echo of every channel is computed analytically, so the reference can take
it at any time. Each channel also carries four in-band tones of 1.5 LSB
(2.5 to 5.5 MHz), which keep the stuck-channel detector quiet in the silent
stretches between echoes. The tones are part of the reference too. The
reference is the sum over active channels of the table weight times the
analytic echo at the exact delay, with ``NA / NI`` taken as exactly 1. PRD is
``100 sqrt(sum (y 2^OUT_SHIFT - r)^2 / sum r^2)`` over all outputs and beams of
a line, where ``y`` is the output beat and ``OUT_SHIFT`` is picked per line so
the reference peak stays below 0.8 of the 16-bit range.

Segment counts
--------------

The segmentation alone gives these counts (largest over the four beams). Beams
of the steered lines differ by a few segments, the -20 and +20 degree lines are
mirror images, and the line offset is 1 sample at 0 degrees and 90 samples
when steered.

.. list-table::
   :header-rows: 1

   * - Bound (sixteenths)
     - 0 degrees
     - +-20 degrees
   * - 1
     - 595
     - 625
   * - 2
     - 419
     - 436
   * - 3
     - 377
     - 396
   * - 4
     - 269
     - 281
   * - 5
     - 237
     - 254
   * - 6
     - 219
     - 232
   * - 8
     - 152
     - 160

A bound of 1 needs more than the 512 segments the specification allows on
every line.

PRD
---

The PRD below comes from the bit-exact Python model for every bound. The
"exact" row runs each lane at its exact delay rounded to a sixteenth instead
of a stair, which is the floor that no table can go below.

.. list-table::
   :header-rows: 1

   * - Bound
     - -20 degrees
     - 0 degrees
     - +20 degrees
   * - exact
     - 11.67
     - 0.228
     - 3.58
   * - 1 (over 512)
     - 11.74
     - 0.369
     - 3.83
   * - 2
     - 12.94
     - 0.540
     - 4.38
   * - 3
     - 16.44
     - 0.662
     - 5.39
   * - 4
     - 20.37
     - 1.038
     - 7.39
   * - 5
     - 22.77
     - 1.429
     - 8.86
   * - 6
     - 27.95
     - 1.534
     - 11.31
   * - 8
     - 37.69
     - 1.967
     - 15.47

The 0 degree line reaches 1% up to a bound of 3 sixteenths, which takes 377
segments, so 3 is the bound of the accuracy cases. The RTL output of every
case matches the bit-exact model beat for beat, so the RTL gives the same
figures:

.. list-table::
   :header-rows: 1

   * - Case
     - Segments
     - PRD (%)
     - Worst beam (%)
     - Result
   * - ``acc_0``
     - 377
     - 0.662
     - 0.705
     - pass
   * - ``acc_0_half``
     - 377
     - 0.662
     - 0.705
     - pass
   * - ``acc_m20``
     - 396
     - 16.44
     - 18.83
     - fail
   * - ``acc_p20``
     - 396
     - 5.39
     - 6.72
     - fail

Steered lines
-------------

The steered lines miss 1% at every bound, and the cause is the scenario, not
the tables. All scatterers sit near the array axis, so a line steered by 20
degrees passes them millimetres away and carries only sidelobe energy (an
RMS of 147 ADC units at -20 degrees against 8100 at 0 degrees). Each channel
still sees the full echo, and its own error of about 1% RMS, mostly from
rounding its delay to a sixteenth, does not cancel across the aperture the
way the echo does. Even exact delays therefore give 11.7% and
3.6%. The +20 degree line does better only because the scatterers at
x = 5 mm lie on its side.

To show that the steered tables themselves are as good as the unsteered ones
we added two diagnostic cases after seeing this. They use the same tables
with the scatterer set turned with the line (``acc_axis_m20`` and
``acc_axis_p20``, on-axis points on the steered axis, off-axis points 5 mm
across it). They are not part of the scenario.

.. list-table::
   :header-rows: 1

   * - Bound
     - exact
     - 2
     - 3
     - 4
     - 5
     - 6
     - 8
   * - ``acc_axis_m20`` PRD (%)
     - 0.228
     - 0.611
     - 0.705
     - 0.879
     - 0.942
     - 1.173
     - 1.350
   * - ``acc_axis_p20`` PRD (%)
     - 0.246
     - 0.597
     - 0.710
     - 0.876
     - 0.938
     - 1.169
     - 1.318

With the scatterers on the beam, a bound of 5 sixteenths (254 segments) is
enough for the steered lines. The target and the 512-segment limit stand, and
``score`` reports the two scenario lines as failures.

Delay check
-----------

``accuracy.py delays`` decodes every geometric table, committed or prepared,
replays the stair rule of the specification and compares it with the exact
delays of its geometry from each channel's start sample on. Every table is
within its bound plus 1/32 sample. The worst case is 0.2187487 samples
against a limit of 0.21875 for a bound of 3 (beam 3, channel 11, output 1947
of the -20 degree line), where the ideal delay of 665.50002 sixteenths falls
almost exactly halfway between two sixteenths.

Running
-------

Every command is run from the repository root. The times were measured on the
development machine.

.. list-table::
   :header-rows: 1

   * - Step
     - Command
     - Time
   * - Self-checks
     - ``python3 dv/py/test_companion.py``
     - 6 s
   * - Committed tables and coefficients
     - ``python3 dv/py/gen_cases.py``
     - 4 s
   * - Segment counts
     - ``python3 dv/py/accuracy.py segments``
     - 21 s
   * - Segment counts with PRD
     - ``python3 dv/py/accuracy.py segments --prd --bounds 1,2,3,4,5,6,8``
     - 2.6 min
   * - Accuracy cases
     - ``python3 dv/py/accuracy.py prepare BUILD [--model]``
     - 35 s
   * - RTL run per case
     - ``Vnbf_tb +TEST=case +CASE=BUILD/accuracy/NAME +OUT=BUILD/accuracy/NAME/rtl.txt``
     - 6 s
   * - Scoring
     - ``python3 dv/py/accuracy.py score BUILD``
     - 2 s
   * - Delay check
     - ``python3 dv/py/accuracy.py delays [--build BUILD]``
     - 4 s
   * - Model against a beat file
     - ``python3 dv/py/nbf_ref.py CASE_DIR --compare FILE``
     - 2 s

``prepare`` lists its cases in ``BUILD/accuracy/cases.txt``. ``score`` reads
``rtl.txt`` in each case directory (``--beats`` picks another name, such as
the ``model.txt`` that ``prepare --model`` writes) and exits non-zero on any
line over 1%, on a flagged or short line and on a missing or unreadable file.
Each case triggers its one line at ADC row 4000, well after the table has
arrived, and holds 10936 rows, which covers the last output with 32 rows to
spare. The adc file of a case is about 3.5 MB.

Notes
-----

The model and the encoder read the specification as follows where it leaves
room:

- The CRC word is compared whole, so a CRC word with bits set above bit 31 is
  a CRC failure (``bad_crc_upper``).
- Reserved header and parameter bits are ignored. The start sample has 14
  bits, so the "start sample exceeds 16383" check cannot fire.
- In a case directory, ADC row ``k`` is taken as write index ``k``, and the
  health window of the first swap starts at row 0. The window of an invalid
  line is taken to include its swap.
