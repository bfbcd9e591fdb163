lrp_range
=========

``lrp_range`` turns each echo item into a point item with distance, track position, intensity
and confidence, and passes channel and frame ends through in order. It is one in-order pipeline
of fourteen stages. Every item takes every stage, and only the divide stage holds an echo for more
than one cycle.

Each point item carries two intensities. ``raw_intensity`` is I, the intensity before scaling,
which ``lrp_adapt`` judges. ``intensity`` is I scaled to the frame's full shot count with the
channel's shift ``s_c`` (see Intensity scaling).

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
     - the divide stage's work: the start of the divisions, the delta division, the confidence
       divider and the intensity ratio divider (two ``lrp_divider``)

The divide stage register itself stays in ``lrp_range``, and ``lrp_range_divide`` reads the held
echo's operands from it.

Pipeline
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - accept
     - input register, the channel's shift ``s_c`` from the snapshot
   * - low half
     - low 20 bits of ``y[i] - y[i-1]``, ``y[i] - y[i+1]``, ``y[i+1] - y[i-1]`` and
       ``y[i+j] - Bc``, each with its carry, ``p = i - C - 512 w``
   * - difference
     - high 21 bits of the same differences, the weights ``w[j] = max(y[i+j] - Bc, 0)``
   * - limit
     - outer centroid weights capped at the peak weight, and the shifts that reduce the drops
       and weights
   * - partial
     - parabolic numerator and divisor, intensity, the reduced drops and weights and ``r' + f'``
   * - centroid
     - the five products ``U[j]`` of the shared weights, each in two 16 x 8 halves
   * - select
     - the sums of the shared weights over each set of halves
   * - magnitude
     - the shared sums joined from their halves, and the sign and magnitude of the delta
       dividend, chosen by the profile's method
   * - divide
     - the delta and confidence divisions, 53 cycles, and the intensity ratio when the echo
       needs a new one
   * - round
     - quotients captured, confidence saturated, the ratio and the scaling case captured, three
       copies of I
   * - delta
     - round half away from zero on the magnitude, up when twice the remainder reaches the
       divisor, and the three intensity products, each in two 16 x 8 halves
   * - signed delta
     - ``delta + 32`` with its sign, the halves of each intensity product joined
   * - base and scale
     - ``(p * 64 + delta + 32) << shift``, window origin ``start_w * 64``, zero offset or its
       remainder, and the track shift of an aligned channel, the middle intensity sum
   * - distance
     - the sum r before the zero offset and the sum with it, side by side, the high intensity
       sum, output register, then the distance clamp to 0 to ``2^20 - 1``, the track position
       ``floor(r / 64)`` clamped to 0 to 16,383 and the intensity saturated at 65,535

A stage loads when it is empty or its item moves on. The ready of each stage is formed from
``out_ready_i`` and the valid bits of the stages ahead of it as plain gates, with no register,
so ``in_ready_o`` follows ``out_ready_i`` in the same cycle.

Dividers
--------

Two divisions run side by side on each echo, and a third for the first echo of each buffer and
shift.

.. list-table::
   :header-rows: 1

   * - division
     - dividend
     - divisor
     - bits
     - cycles
   * - delta
     - ``|32 (y[i+1] - y[i-1])|`` or ``|64 sum(j U[j])|``
     - ``2 y[i] - y[i-1] - y[i+1]`` or ``sum(U[j])``
     - 48 / 43
     - 16
   * - confidence
     - ``max(y[i] - Bc, 0) << 11``
     - sigma
     - 51 / 35
     - 51
   * - intensity ratio
     - ``count[0] << 32``
     - ``count[s_c]``
     - 48 / 16
     - 48

