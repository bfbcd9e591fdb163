lrp_zoom
========

``lrp_zoom`` keeps two tracks per channel and derives the AUTO window table from them. It
watches every point item that ``lrp_out`` accepts and never stalls it. Updates are staged per
buffer while a frame's items pass, and applied at the boundary that next takes the buffer, two
frames later (``boundary_i`` with ``boundary_buffer_i``), before that frame's window table is
written. Frame k's windows therefore reflect exactly the frames up to k - 2, whatever the frame
length or the bus latency.

State
-----

.. list-table::
   :header-rows: 1

   * - state
     - per channel and track
     - reset
   * - applied track
     - valid, centre in ticks (14 bits), miss count (4 bits)
     - invalid, 0, 0
   * - staged update, per buffer
     - operation (none, set, miss), valid for a set, centre
     - none

Everything is in flops, about 6,800 bits. Only one channel of one buffer is written per item.

Staging
-------

Items of one channel arrive together, so the unit keeps one hit flag per window for the
current channel and clears it at the channel end.

.. list-table::
   :header-rows: 1

   * - item
     - coarse channel
     - windowed channel
   * - ``ItemEcho``
     - echo 0 or 1 stages a set of that track with its track position
     - the first echo in a window that is valid in the frame stages a set of that track with
       its track position
   * - ``ItemChannelEnd``
     - with at least one echo, each track without an echo stages a set to invalid
     - each window valid in the frame without a hit stages a miss

A channel end with ``ue`` set (a channel flagged by an uncorrectable error) stages nothing,
coarse or windowed, so the channel's tracks stay as they are at the apply: no set, no miss and
no invalidation. Such a channel has no echo items, so nothing else of it reaches the staged
updates.

A channel is windowed when its items say so (``point_item_t.windowed``), and a window is valid
in the frame when ``snapshots_i[buffer].windows[channel][w].valid`` is set. Every channel gets a
channel end, so a windowed channel without echoes still ages its tracks.

Apply
-----

In the boundary cycle B the unit applies the updates staged in ``boundary_buffer_i`` to all
tracks and clears them. A set replaces the track, valid or not, with miss count 0. A miss
advances the count of a track that is valid at that moment and invalidates the track when the
count would exceed the miss limit of the staged frame's snapshot. That snapshot is
``snapshots_i[boundary_buffer_i]``, which still holds the staged frame in B because ``lrp_regs``
writes the new one at the end of the cycle. Updates staged in the other buffer in the same cycle
are kept.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - port
     - type
     - use
   * - ``boundary_i``
     - ``logic``
     - boundary cycle B, which applies, from ``zoom_boundary_o`` of ``lrp_shot``, a kept copy of
       the boundary flop, because the track apply alone loads the boundary with some 500 pins
   * - ``boundary_buffer_i``
     - ``buffer_t``
     - the buffer that B takes, whose staged updates are applied

Version 1.2 applied the updates when the frame completed. A frame that completed before the next
boundary, a long frame for example, then reached that next frame's windows one frame early.

Auto windows
------------

``auto_windows_o`` is combinational from the tracks as they stand after this cycle's apply and
from ``next_profile_i``, so the snapshot written in B already holds the applied tracks. Outside
B it follows the registered tracks. Valid track w gives valid window w with start
``clamp(centre - (256 << zoom_shift), 0, max(0, range_end - (512 << zoom_shift)))``. An invalid
track gives an invalid window, whose start carries no meaning.

Timing
------

The apply now lies on the combinational path to ``auto_windows_o``. The unit alone
(``make synth SYNTH_TOP=lrp_zoom``, ASAP7 slow corner, 3.0 ns, the block's constraints) has
29,226 cells and 6,786 registers, with a worst slack of +103 ps by ideal clocks and 0 ps by the
layout estimate. Both worst paths run port to port, from ``boundary_buffer_i`` and from
``next_profile_i`` to ``auto_windows_o``, and are timed between the 900 ps input and output
delays of the constraints. In the block they start at flops of ``lrp_shot`` and ``lrp_regs`` and
end at the snapshot flops of ``lrp_regs`` behind the window select. A layout of the unit by
itself under the same port delays has no margin left and has not been run on this version.

Rules we fixed
--------------

- The update of a frame is applied to the tracks as they stand at the boundary that applies
  it. A track that an earlier apply invalidated is revived by a hit, and a miss does not touch
  it.
- The apply does not depend on the configuration ID. A frame staged under an older ID still
  updates the tracks at its boundary, as in version 1.2.
- The staged updates do not depend on the window source. A MANUAL zoom frame updates the tracks
  like an AUTO one, with its own windows as the windows of the frame.
- A zoom frame's channel without a valid window is a coarse channel and acquires tracks.
- Only the first two echoes of a coarse channel are used, so a coarse channel with one echo
  invalidates its track 1.
- A centre is the item's ``position`` field, which ``lrp_range`` computes before the zero offset.
  The reported distance includes the offset and is never read here, so a channel's calibration
  does not move its windows.

Assertions
----------

The unit checks that no item of a buffer arrives in its boundary cycle, that the staged
updates of a buffer are clear after its boundary, that the tracks change only in boundary
cycles, that a windowed echo lies in a window valid in its frame, that a coarse echo carries
window 0, and that no echo carries ``ue``. Cover points reach a flagged windowed channel that
would have staged a miss and a flagged coarse channel.

Tests
-----

``dv/unit/zoom/model.py`` writes a step script (boundaries with the frame's window validity and
miss limit, point items, profile changes and one reset) and the expected window table after each
step of interest. Each boundary line is followed by the window table that ``auto_windows_o``
must show in that cycle, after the apply of the frame two back. The frames start coarse to
acquire, then run AUTO frames whose windows come from the model's own tracks at their
boundary, a coarse frame that acquires again, and random MANUAL frames. The boundary of frame
k + 1 falls at a random place among the items of frame k, so the testbench checks that frame k's
updates reach the windows only at the boundary of frame k + 2 and not while its items pass. Two
boundaries without items end the run. Centres and range ends are placed on both sides of both
clamps. The testbench writes the new snapshot in the cycle after each boundary, drives the next
boundary's buffer between boundaries, idles at random and puts a boundary and an item of the
other buffer into one cycle.

With ``--ue`` (``zoom_ue`` and ``zoom_ue_pairs``) a generator of its own flags about 20% of the
channels of each frame. Their echoes are drawn as before and then withheld, so the frames stay
as they are without the option, and the model stages nothing for them. It fails unless some
flagged windowed channel has a track valid in its frame and some flagged coarse channel had
echoes. A copy of ``lrp_zoom`` that staged the flagged channel ends as usual failed ``zoom_ue``
with 2,031 errors in 449 checks (a deliberate test bug, applied to a copy only).

Each echo carries a distance that includes a zero offset and a position that does not, and the
model centres tracks on the position only. The default cases draw a random offset per channel.
Four more cases give every channel the same offset, +300 and -300 ticks and the two ends of the
16-bit field, and about half of their windowed echoes sit near the track, as a target that holds
still.

.. list-table::
   :header-rows: 1

   * - test
     - zero offset of every channel
   * - ``zoom``, ``zoom_pairs``
     - random per channel
   * - ``zoom_offset_plus300``
     - +19,200 (+300 ticks)
   * - ``zoom_offset_minus300``
     - -19,200 (-300 ticks)
   * - ``zoom_offset_min``
     - -32,768
   * - ``zoom_offset_max``
     - 32,767
