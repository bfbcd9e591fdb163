lrp_peak
========

``lrp_peak`` takes four filtered values per cycle, keeps the four strongest local maxima of each
channel, and at channel end turns them into echo items above the channel threshold. The input
is never stalled except when a finished channel is still waiting for the previous channel's
threshold, which takes well under one channel period.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_peak_detect``
     - local-maximum search, one group of four bins per cycle, 3 stages
   * - ``lrp_peak_list``
     - sorted top-four list with two insertions per cycle, and the held copy
   * - ``lrp_peak_threshold``
     - kernel sums, B, V, sigma and T, then echo emission
   * - ``lrp_isqrt``
     - integer square root, one root bit per cycle

Every stage of the search and the list move on one enable. It is low only while the last group
of a channel sits in the list stage and the held copy is still busy. The enable comes from
registers, so ``in_ready_o`` does not depend on ``out_ready_i`` or ``info_valid_i``.

Search
------

A group is evaluated when the next group of its segment arrives, with the previous group and the
next group as context. The last group of a segment is evaluated in the cycle after it arrives,
with no right context, so a channel's last group never waits for the next channel. The first
group of a segment has no left context. Bins of the context that lie outside the segment take
no part in the comparisons and are flagged.

- Stage 1 forms the eight comparisons of each bin (strictly greater on the left, greater or
  equal on the right), masked by the radius and the segment, and keeps bins i-2 to i+5 of the
  window. The next group is taken from the input without its valid, which keeps the valid off
  the compare path. A group is evaluated only with a beat at the input or as the last group of
  its segment, whose right context is flagged outside.
- Stage 2 drops the first and last bin of the segment and selects the lowest and the highest
  candidate of the group. Two candidates are never adjacent, so a group has at most two.
- Stage 3 is the list insertion.

List
----

The list holds up to four entries sorted by y descending, each with its neighbourhood
``y[i-2] .. y[i+2]`` and one outside flag per neighbour. Candidates arrive in ascending bin order,
so a new candidate never beats a listed entry of equal y, and the lower of a pair beats the higher
on equal y. Each of the six items (four entries, two candidates) gets its rank from these
comparisons, and slot s takes the valid item of rank s. The merge is a loop of one cycle, made of
nine 40-bit comparisons, a 3-bit rank sum and a six-way select. Each comparison is written as two
20-bit halves that resolve side by side, because synthesis otherwise builds one ripple chain of
40 bits inside the loop.

At channel end the merged list moves to the held copy and the filling list clears. The held copy
is released when the channel's last item has been loaded into the output register.

Threshold and emission
----------------------

``lrp_peak_threshold`` runs one channel at a time from the held copy.

.. list-table::
   :header-rows: 1

   * - step
     - cycles
     - work
   * - kernel sums
     - 16
     - ``sum_k`` and ``sum_k2`` over the taps below the kernel length, one tap per cycle
   * - channel info
     - from 1
     - waits for ``info_valid_i``, which may come before or after the channel's last beat
   * - products
     - 19
     - ``a * |sum_k|`` and ``a_v * sum_k2``, one multiplier bit per cycle, 35-bit adds
   * - sign
     - 1
     - exact B in 47 bits
   * - square root
     - 36
     - ``sigma = floor(sqrt(V << 16))``, radicand of 68 bits, root of 34 bits
   * - scale
     - 8
     - ``k * sigma``, one bit of k per cycle, 35-bit adds
   * - threshold
     - 2
     - T in 49 bits, added as two halves with the carry registered between them
   * - compare
     - 1
     - ``(y << 8) > T`` for the four entries, as ``y > floor(T / 256)`` in 41 bits
   * - emission
     - 2 to 6
     - echoes strongest first, ``ItemChannelEnd``, and ``ItemFrameEnd`` when the info says so

B takes the ambient level ``ambient`` of the info and V the variance level ``ambient_var``.
The spatial filter gives each filtered channel its own a_v, and every other channel arrives with
``a_v = a``, so a profile without SPATIAL gives the same threshold as before. With a_v at most ``2^34 - 1`` and
``sum_k2`` at most 2^18, V stays below 2^52, as the unit asserts before the root.

A channel whose info has ``ue`` set (flagged by an uncorrectable error) runs every step, so its
channel end still carries B and sigma, but the compare then passes no entry. The channel emits
no echo item, and its ``ItemChannelEnd`` has ``ue`` set and ``echo_count`` 0. The held list is
released at that channel end as usual, and a flagged last channel is still followed by the
frame end.

A channel takes about 90 cycles from its held copy to its last item when the info and the
output are ready, against 256 cycles per channel of input. Because ``y << 8`` is a multiple of
256, ``(y << 8) > T`` holds exactly when ``y > floor(T / 256)``, so the compare needs only the
arithmetic shift of T and 41 bits.