The delta quotient is at most 64, so the delta division is a restoring loop of eight steps in
``lrp_range_divide`` rather than an ``lrp_divider``. Seven steps would be enough, and the eighth is
kept so that the loop, its bound and its cycle counts stay as they are. Its remainder starts at the
dividend shifted right by 8, which is below the divisor (asserted), and each step brings in one of
the 8 low dividend bits. A step takes two cycles, because its 44-bit subtract is split into halves
with the borrow registered between them. The confidence division uses an ``lrp_divider``.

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
   * - ``load_frame_end_i``
     - the item taken is a frame end, which clears the kept ratio
   * - ``buffer_i``, ``shift_i``, ``counts_i``
     - buffer and ``s_c`` of the held echo, and the eight counts ``count[s]`` of that buffer
   * - ``complete_o``
     - the held item may leave, which is at once for a channel or frame end
   * - ``delta_quotient_o``, ``delta_remainder_o``
     - 8-bit delta quotient and its remainder, held until the next start
   * - ``confidence_quotient_o``
     - confidence quotient before saturation, held until the next start
   * - ``ratio_quotient_o``, ``ratio_inexact_o``
     - ``floor((count[0] << 32) / count[s_c])`` in UQ16.32, and a remainder that is not zero,
       held until the next ratio start
   * - ``ratio_zero_o``
     - ``count[s_c]`` of the kept ratio is 0

Each start comes one cycle after the echo enters the divide stage, so the stage behind has
already captured the previous echo's results. When sigma is 0 the confidence divider is not
started and the confidence is 255. An echo takes 53 cycles in the divide stage, set by the
51-bit confidence dividend. The ratio division ends four cycles earlier, so it adds no cycle to
such an echo. An echo with sigma 0 takes 18 cycles, or 49 when it starts a ratio, which is up to
31 cycles more than in release 1.2 for the first echo of each new shift in a frame. With the
input and output always ready, 128 channels of four echoes took 25,512 cycles in the testbench
(``range_rate``, one of its two frames with shifts), which is 199 cycles per channel against the
256 cycles of a channel's readout. In release 1.2 the same items took 25,202 cycles.

The track position is the distance before the zero offset, so a zoom track follows the raw tick
time on which the ingress places windows (see the interface specification, Zoom tracks).

Shared centroid weights
-----------------------

Every centroid echo shares the outer weights by the two drops, ``u[-2] = v[-2] f / (r + f)``
and ``u[2] = v[2] r / (r + f)``, with the outer weights capped at the peak weight (see the
interface specification, Interpolation). The rule is the same whatever the channel's shift
``s_c``. Where two bins tie for the peak, either bin then gives the same window whatever the
drops, so a tie that rounding of the filtered values breaks the other way moves the centroid by
a small amount only. Such ties are common on the flat tops of few-shot histograms.

The weights are not divided by ``r + f``. We multiply every weight by it instead and keep the one
delta division. To keep the multipliers at 16 x 16, the limit stage finds the shift that brings
both drops below 2^15 and the shift that brings the peak weight below 2^16, each from the leading
one, and the partial stage applies them:

- ``r'`` and ``f'`` are the drops shifted right by the first, ``d = r' + f'``;
- ``w'[j]`` are the weights shifted right by the second, the outer two after the cap, so none
  exceeds ``w'[0]``;
- the centroid stage forms ``U[-2] = f' w'[-2]``, ``U[2] = r' w'[2]`` and ``U[j] = d w'[j]`` for
  the inner three, each below 2^32, as two 16 x 8 halves ``U[j] = L[j] + (H[j] << 8)`` with
  ``L[j]`` and ``H[j]`` taken on bits 7 to 0 and 15 to 8 of ``w'[j]``;
- the select stage forms ``sum(j * L[j])``, ``-sum(j * L[j])`` and ``sum(L[j])``, and the same
  three sums of ``H[j]``, each within 28 bits;
- the magnitude stage joins each pair as ``low + (high << 8)``, which gives ``sum(j * U[j])``,
  its negation and ``sum(U[j])`` within 35 bits, takes the moment or its negation by the sign,
  and scales it by 64.

The divisor is at least 1, because the larger drop keeps its leading one, or both drops are
below 2^15 and the rise is at least 1, and the peak weight keeps its leading one in the same
way. The halves are exact, so the divisor and moment are those of the full products. The cap
and the shifts keep ``w'[2]`` and ``w'[-2]`` at most ``w'[0]``, and both drops at most d, so
``U[2]`` and ``U[-2]`` are at most ``U[0]``. Then ``|sum(j * U[j])| <= sum(U[j])``, the delta
lies within -64 to 64, and the shifted dividend of the delta division stays below the divisor.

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

