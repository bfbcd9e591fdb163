lrp_range
=========

``lrp_range`` turns each echo item into a point item with distance, track position, intensity
and confidence, and passes channel and frame ends through in order. It is one in-order pipeline
of fourteen stages. Every item takes every stage, and only the divide stage holds an echo for more
than one cycle.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_range``
     - the stage registers and their handshake, the interpolation stages before the divide stage,
       rounding, distance and the output record
   * - ``lrp_range_divide``
     - the divide stage's work: the start of both divisions, the delta division and the
       confidence divider (``lrp_divider``)

The divide stage register itself stays in ``lrp_range``, and ``lrp_range_divide`` reads the held
echo's operands from it.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - accept
     - input register
   * - low half
     - low 20 bits of ``y[i] - y[i-1]``, ``y[i] - y[i+1]``, ``y[i+1] - y[i-1]`` and
       ``y[i+j] - Bc``, each with its carry, ``p = i - C - 512 w``
   * - difference
     - high 21 bits of the same differences, the weights ``w[j] = max(y[i+j] - Bc, 0)``
   * - limit
     - outer centroid weights held to 16 times the drop on the far side of the peak
   * - partial
     - parabolic numerator and divisor, centroid partial sums, intensity
   * - centroid
     - centroid moment ``sum(j * w[j])`` and four of the five weights
   * - select
     - centroid scale by 64, low half of the fifth weight's add with its carry, choice by the
       profile's method
   * - magnitude
     - sign and magnitude of the numerator, high half of the fifth weight's add
   * - divide
     - both divisions, 53 cycles
   * - round
     - quotients captured, confidence saturated
   * - delta
     - round half away from zero on the magnitude, up when twice the remainder reaches the
       divisor
   * - signed delta
     - ``delta + 32`` with its sign
   * - base and scale
     - ``(p * 64 + delta + 32) << shift``, window origin ``start_w * 64``, zero offset or its
       remainder, and the track shift of an aligned channel
   * - distance
     - the sum r before the zero offset and the sum with it, side by side, then the distance
       clamp to 0 to ``2^20 - 1`` and the track position ``floor(r / 64)`` clamped to 0 to
       16,383, output register

A stage loads when it is empty or its item moves on. The ready chain runs back from
``out_ready_i`` through every stage to ``in_ready_o`` as plain gates, with no valid in it.

Dividers
--------

Two divisions run side by side on each echo.

.. list-table::
   :header-rows: 1

   * - division
     - dividend
     - divisor
     - bits
     - cycles
   * - delta
     - ``|32 (y[i+1] - y[i-1])|`` or ``|64 sum(j u[j])|``
     - ``2 y[i] - y[i-1] - y[i+1]`` or ``sum(u[j])``
     - 48 / 43
     - 16
   * - confidence
     - ``max(y[i] - Bc, 0) << 11``
     - sigma
     - 51 / 35
     - 51

The delta quotient is at most 128, so the delta division is a restoring loop of eight steps
in ``lrp_range_divide`` rather than an ``lrp_divider``. Its remainder starts at the dividend
shifted right by 8, which is below the divisor (asserted), and each step brings in one of the 8
low dividend bits. A step takes two cycles, because its 44-bit subtract is split into halves with
the borrow registered between them. The confidence division uses an ``lrp_divider``.

.. list-table:: Ports of ``lrp_range_divide``
   :header-rows: 1

   * - port
     - meaning
   * - ``load_i``, ``load_echo_i``
     - the divide stage takes an item, and that item is an echo
   * - ``valid_i``, ``echo_i``
     - the stage holds an item, and the held item is an echo
   * - ``magnitude_i``, ``denominator_i``
     - delta dividend and divisor of the held echo
   * - ``peak_weight_i``, ``sigma_i``
     - confidence dividend (before the shift by 11) and divisor
   * - ``complete_o``
     - the held item may leave, which is at once for a channel or frame end
   * - ``delta_quotient_o``, ``delta_remainder_o``
     - 8-bit delta quotient and its remainder, held until the next start
   * - ``confidence_quotient_o``
     - confidence quotient before saturation, held until the next start

