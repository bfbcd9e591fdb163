Ingress
=======

``lrp_ingress`` matches start markers to fired shots, attributes events to the open shot, and
turns each attributed event into a histogram update, a gated count or an out-of-window count. In
zoom frames it also counts the events that fall just before each window. It takes four events and
one marker every cycle and never stalls.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_ingress``
     - port registers, shot queue, attribution, counters, close delay, out-of-window and
       pre-window counts
   * - ``lrp_ingress_lane``
     - one lane, four instances: delay, gate compares and window offsets, bin select, pre-window
       hits

Every TDC input and every input from the sequencer is registered at the port. They keep their
relative timing, so attribution works on the port cycles of the interface specification one
cycle later.

Attribution
-----------

Fired shots enter a queue of shot tags (buffer and configuration ID) in the cycle after their
push, so a shot waits for its marker from T + 1. A marker takes the oldest waiting shot and opens
it, and the events of the marker's cycle already belong to it. A close first ends the open shot,
after the events of its own cycle. With no open shot it retires the oldest waiting shot as a
missed marker. A marker with no waiting shot is a stray marker.

Validation keeps every close before the next slot, so at most one shot is unclosed at any
time. Assertions check this, and the queue has two entries.

Lanes
-----

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - delay
     - ``d = time - start`` as a signed 15-bit value, and the frame's settings for the event's
       channel from ``snapshots_i[buffer]``
   * - compare
     - sign, ``d < gate_start``, ``d >= gate_end``, ``d - start_w`` for both windows, ``d >>
       bin_shift``, the dead span ``tau_f << zoom_shift``
   * - bin
     - window hits from the high bits of each offset, window 0 first, bin select, outcome,
       pre-window hits

Each stage has one 15-bit add or compare chain at most. A window hit needs no compare, because
an offset lies in ``[0, 512 << zoom_shift)`` exactly when its bits from ``9 + zoom_shift`` up
are zero.

A pre-window hit for window w is an event whose offset ``d - start_w`` is negative while the
offset plus the dead span is not. Only events with a non-negative delay on an enabled, windowed
channel can hit. This clips the span at delay 0, so ``s_w`` is never formed. The add of the span
is the one chain of the bin stage. Neither sum can wrap for such an event, because d and
``start_w`` stay below 2^14 and the span below 2^11. The span is taken from FINE_DEAD_TIME as
written, whatever FINE_PILEUP says.

Latency
-------

.. list-table::
   :header-rows: 1

   * - output
     - cycles after the event or input at the port
   * - ``updates_o``, ``counts_o``
     - 5
   * - ``global_counts_o``
     - 2
   * - ``close_valid_o``, ``close_o``
     - 6 after ``frame_close_valid_i``
   * - out-of-window and pre-window counts on the read port
     - 6

The frame close therefore leaves one cycle after the updates of its own cycle, which are the
last of the frame. Every count of the frame can be read from the cycle in which its close
leaves.

Out-of-window counts
--------------------

Each buffer has 64 counters of 24 bits in flops. Up to four lanes add to one channel in a cycle.
A counter saturates at ``2^24 - 1`` and clears in the boundary cycle of its buffer. The read port
is combinational.

Pre-window counts
-----------------

Each buffer has one 16-bit counter per channel and window in flops, 4,096 flops for both buffers.
They are built like the out-of-window counters. The increment of a counter is the number of
lanes that flag its channel and window (0 to 4), and the carry of one add selects the saturated
value 65,535. An event in both spans flags both windows. A counter clears in the boundary cycle
of its buffer, and the clear wins over an increment in that cycle, as for the out-of-window
counters.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - meaning
   * - ``oow_read_buffer_i``, ``oow_read_channel_i``
     - in
     - 1, 6
     - read address, shared with the out-of-window count
   * - ``prewin_read_counts_o``
     - out
     - 2 x 16
     - ``P_0`` and ``P_1`` of the addressed buffer and channel, index w

The port is combinational like ``oow_read_count_o``, so ``lrp_bgest`` reads N and both counts of
a channel in one cycle.

Decisions
---------

These rules fill gaps in the interface specification.

- The accepted count (``counts_o.accepted``) counts the events that produce an update. An event
  that passes the gate but misses both windows of a windowed channel counts as out of window
  only. This keeps the identity that accepted equals the sum of bins plus saturation loss plus
  drops.
- A marker in the push cycle of a shot is stray, because the shot waits from the next cycle. A
  marker in the close cycle opens the shot for that cycle alone.
- Events of a shot whose marker is missing are unattributed.
- A window may reach past the range end. Its bins stay below 512 within the window, so nothing
  is clamped.

Verification
------------

The unit testbench (``dv/unit/ingress``) drives frames as the sequencer would, with random
snapshots that pass validation, and a cycle model of attribution, gating and binning written
from the specification. At each frame close it compares the frame's histogram, accepted, gated,
out-of-window and missed counts, and the fired count of the close. It reads every out-of-window
and pre-window counter through the read port after each close, checks that no update of a frame
follows its close and that no count of a buffer comes before its boundary or after its close,
and compares the global counters at the end and around each reset. Directed
counters cover events on both gate edges, before the start, in the last bin of the range, stray
and missed markers, unattributed events, overlapping windows, coarse fallback, window 1,
out-of-window events, four events on one channel and bin in one cycle, events in marker and
close cycles and resets in the middle of frames.

For the pre-window counts the snapshots draw FINE_DEAD_TIME from 0 to 255 with extra weight on 1
and 127, windows at delay 0 and inside the dead span, and overlapping, abutting and close window
pairs. Some coarse frames keep valid windows in their table, and these must count nothing. The
read port is also read in the cycle after every boundary, where the buffer's counts must be zero,
and both buffers are read back as zero after every reset. One frame per run puts four lanes on
one channel for 72,000 events one tick before a start that both windows share, so both counts
must stop at 65,535. Directed counters cover events on the first and last tick of a span and one
tick outside it, a window at delay 0, clipped spans, events in both spans, gated, accepted and
out-of-window events in a span, disabled channels, coarse frames, abutting windows, four lanes
on one count, saturation, FINE_DEAD_TIME of 1 and 127, boundaries and resets with counts
standing.

Assertions in the unit check that every lane hit reaches its counter, that each counter's next
value is the saturating sum of its hits, that a boundary leaves its buffer's counts at zero, that
only the open shot's buffer changes, and that no event counts before a window it also falls in.
