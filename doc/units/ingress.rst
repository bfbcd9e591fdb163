Ingress
=======

``lrp_ingress`` matches start markers to fired shots, attributes events to the open shot, and
turns each attributed event into a histogram update, a gated count or an out-of-window count. In
zoom frames it also counts the events that fall just before each window. In frames whose profile
sets SPATIAL it aligns the coarse-binned channels by their zero offsets before binning. It takes four events and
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

Fired shots enter a queue of shot tags (buffer, configuration ID and the low seven bits of the
slot index) in the cycle after their push, so a shot waits for its marker from T + 1. A marker takes the oldest waiting shot and opens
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
       channel from ``snapshots_i[buffer]``, with the whole-tick offset o_t and the slot
       selection
   * - compare
     - sign, ``d < gate_start``, ``d >= gate_end``, ``d - start_w`` for both windows, ``d >>
       bin_shift``, the dead span ``tau_f << zoom_shift``, the aligned delay ``d' = d + o_t``
   * - bin
     - window hits from the high bits of each offset, window 0 first, ``d' < 0`` and ``d' >=
       range_end``, ``d' >> bin_shift``, bin select, outcome, pre-window hits

Each path through a stage has one 15-bit add or compare chain at most. The adds and compares of
a stage sit side by side, never one after another. A window hit needs no compare, because
an offset lies in ``[0, 512 << zoom_shift)`` exactly when its bits from ``9 + zoom_shift`` up
are zero.

A pre-window hit for window w is an event whose offset ``d - start_w`` is negative while the
offset plus the dead span is not. Only events with a non-negative delay on an enabled, windowed
channel can hit. This clips the span at delay 0, so ``s_w`` is never formed. The add of the span
is the one chain of the bin stage. Neither sum can wrap for such an event, because d and
``start_w`` stay below 2^14 and the span below 2^11. The span is taken from FINE_DEAD_TIME as
written, whatever FINE_PILEUP says.

Slot selection
--------------

An event of a shot whose slot is not selected for its channel is treated like an event of a
disabled channel. The delay stage reads the channel's shift from the snapshot of the shot's
buffer beside its mask bit and registers ``mask[c] AND slot_selected(n, s_c)`` as the channel's
enable, where n is the shot's slot index. The enable already decides the gate in the compare
stage and whether an event can hit a pre-window span, so such an event is gated and counted as
gated, whatever its delay, windows or alignment, and it never reaches a pre-window count. Only
the low seven bits of n travel with the shot, because a shift of at most 7 looks at no other
bit. The selection is a 3-bit decode and a 7-bit AND behind the channel select, next to the
offset add of the same stage, so no stage was added. With every shift 0 every slot is selected
and the lanes behave as in version 1.2.

Alignment
---------

A channel is aligned when the frame's profile sets SPATIAL and the channel is coarse-binned,
which is every channel of a coarse frame and every channel without a valid window in a zoom
frame. Windowed channels, and every channel of a frame without SPATIAL, take the path of
release 1.1 unchanged.

- The delay stage reads the channel's zero offset o from the snapshot and forms
  ``o_t = (o + 32) >>> 6`` with ``offset_ticks`` of the package, an add behind the offset
  select.
- The compare stage forms ``d' = d + o_t`` in 16 bits next to the gate compares, which still
  use d.
- The bin stage gates an aligned event whose d' is negative or at or past ``range_end``, and it
  counts as gated. Otherwise the bin is ``d' >> bin_shift``. The compare with ``range_end``
  runs beside the pre-window span add.

No stage was added, so every latency below and the first reads of UNATTRIBUTED and
STRAY_MARKERS stay as they were. With the slot selection in the delay stage, the unit alone
(``make synth SYNTH_TOP=lrp_ingress``) met 3.0 ns with +370 ps by ideal clocks and +228 ps by
the layout estimate, on the combinational read port. The worst path that ends in a lane had
+1,080 ps by ideal clocks, into the delay stage's settings behind the offset select, and the
channel enable with the selection had +1,334 ps. ``make equiv EQUIV_TOPS=lrp_ingress``, with
``EQUIV_NETLIST`` and ``EQUIV_STAGES`` set to that unit's own netlist and stages, proved the
netlist equal to the RTL. Pre-window counts always use d. Validation keeps ``range_end``
at or below ``1024 << bin_shift``, so an aligned bin is below 1,024.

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
- An event on an unselected slot of a disabled channel counts once as gated, like any event of
  a disabled channel.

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

With ``+spatial=N`` (tests ``ingress_spatial_seed1`` to ``ingress_spatial_seed3``) N per mille
of the random snapshots set SPATIAL and draw a zero offset per channel: 0, -32,768 or 32,767,
whole ticks within eight ticks plus 31 or 32, minus 32 or 33, random, or within ten ticks. The
model aligns coarse-binned channels from the formulas of the interface specification. Directed
events are placed so that d' is -1, 0, ``range_end - 1`` and ``range_end``, and next to the
gate end. The run fails unless it has seen events moved by their alignment, aligned events on
delay 0 and on the last tick of the range, events gated below 0 and past the range by
alignment, and windowed events of a SPATIAL frame. Without the plusarg no snapshot sets SPATIAL
and the random stream is that of the plain tests.

Seven in ten random snapshots draw a shift per channel, 0 on four channels in ten, 1 on three,
2 or 3 on two and 4 to 7 on one, and the frames run 2 to 12 slots. The model gates an event of
an enabled channel on an unselected slot before every other test and skips it in the pre-window
counts. The frame close carries counts per shift built from the fired slots, and the whole
close is compared after the lanes. The run fails unless it has seen unselected events on each
of the four lanes, inside a window, outside both windows, in a pre-window span, on all four
lanes at once (directed runs), of an aligned channel (SPATIAL runs), and events on selected
slots of channels with a shift.

Assertions in the unit check that every lane hit reaches its counter, that each counter's next
value is the saturating sum of its hits, that a boundary leaves its buffer's counts at zero, that
only the open shot's buffer changes, and that no event counts before a window it also falls in.
Each lane also checks that an accepted aligned event has a bin below 1,024 and that only
coarse-binned events are aligned.