Each start comes one cycle after the echo enters the divide stage, so the stage behind has
already captured the previous echo's results. When sigma is 0 the confidence divider is not
started and the confidence is 255. An echo takes 53 cycles in the divide stage, set by the
51-bit confidence dividend. With the input and output always ready, 128 channels of four echoes
took 25,202 cycles in the testbench (``range_rate``), which is 196 cycles per channel against the
256 cycles of a channel's readout.

The track position is the distance before the zero offset, so a zoom track follows the raw tick
time on which the ingress places windows (see the interface specification, Zoom tracks).

Aligned channels
----------------

In a frame whose profile sets SPATIAL the ingress moves every event of a coarse-binned channel
by ``o_t = (o + 32) >> 6`` whole ticks, so the bins of such a channel already carry o_t. For an
echo that is not windowed in such a frame, the base and scale stage therefore replaces the
zero offset by its remainder ``o - (o_t << 6)`` and forms a track shift of ``-(o_t << 6)``.
The remainder is bits 5 to 0 of o taken as a signed value (-32 to 31), because adding 32 to o
only flips bit 5 below bit 6, so it needs no adder. The track shift is one 17-bit subtract, side
by side with the base add.

The distance stage adds the track shift into r, next to the sum with the offset, so it already
held one three-input add. The position ``floor(r / 64) - o_t`` is then the shifted r taken in
whole ticks, clamped to 0 to 16,383 as before. Windowed echoes and every echo of a frame without
SPATIAL take the offset in full and a shift of 0, which keeps their results exactly as in
release 1.1. ``lrp_zoom`` reads only the track position, so its tracks stay in raw ticks and it
needs no change.

With the alignment in place, the unit alone (``make synth SYNTH_TOP=lrp_range``) met 3.0 ns with
+379 ps by ideal clocks and +414 ps by the layout estimate, on the limit-to-partial path as
before. The worst path into the scale or distance stage had +1,092 ps by ideal clocks.

Timing
------

Synthesis builds an adder as a ripple chain wherever the clock leaves room for one, so we keep
the chains short in the RTL. The 41-bit differences take the low half and difference stages,
and each step of the delta division takes two cycles with its 44-bit subtract split in halves.
The 43-bit add of the fifth centroid weight is split the same way, with the low half and its
carry in the select stage and the high half in the magnitude stage, so the pipeline keeps its
fourteen stages. The limit stage still compares 44 bits, and the partial, centroid and magnitude
stages still add 41 to 49 bits.

The unit alone was synthesized for the ASAP7 slow corner at 3.0 ns with the block's constraints
(``make synth SYNTH_TOP=lrp_range``). The unbuffered figure is the worst slack with ideal clocks
and fan-out wires, and the estimate adds wires, clock tree and port buffers. Our margin is
150 ps on both.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - registers
     - worst slack, unbuffered
     - worst slack, estimate
   * - delta step of one cycle, differences in one stage
     - 13,293
     - 3,046
     - -27 ps
     - +16 ps
   * - delta step of two cycles, differences in one stage
     - 13,741
     - 3,033
     - +145 ps
     - +195 ps
   * - delta step of two cycles, differences in two stages
     - 14,202
     - 3,387
     - +390 ps
     - +415 ps

We synthesized the whole block (``make synth``) three times with the divide stage in its own
module, and the runs differed only in the output unit's RTL. The unit's worst path by ideal
clocks was always the select stage's 43-bit denominator add, at +183, +196 and +145 ps, so the
spread comes from synthesis alone. In the last run the worst path of ``lrp_range_divide`` had
+325 ps. With the add split in halves, a whole-block run gave +840 ps for the high half in the
magnitude stage, and the unit's worst path became the centroid stage's 49-bit numerator add at
+232 ps.