Rules we fixed
--------------

These points are open in the interface specification, and we settled them as follows.

- B is exact for the threshold. The ``background`` field of the item is ``Bc = B >> 8``
  saturated to the 40-bit filtered range, and the same Bc replaces neighbours outside the
  segment. With a 34-bit ambient level and ``|sum_k|`` at most 2,048, Bc stays below 2^37, so
  the saturation is built but never acts.
- Echo items carry the channel's echo count in ``echo_count``, and ``ItemChannelEnd`` carries
  B, sigma and the channel flags as well.
- ``ItemFrameEnd`` carries the buffer and the channel of the frame's last channel. Its other
  fields carry no meaning, except ``ue``, which is always clear, so that a frame end never looks
  like a flagged channel downstream.
- The frame end is taken from ``last_in_frame`` of the channel info. The flag of the same name
  on the beats is not used.
- A channel info is taken only when its channel is the held one. An info may therefore wait
  on the port, and the producer must not hold back later beats behind it.

Assertions
----------

The unit checks its handshakes (inputs stable while not accepted, output stable until accepted),
beats in group order, at most two and never adjacent candidates per group, a sorted and packed
list, no overwrite of a busy held copy, an info that matches the held channel, passing entries
that form a prefix of the list, the radius within 1 to 4, and no echo emitted for a channel
flagged by ``ue``. Cover points reach a flagged channel whose echoes would have passed and a
flagged last channel of a frame.

Tests
-----

``dv/unit/peak/model.py`` writes the stimulus and the expected items from the rules above with
Python integers. It finds candidates twice, with a loop over the rule and with numpy sliding
windows, and checks radius-1 segments without plateaus against ``scipy.signal.find_peaks``.
``find_peaks`` places a plateau's peak at its middle and has no radius, so plateau segments and
larger radii are left to the rule. Filtered values of the realistic channels come from
``scipy.signal.lfilter``, cross-checked with an exact integer convolution.

.. list-table::
   :header-rows: 1

   * - case
     - shape
   * - two echoes one bin apart
     - radius 1 finds both, radius 2 the first
   * - plateaus
     - runs of 1 to 6 equal bins, leftmost bin taken
   * - edge bins
     - high first and last bins of each segment, candidates next to them with outside neighbours
   * - ambient above the threshold
     - flat channel (no candidate) and noisy channel (hundreds of candidates, top four kept)
   * - ties
     - equal peaks in different groups and two equal peaks inside one group
   * - threshold edge
     - peaks at T - 1, T, T + 1 and T + 2 counts of y, with T on, one below and between
       multiples of 256
   * - extremes
     - full 40-bit values, negative taps, ambient at the top of its range, k of 0 and 255
   * - realistic
     - Poisson ambient with Gaussian returns, filtered with the frame's kernel

The testbench drives beats, infos and the output ready at random rates, presents each info at a
random point before or after its channel's last beat, and lets the next frame's beats run while
the previous frame drains. A run with ``+reset_cycle`` resets the unit in the middle of traffic
and then repeats the whole stimulus, which must match from the start. With ``+rate_check`` and
full rates, each info follows its channel's last beat and the input must never stall.

With ``--ue`` the model flags about 30% of the channels and the last channel of every third
frame, from a generator of its own, and expects no echoes and ``ue`` on the channel end of each
flagged channel. Without the option every ``ue`` is clear, and the frame end must always carry
``ue`` clear. ``peak_ue``, ``peak_ue_rate`` (full rates, variance levels) and ``peak_ue_reset``
run it. Two deliberate test bugs, applied to copies of ``lrp_peak_threshold`` only, both failed
``peak_ue``:

.. list-table::
   :header-rows: 1

   * - fault
     - errors
   * - a flagged channel's echoes are emitted
     - 98,879 in 49,407 checks
   * - the channel end drops ``ue``
     - 44 in 7,581 checks

With ``--variance`` (tests ``peak_variance`` and ``peak_variance_rate``) the model draws a
variance level for every channel apart from its ambient level: equal to it, 0, ``2^34 - 1``,
one above it, a random level, or a random fraction of it. The model counts the channels whose
sigma moves and those whose echoes change against ``a_v = a``, and prints both. The default
vectors keep ``a_v = a``. The infos carry ``ambient_var`` as a field of their own, so an
unassigned variance level fails the test.

Two more ``lrp_isqrt`` instances in the testbench check the root by its bounds
(``r * r <= x < (r + 1) * (r + 1)``), for every radicand at 12 bits and for 3,000 random, square
and near-maximum radicands at 68 bits.
