Ingress
=======

``lrp_ingress`` matches start markers to fired shots, attributes events to the open shot, and
turns each attributed event into a histogram update, a gated count or an out-of-window count. It
takes four events and one marker every cycle and never stalls.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_ingress``
     - port registers, shot queue, attribution, counters, close delay, out-of-window counts
   * - ``lrp_ingress_lane``
     - one lane, four instances: delay, gate compares and window offsets, bin select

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
       bin_shift``
   * - bin
     - window hits from the high bits of each offset, window 0 first, bin select, outcome

Each stage has one 15-bit add or compare chain at most. A window hit needs no compare, because
an offset lies in ``[0, 512 << zoom_shift)`` exactly when its bits from ``9 + zoom_shift`` up
are zero.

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

The frame close therefore leaves one cycle after the updates of its own cycle, which are the
last of the frame.

Out-of-window counts
--------------------

Each buffer has 64 counters of 24 bits in flops. Up to four lanes add to one channel in a cycle.
A counter saturates at ``2^24 - 1`` and clears in the boundary cycle of its buffer. The read port
is combinational.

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
counter through the read port after each close, checks that no update of a frame follows its
close, and compares the global counters at the end and around each reset. Directed counters
cover events on both gate edges, before the start, in the last bin of the range, stray and missed
markers, unattributed events, overlapping windows, coarse fallback, window 1, out-of-window
events, four events on one channel and bin in one cycle, events in marker and close cycles and
resets in the middle of frames.