Intensity scaling
-----------------

The intensity of an echo is I when ``s_c = 0``, 0 when ``count[s_c] = 0``, and otherwise
``min(65535, floor(I * count[0] / count[s_c]))``. We form the ratio once and scale each echo
with a multiply:

- ``K = ceil((count[0] << 32) / count[s_c]) = Q + c``, where Q is the quotient of the ratio
  divider and c is 1 when its remainder is not zero;
- the scaled intensity is ``floor(I * K / 2^32)``, saturated at 65,535.

The result is exact for every I and every count below 2^16. With ``a = count[0]`` and
``b = count[s_c]``, write ``K * b = a * 2^32 + e`` with ``0 <= e < b``, and
``I * a = q * b + r`` with ``q = floor(I * a / b)`` and ``0 <= r < b``. Then

``I * K / 2^32 = q + (r * 2^32 + I * e) / (b * 2^32)``.

Because ``r <= b - 1`` and ``I * e < 2^16 * 2^16 = 2^32``, the numerator of the fraction is
below ``b * 2^32``, so the floor of the whole is q. A floored K would fail, for example
``a = 1``, ``b = 3`` and ``I = 3`` give ``3 * floor(2^32 / 3) < 2^32``. The unit model also
checks the method, with the partial sums below, against the exact floor on 1,872 combinations
of edge values (13 of I, 12 each of a and b) and on 20,000 random triples, and stops when one
differs.

The ratio division runs in the divide stage beside the echo's own divisions, only when the echo
is shifted, its count is not zero, and its buffer and shift differ from those of the ratio kept
from the echo before. A channel therefore starts at most one ratio, and channels that share a
shift in a frame share one. A frame end clears the kept ratio, because the next frame on the
same buffer has other counts. The quotient stays on the divider until the next ratio start,
which comes only after every echo that uses it has left the divide stage. Echoes of an
unshifted channel never start a division, so a frame with ADAPT OFF runs exactly as in release
1.2.

``I * (Q + c)`` is summed from three 16 x 16 products, one per 16-bit part of Q, and ``c * I``.
Each product is formed from two 16 x 8 halves:

- the round stage captures Q, c and three copies of I, one per product;
- the delta stage forms ``A_k = I * Q[16k+7:16k]`` and ``B_k = I * Q[16k+15:16k+8]``, and adds
  ``c * I`` to ``A_0`` as one more row of its multiplier;
- the signed delta stage joins the halves into ``L = A_0 + (B_0 << 8)``, which is
  ``P_0 + c * I`` with ``P_k = I * Q[16k+15:16k]``, and ``P_k = A_k + (B_k << 8)`` for the other
  two, each a 32-bit add;
- the next two stages form ``M = (L >> 16) + P_1`` and ``H = (M >> 16) + P_2``, each a 33-bit
  add, and ``H = floor(I * K / 2^32)``;
- the output saturates H at 65,535.

Nothing is dropped before M. ``A_0`` is at most ``I * 256``, below 2^24, and L is at most
``I * 2^16``, below 2^32, so neither overflows. M and H each drop only bits below 2^16 of a
term to which multiples of 2^16 are added, so H is exactly the floor. Q is unknown until the
first ratio after reset, so the products of an unshifted echo may be unknown in simulation, and
only the ``ScaleRatio`` case reads them.

Timing
------

Synthesis builds an adder as a ripple chain wherever the clock leaves room for one, so we keep
the chains short in the RTL. The 41-bit differences take the low half and difference stages,
and each step of the delta division takes two cycles with its 44-bit subtract split in halves.
The limit stage compares 40 bits for each cap, the partial stage adds the 42-bit parabolic
divisor, and the magnitude stage joins the 35-bit shared sums and negates the 49-bit parabolic
numerator.