Rules we fixed
--------------

- The centroid delta is not clamped. With a radius of 1 the outer neighbours can exceed the
  peak, and the formula then gives up to 128 in magnitude (the testbench saw 64). The parabolic
  delta stays within 32, because the divisor bounds the numerator at a candidate.
- The window of an echo is bit 9 of its bin on a windowed channel and 0 on a coarse one.
- ``ItemChannelEnd`` and ``ItemFrameEnd`` keep the kind, buffer, channel, echo count and channel
  flags. Their distance, intensity and confidence are 0.
- Intensity and confidence use ``max(y[i] - Bc, 0)``, so a Bc above the peak gives 0 and not a
  negative value.
- Channel and frame ends carry a track position of 0.

Assertions
----------

``lrp_range`` checks both handshakes and that neither drop is negative at an echo. In the scale
stage it checks against the frame's snapshot that an unaligned item carries the frame's offset
with no track shift, and that an aligned item carries a remainder within -32 to 31 whose
difference with the track shift is the offset.
``lrp_range_divide`` checks a nonzero delta divisor at each start, a shifted delta dividend below
the divisor, a delta quotient of at most 128 at the end of each division, idle dividers at each
start and no divider result without an echo waiting for it.

Tests
-----

``dv/unit/range/model.py`` writes echo items and the expected point items from the exact
rational formulas (``fractions.Fraction``, round half away from zero). The cases are parabolas
with their vertex at random sub-bin positions, Gaussian returns for the centroid, neighbourhoods
at the 40-bit limits, echoes beside a segment end with neighbours at Bc, parabolic deltas that
fall exactly on a half, confidences next to 255, sigma up to the 35-bit maximum, and zero
offsets chosen so that distances land on -1, 0, 1 and on both sides of ``2^20 - 1``. Track
positions are checked on every echo, including positions on both clamps. The model also checks
that the parabolic delta of a sampled parabola is within 1.5/64 bin of its true vertex.

With ``--spatial`` (tests ``range_spatial``, ``range_spatial_reset`` and
``range_spatial_rate``) three in four frames set SPATIAL, and frames are added with offsets of
up to ten ticks, offsets of -32,768 and 32,767, offsets of 31, 32, -32 and -33 around the half
tick, and offsets whose o_t puts an aligned track position on -1, 0 and 1 and on both sides of
16,383. The model prints the number of aligned echoes and of those with a position on a clamp.
Windowed echoes of these frames keep the full offset.

The testbench drives items and the output ready at random rates, changes each buffer's
snapshot between frames, and resets the unit in traffic with ``+reset_cycle``. With
``+rate_check`` and full rates it measures the cycles per channel of four echoes and fails above
256.

``dv/unit/range/accuracy.py`` (test ``range_accuracy_model``) runs the unit models of pile-up
correction, filter, threshold, peak search and ranging on 1,024 channels of scenes like the
top-level range case (21 shots, three targets of 8 ticks r.m.s., ambient of 0.002 per tick, a
dead time of 16 bins), and the float64 formulas of the interface specification on the same
histograms. Echoes within one bin of each other are paired. The test fails when the 99.9th
percentile of the range error exceeds 1/64 bin in any of the four cases.

.. list-table::
   :header-rows: 1

   * - method
     - pile-up correction
     - 99.9th percentile (bin)
     - largest (bin)
   * - parabolic
     - off
     - 0.00754
     - 0.00756
   * - centroid
     - off
     - 0.00780
     - 0.00781
   * - parabolic
     - on
     - 0.00782
     - 0.00784
   * - centroid
     - on
     - 0.00789
     - 0.01033

With correction on, 35 of the 3,918 echoes have their peak one bin away from the float64 peak.
The ones we inspected were exact ties, which the float64 sums break either way by their own
rounding. Without the limits on the outer centroid weights the same scenes gave 0.650 bin for
the centroid with correction.