Every synthesis figure in this note was measured before commit dbc3709, which gave every
centroid echo the shared weights. That commit removed the limits at 16 drops, the centroid
stage's numerator add and the add of the fifth centroid weight in the select and magnitude
stages, which some of the paths below name. The figures after the change are given in the layout
note.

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
   * - release 1.2, with the aligned channels
     - 14,579
     - 3,400
     - +383 ps
     - +407 ps
   * - intensity products in the round stage, ratio selected by the scaling case
     - 17,897
     - 3,819
     - -1 ps
     - +121 ps
   * - intensity products in the round stage, ratio taken as it is
     - 17,604
     - 3,819
     - -37 ps
     - +5 ps
   * - ratio registered, products in the delta stage from one register of I
     - 17,809
     - 3,854
     - +16 ps
     - +57 ps
   * - the same with a copy of I per product
     - 17,979
     - 3,902
     - +279 ps
     - +320 ps
   * - products in 16 x 8 halves, ready from the valid bits (as built)
     - 21,924
     - 3,925
     - +219 ps
     - not reported

Rows four to eight are runs of ``make synth SYNTH_TOP=lrp_range``. In the first two designs
with scaling, the worst path ran from the divide stage's intensity through the multipliers
into the round stage. With a copy of I per product, the worst path is one intensity product in
the delta stage, and scaling costs 3,400 cells and 502 registers. The last row is the unit's
share of a whole-block run (``make synth``, 2026-12-21), which gives no estimate per unit.

We synthesized the whole block (``make synth``) three times with the divide stage in its own
module, and the runs differed only in the output unit's RTL. The unit's worst path by ideal
clocks was always the select stage's 43-bit denominator add, at +183, +196 and +145 ps, so the
spread comes from synthesis alone. In the last run the worst path of ``lrp_range_divide`` had
+325 ps. With the add split in halves, a whole-block run gave +840 ps for the high half in the
magnitude stage, and the unit's worst path became the centroid stage's 49-bit numerator add at
+232 ps.

Later whole-block runs on 2026-12-21 (``make synth``) found two delta stage endpoints below our
margin, at +128 and +129 ps by ideal clocks, on the 16 x 16 intensity products from the ratio
register. We split each product into two 16 x 8 halves and join them in the signed delta stage,
which brought the worst delta stage endpoint to +596 ps. In the first run with the split, the
output unit's ready rippled through one gate per stage of this unit into the peak unit's
threshold registers at +68 ps, a path that had +637 ps in the run before. Every ready is now
formed from the valid bits ahead of its stage. With both changes the unit's worst path is the
centroid stage's numerator add at +219 ps, which is also the worst of the block by ideal clocks,
and no endpoint of the block is below 150 ps. The layout estimate of that run is +104 ps, on a
path of the background unit.

We synthesized the unit alone (``make synth SYNTH_TOP=lrp_range``) with and without the shared
centroid weights. With one register of ``r' + f'`` driving the three inner products, those
products were the slowest path of the new logic at +100 ps by ideal clocks. Each product now
loads its own copy, as the intensity products do, and the new logic's worst path is an inner
product at +313 ps. In both runs every endpoint under our margin is an intensity product of the
delta stage, a path that had +596 ps in the last whole-block run. The netlist of the run with the
shared weights was proved equal to the RTL (``make equiv EQUIV_TOPS=lrp_range`` with that
netlist and its stages).

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - registers
     - worst slack, unbuffered
     - worst slack, estimate
     - endpoints under 150 ps
   * - before the shared weights
     - 18,371
     - 3,925
     - +54 ps
     - +182 ps
     - 6
   * - with the shared weights, 16 x 16 products
     - 23,066
     - 4,254
     - +64 ps
     - +185 ps
     - 5

The first whole-block run with the shared weights (``make synth``) found seven endpoints of
this unit below our margin, and the unit's worst path had +132 ps by ideal clocks. Two were
16 x 16 products of the shared weights into the centroid stage (+132 and +140 ps), and five
were the select stage's 35-bit sums of those products (+134 to +139 ps). We now form each
product in two 16 x 8 halves, sum each set of halves in the select stage and join the sums in
the magnitude stage, which had +802 ps in that run. To keep a negate behind the join out of
that stage, the select stage also sums the negated moment, and the magnitude stage chooses by
the sign. The stages and cycle counts are unchanged, and ``range_rate`` again took 25,512
cycles.

.. list-table:: Whole-block runs (``make synth``)
   :header-rows: 1

   * - design
     - unit cells
     - unit registers
     - unit worst slack, unbuffered
     - block worst slack, unbuffered
     - block worst slack, estimate
     - unit endpoints under 150 ps
   * - shared weight products of 16 x 16
     - 26,693
     - 4,254
     - +132 ps
     - +132 ps
     - +148 ps
     - 7
   * - shared weight products in 16 x 8 halves (as built)
     - 27,776
     - 4,487
     - +193 ps
     - +193 ps
     - +197 ps
     - 0

In the second run the unit's worst path is the limit-to-partial path, whose logic did not change, at
+193 ps against +231 ps in the first run. The worst endpoints of the new logic are a half product at
+554 ps, a sum of halves at +621 ps and a join at +738 ps. The centroid stage's worst endpoint is
the numerator add of the limited centroid, since removed, at +228 ps. The unit's netlist of the
second run was proved equal to the RTL in 47 s (``make equiv EQUIV_TOPS=lrp_range`` with that
netlist and no stages). A proof of this RTL against a netlist of the RTL before the split (``make
synth SYNTH_TOP=lrp_range``, again 23,066 cells) found no relation between the registers within the
checker's budget, so the equal outputs rest on the unit's tests and the argument above.

Rules we fixed
--------------

- The centroid delta is not clamped. With a radius of 1 the outer neighbours can exceed the
  peak, but the cap at the peak weight keeps the delta within 64 in magnitude (see Shared
  centroid weights). The parabolic delta stays within 32, because the divisor bounds the
  numerator at a candidate.
- The window of an echo is bit 9 of its bin on a windowed channel and 0 on a coarse one.
- ``ItemChannelEnd`` and ``ItemFrameEnd`` keep the kind, buffer, channel, echo count and channel
  flags, ``ue`` among them. Their distance, intensity, raw intensity and confidence are 0. The
  unit carries ``ue`` on every item as it comes and does not act on it, because a flagged
  channel reaches it as a channel end without echoes.
- The shift of an item is read from the snapshot when the item is accepted, and the counts when
  its echo starts the ratio. Both stay fixed while the frame's items pass.
- Intensity and confidence use ``max(y[i] - Bc, 0)``, so a Bc above the peak gives 0 and not a
  negative value.
- Channel and frame ends carry a track position of 0.

Assertions
----------

``lrp_range`` checks both handshakes and that neither drop is negative at an echo. At every echo it
checks that the reduced drops and peak weight fit their widths, and at every centroid echo that
``d`` and ``w'[0]`` are not 0. In the scale stage it checks against the frame's snapshot that an
unaligned item carries the frame's offset with no track shift, and that an aligned item carries a
remainder within -32 to 31 whose difference with the track shift is the offset. ``lrp_range_divide``
checks a nonzero delta divisor at each start, a shifted delta dividend below the divisor, a delta
quotient of at most 64 at the end of each division, idle dividers at each start and no divider
result without an echo waiting for it. It also checks that every shifted echo leaves the stage with
the ratio of its own buffer and shift.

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

Three kinds of echo are aimed at the shared weights:

- ties and near ties, where one neighbour of a Gaussian peak lies 0 to 4,095 below it;
- flat tops of a few hundred counts, as sparse histograms give, with a tie or a rise of one
  step, small drops, and outer values above the peak;
- edges, with the larger drop at ``2^15 - 1`` or ``2^15``, the peak weight at ``2^16 - 1`` or
  ``2^16``, and outer values equal to the peak or one above it.

Every run without ``--full`` has one centroid frame of each kind, in which the even channels
have ``s_c = 0`` and the odd ones shifts of 1 to 7, and the flat tops and edges also appear in
the random frames. The model fails unless the centroid echoes at ``s_c = 0``, and again those
at ``s_c > 0``, meet every corner of the shared weights in the table below. It also fails on a
centroid delta beyond 64 in magnitude.

.. list-table:: Corners of the shared weights
   :header-rows: 1

   * - corner
     - condition
   * - tie
     - ``f = 0``
   * - drops reduced, rise reduced to 0
     - a drop shift above 0, and ``r' = 0`` with it
   * - largest whole drop, smallest reduced drop
     - ``max(r, f)`` of ``2^15 - 1`` and of ``2^15``
   * - weights whole, weights reduced
     - a weight shift of 0 and above 0
   * - largest whole peak weight, smallest reduced peak weight
     - ``w[0]`` of ``2^16 - 1`` and of ``2^16``
   * - outer weight capped, outer weight at the peak weight
     - ``w[-2]`` or ``w[2]`` above ``w[0]``, and equal to it

With ``--ue`` (tests ``range_ue``, ``range_ue_spatial_reset`` and ``range_ue_rate``) the model
flags about 15% of the channels and the last channel of every third frame, drawn from a
generator of its own. A flagged channel arrives as the peak search sends it, a channel end with
``ue`` set and an echo count of 0, and its point item must carry ``ue``. Every other item carries
``ue`` clear. A copy of ``lrp_range`` that dropped the flag failed ``range_ue`` with 96 errors in
2,704 checks (a deliberate test bug, applied to a copy only).

With ``--spatial`` (tests ``range_spatial``, ``range_spatial_reset`` and
``range_spatial_rate``) three in four frames set SPATIAL, and frames are added with offsets of
up to ten ticks, offsets of -32,768 and 32,767, offsets of 31, 32, -32 and -33 around the half
tick, and offsets whose o_t puts an aligned track position on -1, 0 and 1 and on both sides of
16,383. The model prints the number of aligned echoes and of those with a position on a clamp.
Windowed echoes of these frames keep the full offset.

Every frame also has eight shot counts and a shift per channel, drawn from a generator of their
own so that the echo stimulus stays that of the release 1.2 vectors. One frame in three has every shift 0. The
counts are those of a frame whose every slot fired, those of random refused slots, random
values below 2^16 (also a ``count[s]`` above ``count[0]``), or counts of 0 to 3. Three corner
frames are added to every run without ``--full``. Each gives channel c the shift ``c mod 8``
and each shift a list of intensities, so the scaled intensity lands exactly on an integer
quotient from an inexact ratio, on 65,535 and one past it, on a ratio of 1 and below 1, on
``count[s_c] = 0``, on I = 65,535 with a ratio of 65,535, and on a frame without shots whose
unshifted channels still report I. The model fails when one of these cases is missing. The
testbench checks both intensities of every echo and that both are 0 in every end item.

We applied five faults to copies of the RTL and ran ``range`` on each. All five failed:

.. list-table:: Deliberate test bugs, applied to copies only
   :header-rows: 1

   * - fault
     - errors in 2,957 checks
   * - the floored ratio in place of the ceiling
     - 72
   * - no saturation at 65,535
     - 374
   * - shift 0 scaled like the others
     - 188
   * - ``count[s_c] = 0`` divided like the others
     - 233
   * - the kept ratio not cleared at a frame end
     - 4

Four more faults in the shared weights were applied the same way, with the vectors of
``range`` that test the shared weights at every shift (3,329 checks). All four failed:

.. list-table:: Deliberate test bugs in the shared weights, applied to copies only
   :header-rows: 1

   * - fault
     - errors in ``range``
   * - rise and fall swapped in ``U[-2]``
     - 600
   * - ``w[-2]`` not capped at the peak weight
     - 32
   * - the drop shift taken from the rise alone
     - 194
   * - outer weights limited to 16 drops at ``s_c = 0`` and shared only at ``s_c > 0`` (the
       RTL of commit db74add)
     - 155

The last fault also failed every other test of the unit that runs the RTL, with 26 errors
(``range_scale_rate``) to 248 errors (``range_spatial``).

The testbench drives items and the output ready at random rates, changes each buffer's
snapshot and counts between frames, and resets the unit in traffic with ``+reset_cycle``. With
``+rate_check`` and full rates it measures the cycles per channel of four echoes and fails above
256. ``range_scale_rate`` runs three full frames, two of them with shifts, and took 191 cycles
per channel.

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
     - 0.00781
     - 0.00781
   * - parabolic
     - on
     - 0.00782
     - 0.00784
   * - centroid
     - on
     - 0.00787
     - 0.00847

With correction on, 35 of the 3,918 echoes have their peak one bin away from the float64 peak.
The ones we inspected were exact ties, which the float64 sums break either way by their own
rounding.
