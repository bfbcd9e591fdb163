Dalim-LRP interface specification
=================================

Dalim-LRP is a 64-channel direct time-of-flight histogramming and ranging processor. It takes up
to four TDC events per cycle, accumulates 1,024 bins of 16 bits per channel in one of two
histogram buffers, and turns each finished buffer into up to four echoes per channel. Echoes
leave as 64-bit point records on an AXI4-Stream port, and an AXI4 write master dumps
histograms, raw or packed, and point tables to memory. Firmware configures and watches the
block through APB4.

This document is what the block does at its ports. It is written so that a reference model and
tests can be built from it without reading the RTL. The package ``lrp_pkg`` holds the constants
named here.

Clock and reset
---------------

One clock, ``clk_i``, runs the whole block at 333.33 MHz (3.0 ns) nominal and at most 333.5 MHz
(+0.05%). Every port is synchronous to its rising edge. There is one reset domain.

``rst_ni`` is asynchronous and active low. It is synchronized inside with two stages, so the
internal reset is released on the second rising edge after ``rst_ni`` rises. While the internal
reset is active:

- ``pready`` is low, so no APB transfer completes;
- ``laser_trig_o``, ``frame_sync_o``, ``spad_gate_o``, ``irq_o``, ``m_axis_tvalid``,
  ``m_axi_awvalid`` and ``m_axi_wvalid`` are low, and ``m_axi_bready`` is low;
- TDC inputs are ignored.

The bus peers (APB master, stream sink, AXI slave) are reset with the block. After release every
register holds its reset value and no configuration is valid. The histogram init sweep then
writes zero to both buffers, the zero code word of every row (1,024 cycles, see ECC on the
histogram SRAM), and no frame can start before it ends. The
eye-safety limiter refuses every trigger for one full window (333,500 cycles) after release, as if
the cap had just been reached.

An APB transfer whose setup phase is the first cycle after release completes with no wait state.
A transfer whose setup phase falls into the internal reset is taken in its first access cycle
after release and completes one cycle later, so it sees one wait state.

Top-level ports
---------------

.. list-table::
   :header-rows: 1
   :widths: 24 6 10 60

   * - port
     - dir
     - width
     - description
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous active-low reset
   * - ``paddr_i``
     - in
     - 12
     - APB4 byte address, bits 1:0 ignored
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB4 control
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``pstrb_i``
     - in
     - 4
     - write strobes
   * - ``pprot_i``
     - in
     - 3
     - ignored
   * - ``pready_o``, ``pslverr_o``
     - out
     - 1 each
     - APB4 response
   * - ``prdata_o``
     - out
     - 32
     - read data, zero on writes and on errors
   * - ``irq_o``
     - out
     - 1
     - level interrupt, OR of enabled status bits
   * - ``laser_trig_o``
     - out
     - 1
     - one-cycle pulse per fired shot
   * - ``spad_gate_o``
     - out
     - 64
     - per-channel SPAD gate enables
   * - ``frame_sync_o``
     - out
     - 1
     - one-cycle pulse at each frame boundary
   * - ``tdc_start_valid_i``
     - in
     - 1
     - a start marker is present
   * - ``tdc_start_time_i``
     - in
     - 14
     - start marker time in ticks
   * - ``tdc_ev_valid_i``
     - in
     - 4
     - per lane, an event is present
   * - ``tdc_ev_channel_i``
     - in
     - 4 x 6
     - per lane, channel
   * - ``tdc_ev_time_i``
     - in
     - 4 x 14
     - per lane, time in ticks
   * - ``m_axis_tvalid_o``, ``m_axis_tready_i``
     - out, in
     - 1 each
     - point stream handshake
   * - ``m_axis_tdata_o``
     - out
     - 64
     - point or trailer record
   * - ``m_axis_tlast_o``
     - out
     - 1
     - set on the trailer record only
   * - ``m_axi_awvalid_o``, ``m_axi_awready_i``
     - out, in
     - 1 each
     - write address handshake
   * - ``m_axi_awaddr_o``
     - out
     - 32
     - burst byte address, 16-byte aligned
   * - ``m_axi_awlen_o``
     - out
     - 8
     - beats minus one, 0 to 15
   * - ``m_axi_awsize_o``, ``m_axi_awburst_o``
     - out
     - 3, 2
     - constant 4 (16 bytes) and 1 (INCR)
   * - ``m_axi_wvalid_o``, ``m_axi_wready_i``
     - out, in
     - 1 each
     - write data handshake
   * - ``m_axi_wdata_o``, ``m_axi_wstrb_o``, ``m_axi_wlast_o``
     - out
     - 128, 16, 1
     - write data, byte strobes, last beat of a burst
   * - ``m_axi_bvalid_i``, ``m_axi_bready_o``
     - in, out
     - 1 each
     - write response handshake
   * - ``m_axi_bresp_i``
     - in
     - 2
     - OKAY, EXOKAY, SLVERR or DECERR

The AXI4 master uses one ID (zero, not brought out) and has no read channels. Every stream and
memory port follows the valid/ready rules of its protocol: a valid, once raised, holds with
stable payload until accepted.

Every output is driven straight from a flop, so it changes only at the rising edge of
``clk_i`` and never glitches, with the exceptions below. None of them depends combinationally on
an input.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - output
     - logic after the last flop, and why it is allowed
   * - ``m_axis_tvalid_o``, ``m_axi_wvalid_o``
     - the empty decode of an output queue's occupancy count. The receiver samples them at the
       clock edge, so a glitch between edges is never seen.
   * - ``m_axis_tdata_o``, ``m_axis_tlast_o``, ``m_axi_wdata_o``, ``m_axi_wstrb_o``,
       ``m_axi_wlast_o``
     - the read multiplexer of an output queue, and a gate that holds the payload at zero while
       its valid is low. The payload is sampled at the clock edge only together with its valid.
   * - ``m_axi_awsize_o``, ``m_axi_awburst_o``
     - constants

TDC interface
-------------

A shot is one firing of the laser, seen as a one-cycle pulse on ``laser_trig_o`` in cycle T.
The TDC reports, for each fired shot, one start marker and any number of events, four lanes per
cycle. Every time on these ports counts 125 ps ticks from that shot's trigger edge, so a time
never wraps inside a shot. The contract is:

- the marker and the events of a shot arrive in cycles T+1 to T + spad_off + tdc_bound,
  inclusive, where both settings are in cycles and come from the frame's profile;
- shots are served in order, and a shot's marker arrives no later than its events.

The block cannot stall the TDC and keeps no assumption beyond the contract. Inputs that break it
are counted, never misattributed.

Attribution
~~~~~~~~~~~

Each fired shot waits for its marker from cycle T+1. A marker is matched to the oldest fired
shot that has no marker yet and whose close has not passed. The matched shot is open from the
marker's cycle up to and including its close cycle, T + spad_off + tdc_bound. At most one shot
is open at a time, because validation keeps the close before the next slot.

- An event in the marker's own cycle belongs to the shot that the marker opens.
- A marker with no fired shot waiting is a stray marker. It is counted and ignored.
- A shot whose close passes without a marker is a missed marker. It is counted in its frame.
- An event while no shot is open is unattributed. It is counted and dropped.

Gating and binning
~~~~~~~~~~~~~~~~~~

For an event of the open shot, the delay is ``d = time - start_time`` as a signed 15-bit value.
The event is gated (counted and dropped) when d is negative, when its channel is disabled in the
profile's mask, when the shot's slot is not selected for its channel (see Adaptive shot counts),
or when d lies outside the half-open event gate ``[gate_start, gate_end)``. Otherwise it is
accepted and mapped to a bin.

- Coarse binning: ``bin = d >> bin_shift``. Validation ensures the bin is below 1,024.
- Zoom binning, for a channel that has at least one valid window: window w covers
  ``[start_w, start_w + (512 << zoom_shift))``. Window 0 is tested first, so it wins where the
  two overlap. A hit in window w maps to ``bin = 512 * w + ((d - start_w) >> zoom_shift)``. An
  accepted event that misses both windows is not histogrammed. It increments the channel's
  out-of-window count for the frame and the frame's out-of-window counter.
- Zoom binning, for a channel with no valid window: coarse binning as above.

In a frame whose profile sets SPATIAL, every coarse-binned channel (every channel of a coarse
frame, and every channel of a zoom frame that has no valid window) is aligned before binning.
With the channel's zero offset o (1/64 tick), its whole-tick part is ``o_t = (o + 32) >> 6``
(rounded half up, -512 to 512) and the event's aligned delay is ``d' = d + o_t``. The gate tests
above still use d. An event that passes them but whose aligned delay is negative or at or past
``range_end`` is gated and counted as gated. Otherwise it is accepted with
``bin = d' >> bin_shift``. Windowed
channels and every channel of a frame without SPATIAL are not aligned. The histogram dump of
such a frame holds the aligned bins. Pre-window counts always use d.

Pre-window counts
~~~~~~~~~~~~~~~~~

In a zoom frame the block also counts, per buffer, channel and valid window w, the detections
just before the window. With ``tau_f`` the profile's FINE_DEAD_TIME, the span before window w is
``[start_w - s_w, start_w)`` with ``s_w = min(tau_f << zoom_shift, start_w)``. Every event of the
open shot whose channel is enabled in the profile's mask, whose shot's slot is selected for the
channel, and whose delay d lies in that span increments the pre-window count ``P_w`` of its channel and window. The event gate and the other
window do not matter here, because every detection makes the SPAD dead, so one event can also be
accepted, gated or out of window as above. An event can fall in the spans of both windows and
then increments both counts. ``P_w`` is 16 bits and saturates at 65,535. Four lanes that hit one
count in one cycle all land. The counts of a buffer are zero at its boundary and are counted
whatever FINE_PILEUP says. They are seen only through the correction below.

Every accepted event that is mapped to a bin increments the frame's accepted counter and one bin
of the frame's buffer, unless the histogram drops it (see Histogram). Out-of-window events are
counted only as out of window. The accepted counter counts events before any histogram drop, so
accepted equals the sum of the frame's bins plus counted saturation loss plus counted drops.

Because a SPAD window closes within 2^14 ticks of the trigger, the last ticks before
``2^14 - start_time`` of delay cannot be observed at the longest range.

Frames and the sequencer
------------------------

A frame is ``shots`` shot slots under one configuration, histogrammed into one buffer. Frames use
buffer 0 and buffer 1 alternately, buffer 0 first after reset.

Boundary
~~~~~~~~

A frame boundary is a cycle B in which ``frame_sync_o`` pulses. The sequencer starts a frame
when all of these hold: ``CTRL.ENABLE`` is set, a configuration has been accepted since reset,
the init sweep is done, and the next buffer is FREE, all in the boundary cycle itself. The first
boundary after these hold comes within 16 cycles, and none comes if ENABLE is cleared before it.
A later boundary comes at the next frame's first slot time, which is the last
slot time of the previous frame plus one dithered interval of the previous frame (its
PERIOD_CYC and dither settings, with ``dither(shots - 1)``). If the next buffer is not FREE then,
the sequencer holds with triggers and gates off, counts each held cycle, sets ``STATUS.HELD``
and raises ``IrqFrameHeld``, and starts the frame in the first cycle the buffer is FREE (see
Update cycles).

The sequencer decides every boundary and every slot in the cycle before it and registers
``frame_sync_o``, ``laser_trig_o`` and ``spad_gate_o``, so each pin follows its decision by
exactly one cycle. Every cycle number in this section is the cycle in which the pin shows the
event. The decision for cycle B uses the values that ENABLE and the buffer state will have in
B, so the rules above hold at the pin. A CTRL or DMA_CTRL write that completes in cycle W acts on
boundaries from W + 1, like a commit. A write that sets ENABLE while the next buffer is not FREE
makes the boundary due from W + 1, so the sequencer holds from W + 1 until the buffer is FREE.

Clearing ``CTRL.ENABLE`` lets the current frame run to its end. No new boundary follows, and the
started frames are processed completely.

At the boundary the snapshot of the frame's buffer is written from the committed bank as it
stood at the start of cycle B. A commit that completes in cycle B (its ``pready`` is high in B)
takes effect at the next boundary. ``ACTIVE_ID`` shows the new frame's ID from cycle B+1.

Slots and dither
~~~~~~~~~~~~~~~~

Slot 0 of a frame is at cycle B. Slot n+1 is at ``t(n+1) = t(n) + period_cyc + dither(n)``.

The dither comes from a 16-bit Galois LFSR with taps ``0xB400`` (x^16 + x^14 + x^13 + x^11 +
1), seeded with ``0xACE1`` at reset and never reseeded. It advances exactly once per slot, in
every frame, whether or not the slot fires and whatever the dither setting. One advance is
``s = (s >> 1) ^ (s[0] ? 0xB400 : 0)``. dither(n) uses the state after slot n's advance:

``dither(n) = ((s * (2 * amplitude + 1)) >> 16) - amplitude`` when dither is enabled, else 0.

With s uniform over the nonzero states, the dither is uniform within plus or minus the amplitude
and has zero mean to within one part in 2^16.

In the model, the state before slot 0 of the first frame after reset is the seed, and the first
slot's advance yields the state used for dither(0).

Triggers and gates
~~~~~~~~~~~~~~~~~~

At slot time t the sequencer asks the eye-safety limiter for permission. If it is granted,
``laser_trig_o`` pulses in cycle t and the shot is fired. Otherwise the slot passes without a
shot and the frame's suppressed counter increments. The limiter gives its answer for cycle t in
cycle t - 1, and the trigger flop that drives the pin is also the fire that the limiter records,
so the limiter counts exactly the pulses seen on ``laser_trig_o``.

For a fired shot at t in slot n, ``spad_gate_o[c]`` is high in cycles t + spad_on to t + spad_off
- 1 for every channel c enabled in the mask whose shift selects slot n (see Adaptive shot
counts). With ADAPT OFF every slot is selected, so every enabled channel's gate opens. The gates
stay low for a suppressed slot and while the sequencer holds.

The frame closes at ``t(shots - 1) + spad_off + tdc_bound``, whether or not the last slot fired.
The close carries the frame's eight shot counts ``count[s]``, the fired slots n of the frame with
``n mod 2^s = 0`` for s from 0 to 7, which pile-up correction and intensity scaling use.
``count[0]`` is the number of fired shots. A frame whose slots were all refused still closes, is
processed, and sends its trailer.

Eye-safety limiter
~~~~~~~~~~~~~~~~~~

A trigger at cycle t is permitted only while fewer than ``cap`` shots fired in cycles
t - 333,499 to t - 1, so no window of 333,500 cycles ever holds more than ``cap`` shots. That
window is 1 ms at the fastest clock of 333.5 MHz and 1.0005 ms at 3.0 ns, so no 1 ms window holds
more than ``cap`` shots at any allowed clock.
The limiter keeps the last 1,024 fire times in a ring, so the cap is at most 1,024. A cap of 0
refuses every trigger. After the internal reset is released, every trigger is refused until
cycle R + 333,500, where R is the first cycle after release. A window that spans a reset therefore
never holds more than ``cap`` shots, provided the reset lasts at least one cycle.

``SAFETY_CAP`` resets to 1,024 and can be lowered but never raised. Its lock bit freezes it until
reset. A new cap applies to triggers from the fourth cycle after the write completes. A cap
above 1,024 acts as 1,024. A slot in the cycle right after a fired shot is refused, which
validation makes impossible for real slots.

Adaptive shot counts
~~~~~~~~~~~~~~~~~~~~

Every channel c of a frame has a shift ``s_c`` of 0 to 7, held in the frame's snapshot. Slot n
(0 to shots - 1, counted over every slot, fired or suppressed) is selected for channel c when
``n mod 2^s_c = 0``, so slot 0 is selected for every channel. The laser fires every slot as
before, and the limiter and the frame timing do not depend on the shifts. A channel's gate opens
only for its selected slots, and the ingress takes only events from shots of selected slots (see
Triggers and gates, Gating and binning and Pre-window counts). A channel with ``s_c = 0`` behaves
exactly as in version 1.2, apart from the centroid's outer weights (see Interpolation).

The profile's ADAPT field selects where the shifts come from, and SHIFT_MAX bounds them:

.. list-table::
   :header-rows: 1
   :widths: 16 84

   * - ADAPT
     - ``s_c`` of the frame
   * - OFF (0)
     - 0 for every channel
   * - MANUAL (1)
     - ``min(SHOTS[c], SHIFT_MAX)``, from the committed SHOTS table (calibration table 3)
   * - AUTO (2)
     - the channel's entry in the AUTO state table of the frame's profile

Each channel's own fired shots are ``S_c = count[s_c]``, the close's count for its shift. Pile-up
correction, the fine-window pass and the dead-time corrected ambient use ``S_c`` in place of the
frame's fired shots. With ``S_c = 0`` no selected slot fired, so the ingress took no event of the
channel and its histogram, out-of-window count N and pre-window counts are 0. Every formula then
gives 0 (corrected values, ambient levels and pre-window shares), and the channel has no echo.

Intensity is reported for the frame's full shot count, see Distance, intensity and confidence.
Distance, confidence and the threshold use the channel's own histogram and need no scaling. A
histogram dump holds the raw counts, which firmware scales with the latched counts
``LF_SHIFT_SHOTS`` and shifts ``LF_SHIFTS``, or with the counts and shifts in the header of a
packed dump (see Packed dumps).

AUTO state
~~~~~~~~~~

The block keeps one AUTO state table per profile, 64 shifts of 3 bits each, readable as
``ADAPT_STATE_A`` and ``ADAPT_STATE_B``. Both tables reset to 0.

At each boundary, before the new frame's snapshot is written, the tables change in one of two
ways. At the first boundary after reset, and at every boundary whose configuration ID differs
from the ID of the last seeding, both tables are seeded: entry c
of the table of profile p becomes ``min(SHOTS[c], SHIFT_MAX of p)`` from the committed bank. At
every other boundary, the results staged by the frame that last used the boundary's buffer are
applied, which is the frame two before the new one. That frame is complete, because its buffer is
FREE again.

A frame whose profile runs AUTO stages a result for every channel enabled in its mask that is not
flagged by an uncorrectable error in the frame (see ECC on the histogram SRAM), from the
point items of that channel: its echo 0 with intensity I before scaling and confidence C, and the
channel's saturated flag, the flag that its point records carry (a count of the channel
saturated in the frame).

- rise, when the channel is saturated (a count of the channel saturated in the frame, with or
  without points), or when it has an echo with ``I >= INT_HIGH`` and ``C >= CONF_HIGH``;
- fall, otherwise, when the channel has no echo or ``I < INT_LOW``;
- stay, otherwise.

At the apply, channel c's entry in the table of the staged frame's profile becomes
``min(s + 1, SHIFT_MAX)`` for a rise, ``max(s - 1, 0)`` for a fall and s for a stay, where s is
the entry. A staged result is applied only when all of these hold, and is dropped otherwise:

- the staged frame's configuration ID equals the ID of the table's last seeding;
- the staged frame ran the channel's current entry, that is its ``s_c`` equals s;
- every selected slot of the channel fired in the staged frame (``count[s_c]`` equals
  ``ceil(shots / 2^s_c)``).

With zero ambient a channel's sigma is 0 and every echo has confidence 255, so only INT_HIGH
keeps stray counts on a dark channel from causing a rise. Firmware must set INT_HIGH above the
intensity of a stray count (an INT_HIGH of 0 lets one count raise the shift).

Frame k therefore runs the results of exactly the frames of its profile up to k - 2 under its
ID, whatever the frame length, the dither, the bus latency or a pause of ENABLE. Because a result
counts only when its frame ran the current entry, an entry moves at most once in two frames of
its profile. A frame that
runs MANUAL or OFF stages nothing. A frame of the other profile in INTERLEAVE stages into its own
profile's table only. The apply and the seeding take effect in the boundary cycle, so the new
frame's snapshot holds the table after them, and a read of ``ADAPT_STATE`` set up in B + 1 or
later shows it.

A reset discards every staged result with the tables. The first commit after reset gets ID 1
again, so a result staged before the reset could otherwise pass the ID test. After release the
first boundary seeds, and the first frame on each buffer applies nothing.

Configuration
-------------

Banks
~~~~~

The block holds four configuration copies.

.. list-table::
   :header-rows: 1

   * - copy
     - written by
     - holds
   * - shadow
     - APB writes
     - mode, profile A, profile B, kernel meta and taps, zero offsets, manual windows, SHOTS
       table
   * - committed
     - an accepted commit, from the whole shadow
     - the same, and the configuration ID
   * - snapshot 0 and 1
     - a boundary of a frame on that buffer, from the committed bank
     - the frame's ID, the one profile it runs, its binning, COLS, its kernel, the zero offsets,
       its window table, its 64 shifts, its frame number and dump flag

Acquisition and processing of a buffer read only that buffer's snapshot. A commit can therefore
never change a frame that has started. Firmware may edit the shadow at any time, and nothing it
writes reaches a frame without a commit.

Modes and profiles
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - MODE
     - profile of each frame
     - binning
   * - COARSE (0)
     - A
     - coarse
   * - ZOOM (1)
     - A
     - zoom
   * - INTERLEAVE (2)
     - A, B, A, B, ... starting with A at the first frame under a new ID
     - the profile's own ZOOM bit

A commit with MODE 3 is refused with FIELD_RANGE, so no frame runs under it. Validation checks
such a commit as it checks COARSE: only profile A is checked, it does not run zoom binning, and
a lower failing code of profile A is reported in place of FIELD_RANGE.

In a zoom frame, the window table comes from the zoom tracks when the profile's source is AUTO,
and from the committed manual windows when it is MANUAL. A coarse frame has no valid windows.

A frame is a dump frame when its profile's dump interval N is nonzero and the number of frames
run with that profile under the frame's configuration ID is a multiple of N. The first frame of
each profile under a new ID is therefore a dump frame.

Commit
~~~~~~

A write of 1 to bit 0 of ``COMMIT`` with all four strobes requests a commit. Any other write to
``COMMIT`` completes in one cycle with no effect (with ``pslverr`` when the strobes are not all
set). The access phase of a commit lasts exactly
``CommitCycles + 1`` = 9 cycles: ``pready`` is low for 8 cycles and high in the ninth. Validation
runs during the wait states. When the write completes, ``COMMIT_STATUS`` is final.

- An accepted commit copies the whole shadow into the committed bank with a new ID in the cycle
  the write completes, sets ``COMMIT_STATUS.REASON``, REFUSED and PROFILE to 0 and raises
  ``IrqCommitDone``.
- A refused commit changes neither the committed bank nor any snapshot. It sets the reason code
  and the failing profile in ``COMMIT_STATUS`` and raises ``IrqCommitRefused``. The old
  configuration keeps running.

An accepted commit before the next boundary replaces the committed bank. The replaced ID then
never becomes active.

Validation checks profile A, and profile B as well in INTERLEAVE. When profile A fails, it
reports profile A's lowest failing code. Otherwise it reports profile B's lowest failing code. The minimum period is ``period_cyc - dither_amplitude`` with
dither enabled, else ``period_cyc``.

.. list-table::
   :header-rows: 1
   :widths: 6 22 72

   * - code
     - name
     - refused when
   * - 0
     - NONE
     - accepted
   * - 1
     - GATE_RANGE
     - ``gate_start >= gate_end`` or ``gate_end > range_end``
   * - 2
     - BINS_MEMORY
     - ``range_end > (1024 << bin_shift)``, compared without truncation
   * - 3
     - FRAME_SHORT
     - shots is nonzero and ``shots * minimum period < P`` cycles, with the processing time P
       below
   * - 4
     - SPAD_LATE
     - ``spad_off > 682`` or ``spad_on >= spad_off``
   * - 5
     - SLOT_SHORT
     - ``spad_off + tdc_bound >= minimum period``, or the minimum period is not positive
   * - 6
     - DEAD_TIME
     - pile-up correction enabled and ``dead_time > 127``
   * - 7
     - ZERO_SHOTS
     - ``shots == 0``
   * - 8
     - KERNEL
     - the profile's kernel has length 0 or above 16, or ``centre >= length``
   * - 9
     - ZOOM_WINDOW
     - the profile runs zoom binning (see Modes and profiles), its MANUAL bit is set, and a
       valid manual window has ``start + (512 << zoom_shift) > range_end``
   * - 10
     - FIELD_RANGE
     - MODE is 3, NMS radius outside 1 to 4, ambient length 0,
       ``ambient_start + ambient_length > 1024``, or ADAPT is 3
   * - 11
     - FINE_DEAD_TIME
     - FINE_PILEUP set and ``fine_dead_time`` is 0 or above 127
   * - 12
     - SPATIAL_WEIGHTS
     - SPATIAL set and W_CENTRE, W_EDGE and W_CORNER all zero
   * - 13
     - SPATIAL_ADAPT
     - SPATIAL set and ADAPT not OFF
   * - 14
     - ADAPT_SHOTS
     - ADAPT not OFF and ``ceil(shots / 2^SHIFT_MAX) < 16``
   * - 15
     - ADAPT_MARKS
     - ADAPT is AUTO, and either ``INT_HIGH < 4 * INT_LOW`` or ``CONF_HIGH < 16 k``. The DETECT
       field K holds 16 k (UQ4.4), so the second test is ``CONF_HIGH < K``. Both are compared at
       full width. A profile in MANUAL is not checked against its marks.

The processing time P is 17,000 cycles. For a profile with SPATIAL set it is ``17,000 + (COLS +
1) * 256`` cycles, with COLS of the shadow MODE. In INTERLEAVE both profiles are checked against
``17,000 + (COLS + 1) * 256`` when either of them sets SPATIAL, because the frame after a filtered
one waits for the filter to drain (see Spatial filter).

Configuration IDs
~~~~~~~~~~~~~~~~~

Each accepted commit takes a new 8-bit ID. It is the first of ``last + 1``, ``last + 2``, ...
(modulo 256) that equals neither the committed bank's ID nor the ID of a valid snapshot, where
``last`` is the previously assigned ID (0 after reset). The first commit after reset gets ID 1.
A snapshot stays valid from its first boundary until reset, so its ID stays excluded after its
frame completes. ID 0 is issued like any other once the IDs wrap.
An ID is therefore never reissued while a frame that uses it can still emit points.

Calibration tables
~~~~~~~~~~~~~~~~~~

Four shadow tables load through ``CAL_ADDR`` and ``CAL_DATA``. Every entry resets to zero. ``CAL_ADDR`` selects the table
and the index. A write of ``CAL_DATA`` writes the entry and then sets the index to (index + 1)
modulo the table's size. A read of ``CAL_DATA`` returns the entry and leaves the index unchanged. An index at or past the
table's size addresses the entry at the index modulo the size. Bits of ``CAL_DATA`` outside the
entry format read as zero and are ignored on writes.

.. list-table::
   :header-rows: 1

   * - table
     - entries
     - index
     - entry format
   * - OFFSETS (0)
     - 64
     - channel
     - bits 15:0, signed zero offset in 1/64 tick
   * - KERNELS (1)
     - 64
     - kernel * 16 + tap
     - bits 7:0, signed tap
   * - WINDOWS (2)
     - 128
     - channel * 2 + window
     - bits 13:0 start in ticks, bit 31 valid
   * - SHOTS (3)
     - 64
     - channel
     - bits 2:0, the channel's shift for MANUAL and the AUTO seed

Histogram
---------

Each buffer holds 64 x 1,024 counts of 16 bits. Four updates per cycle are sustained for
uniformly random bins, for every event on one bin, and for one bin in every channel when the
lanes carry the channels in any order that does not put four different addresses of one bank in
every cycle. A bank serves one address per cycle, so a pattern that feeds one bank four new
addresses in every cycle fills its queue and drops.

- Same-cycle events on one buffer, channel and bin are combined into one increment.
- An update that finds its bank queue full is dropped and counted as dropped for its frame, and
  ``IrqQueueDrop`` is raised. This cannot happen at the rated load.
- A count never exceeds 0xFFFF. The amount that did not fit is added to the frame's saturation
  counter, the channel is flagged saturated for that frame, and ``IrqSaturation`` is raised.
- Updates for a buffer and its close are handled in order, so the buffer starts processing only
  after every update of its frame has landed.

A buffer is FREE, ACCUMULATING, DRAINING or PROCESSING. It becomes PROCESSING once its frame has
closed, every update of the frame has landed, and the other buffer's readout has finished. The
readout reads the buffer channel by channel, bins ascending, four bins per cycle, and writes
zero behind it, so a buffer is clear when it becomes FREE again. It becomes FREE when its frame
is complete (see Frame completion).

ECC on the histogram SRAM
~~~~~~~~~~~~~~~~~~~~~~~~~

Every histogram count is stored under a single-error-correcting, double-error-detecting code.
A single-bit error in a stored row is corrected and counted, and a double-bit error is detected,
counted and flags the channel whose counts it hit. There is no enable. Without errors the
corrected data equals the stored data, so version 1.4 settings give version 1.4 trailers apart
from bit 56, memory images, and points apart from those of the centroid method (see
Interpolation), bit for bit.

Rows. Each buffer has 16 banks of 4,096 counts, and bank address ``a = {channel, bin[9:4]}``
holds the bin of the channel whose bank is ``bank_of(channel, bin)`` (the bank hash of
``lrp_pkg``). A bank row is four bank addresses that differ only in their two low bits: row
``r = a >> 2`` (10 bits, ``{channel, bin[9:6]}``) holds lanes 0 to 3, lane ``k = a[1:0]``, so a
row holds bins b, b + 16, b + 32 and b + 48 of a block of 64 bins of one channel. The row's 64
data bits are ``d[16k + 15 : 16k] = count of lane k``.

Code. The row's address is the 11-bit value ``A = {buffer, r}`` (bit 10 the buffer). Each row is
stored as 72 bits: bits 63:0 the data ``d`` and bits 71:64 the check byte ``c``. With ``H_d[i]``
the 8-bit column of data bit i and ``H_a[k]`` the column of address bit k,

``c = XOR of H_d[i] over the set bits i of d, XOR of H_a[k] over the set bits k of A``.

The columns are fixed (and generated into ``lrp_pkg`` as ``EccDataColumns`` and
``EccAddrColumns``):

- stored check bit j (stored bit 64 + j) has the column ``1 << j``;
- listing the 8-bit values of weight 3 in ascending order (0x07, 0x0B, 0x0D, 0x0E, 0x13, ...,
  0xE0) gives the columns of data bits 0 to 55;
- listing the 8-bit values of weight 5 in ascending order (0x1F, 0x2F, 0x37, 0x3B, ...), the
  first 8 are the columns of data bits 56 to 63 and the next 11 the columns of address bits 0
  to 10.

The zero code word of a row is zero data with ``c`` the XOR of the address columns of A. It
depends on the row and the buffer, and it is all zeros for 32 of the 2,048 values of A, row 0 of
buffer 0 among them.

Decoding a row read at the intended address A gives the syndrome
``s = c_read XOR check(d_read, A)``:

- ``s = 0``: clean, the data is used as read;
- ``s`` equals the column of data bit i: corrected, bit i of the data is inverted (a CE);
- ``s`` equals ``1 << j``: corrected, the check bit was wrong and the data is used as read (a CE);
- any other ``s``, which is any nonzero even syndrome and any odd syndrome that is the column of
  no stored bit (the address columns among them): uncorrectable (a UE), and the data is used as
  read.

So every single flip of the 72 stored bits is corrected, every double flip is a UE, and a read
whose address differs from the intended one in one or two bits of A (the buffer bit included)
returns a UE. Eight check bits cannot distinguish every wrong-row read, and nothing more than
this is claimed for address faults. Three or more flipped bits may be miscorrected.

Accumulation. Every histogram update is a read-modify-write of the whole row: the row is read,
decoded and corrected, the lane's increment is added with saturation at 0xFFFF as before, and
the row is written back as a new code word. An update therefore also rewrites (scrubs) a
corrected row. A bank still takes one update per cycle for every pattern: every event on one
bin, and all four events of each cycle on one bin that moves cycle by cycle over the four lanes
of one row, are sustained at four events per cycle with no drop. Four different bins of one bank
in one cycle are four updates for one bank, as before, and are not a sustained pattern.

Readout and clear. The readout reads each row once, at its first lane, corrects it, and writes
the row's zero code word in the same cycle. The other three lanes are held until their turn in
the readout order. The readout still delivers four bins per cycle. The init sweep after reset
writes the zero code word to every row of both buffers, 1,024 cycles.

Which reads count. A row read counts as a CE or a UE when its data is used, that is the data of
an update's read that is not replaced by the row of an earlier update still in flight, and every
readout read. A CE or UE counts for the frame of the row's buffer: the accumulating frame for an
update's read, the processed frame for a readout read.

- A single flip is corrected at the next used read of its row and counts one CE, because that
  access rewrites the row (an update) or clears it (the readout). The counts, points and dumps
  are as without the flip.
- A flip that lands in a row between the read and the write of an update in flight is overwritten
  by that write and is never seen or counted.
- A flip stored in a FREE buffer after its clear is corrected and counted at the first access of
  that row by the next frame on the buffer, an update or the readout.
- A UE's data is used as read: the update adds to it and writes the row back as a valid code
  word, and the readout delivers it. The row's channel is flagged for the frame of the row's
  buffer. A count that the update takes past 0xFFFF saturates and is counted as saturation, as
  for any other count.

An update whose event is on the lanes in cycle t reads its row after t and writes it back no
later than t + 30, and the readout of a buffer reads no row before the buffer's move to
PROCESSING. Inside these spans the cycle of a row access is not specified, so a fault planted
there may or may not be seen by that access.

Flagged channels. A channel flagged by a UE in a frame reports no echoes for that frame: it has
no point records, its point-table slots are empty, and its echoes are not counted in the
trailer's point count. With SPATIAL, a filtered channel is flagged when it or a present neighbour
whose weight is nonzero is flagged, as for the saturated flag (see Spatial filter), so every
channel whose values depend on a UE count reports no echoes. A flagged channel leaves its zoom
tracks and, in an AUTO frame, its AUTO entry as they were: it stages no track update and no AUTO
result (see Zoom tracks and AUTO state). The histogram dump of the frame holds the counts as read
and is not changed by the flag.

Reporting.

- Per frame: the CE and UE counts of the frame and the 64-bit mask of its flagged channels, by
  their own UEs (not spread by SPATIAL), are latched into the LF set (``LF_ECC``,
  ``LF_UE_MASK_LO`` and ``LF_UE_MASK_HI``) when the frame completes. A frame that the histogram
  stream wrote also sets ``LD_UE_MASK_LO`` and ``LD_UE_MASK_HI``. Trailer bit 56 is set when the
  frame had a UE.
- Across frames: ``ECC_CE_COUNT`` and ``ECC_UE_COUNT`` count every CE and UE and saturate;
  ``ECC_STATUS.CE`` and ``ECC_STATUS.UE`` are sticky (W1C) and raise ``IrqEccCe`` and
  ``IrqEccUe``.
- The first UE after ``ECC_STATUS.UE`` was last clear (or after reset) is captured into
  ``ECC_UE_CAPTURE``: its buffer, bank, row and syndrome. The capture holds until the status bit
  is cleared. When several UEs are detected in one cycle the one of the lowest bank wins, and
  among the two buffers of one bank buffer 0.

Injection. For a self-test of the mechanism, ``ECC_INJECT`` arms a one-shot flip of one or two
of a row's 72 stored bits (stored bit index, data bits 0 to 63, check bit j at 64 + j). It
fires on the next write to bank BANK and row ROW, or to any row of bank BANK with ANY_ROW set,
in either buffer, by an update's write-back or the readout's clear. The init sweep's writes
never take it, so an injection armed while the sweep runs waits for a later write. It fires only
on a write whose row has no younger update of that buffer in
flight, because such an update would overwrite the flip with its own write before any read
could see it, and otherwise stays armed for a later write. When it fires, the stored word of
that one write has bit BIT_A inverted, and bit BIT_B too when DOUBLE is set. An index of 72 or
more inverts nothing, and DOUBLE with BIT_B equal to BIT_A inverts one bit. The write's other
effects are unchanged. Firing clears ARMED and sets ``ECC_STATUS.INJECT_FIRED``. With two
matching writes in one cycle that may both take the flip, the one to buffer 0 takes it. Nothing is flipped while ARMED
is clear, and reset clears ARMED.

Scope. Only the histogram banks are protected. The eye-safety ring, the spatial filter's ring and
the DMA buffers have no ECC.

Processing
----------

Processing sees each channel of a buffer as 1,024 bins ``h[i]``. A coarse channel has one
segment, bins 0 to 1,023. A windowed channel (a zoom frame's channel with at least one valid
window) has two segments, bins 0 to 511 for window 0 and 512 to 1,023 for window 1. Values
below carry the stated fraction bits, and every rounding is written out. ``>>`` on a signed
value is an arithmetic shift. Division ``/`` is exact rational division, and ``floor`` and
``round`` say how its result is made an integer. ``round`` is half away from zero.

Frames are processed one at a time, in frame order. A frame's last point comes within 20,000
cycles of its last slot, fired or refused, when the frame and every earlier frame back to the
nearest one that closed after the previous frame's trailer, or back to the first frame after
reset, meet two conditions:

- ``spad_off + tdc_bound`` is below 833 cycles;
- the frame's first slot comes at least the shortest interval of its own profile (PERIOD_CYC
  less the dither amplitude) after the previous frame's last slot, as it always does between
  frames of one profile.

Otherwise a readout can wait for the previous one long enough that the bound does not hold, and
the wait passes on to the frames behind it. A one-slot profile B after a short-period profile A in
INTERLEAVE is an example, and it can delay the next frame of A as well, although that frame
meets the second condition itself.

Pile-up correction
~~~~~~~~~~~~~~~~~~

A value ``c[i]`` is a count with 8 fraction bits (UQ18.8, 26 bits). Without correction, and for
every windowed channel in a profile with FINE_PILEUP clear, ``c[i] = h[i] << 8``.

A coarse channel in a profile with pile-up enabled is corrected with the dead-time form. With S
the channel's fired shots ``S_c`` (the frame's fired shots with ADAPT OFF, see Adaptive shot
counts) and a dead time of tau bins, ``W``, ``D``, ``D'`` and ``E`` are counts with 8 fraction
bits:

- ``W[i]`` is the sum of ``h[j]`` for j from max(0, i - tau) to i - 1, or from 0 to i - 1 when tau
  is 0 (the classic first-photon form), shifted left by 8;
- ``D = (S << 8) - W[i]`` (signed), ``D' = max(D, 256)``, ``E = D' - (h[i] << 8)``;
- if ``E < 256`` then ``E = 256`` and the channel is flagged pile-up clamped;
- ``c[i] = min(2^26 - 1, (S * (L(D') - L(E)) * 45426 + 2^27) >> 28)``.

``L(x)`` is a fixed-point log2 in UQ5.20 (25 bits) for x from 1 to 2^24 - 1. With e the index of
the leading one of x, ``f = floor(x * 2^(15 - e)) mod 2^15`` (the 15 bits below the leading
one), ``k = f >> 6`` and ``r = f mod 64``:

``L(x) = e * 2^20 + T[k] + (((T[k+1] - T[k]) * r) >> 6)``, with
``T[k] = round(2^20 * log2(1 + k/512))`` for k from 0 to 512.

45,426 is ``round(2^16 * ln 2)``. Note that ``L(x << 8) = L(x) + 8 * 2^20`` exactly, because the
15 bits below the leading one do not change. Where ``W[i]`` has no fraction, which is every bin
of a coarse channel and every bin at or beyond ``tau_f`` of a fine-window segment, ``c[i]`` is
therefore the same as with ``W``, ``D'`` and ``E`` taken as whole counts.

Fine-window pile-up correction
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A windowed channel in a profile with FINE_PILEUP set is corrected segment by segment with the
same form, with ``tau = tau_f`` (FINE_DEAD_TIME, 1 to 127 fine bins) and S the channel's fired
shots ``S_c``. Here i is the bin's index within its segment (0 to 511) and w the segment's window. The
PILEUP ENABLE bit and DEAD_TIME do not apply to windowed channels, and the first-photon form is
not offered for them.

- ``s_w = min(tau_f << zoom_shift, start_w)`` ticks, as for the pre-window count.
- ``Q_w = ceil((P_w << 16) / s_w)`` (at most 32 bits) when ``s_w > 0``, else 0.
- ``R_w[i] = (Q_w * min((tau_f - i) << zoom_shift, s_w)) >> 8`` for ``i < tau_f``, else 0.
  This is the pre-window share with 8 fraction bits. Because of the ceiling, and because
  ``s_w`` is below 1,024, ``R_w[0]`` is ``P_w << 8`` plus 0 to 3, so it exceeds ``P_w`` by at
  most 3/256 of a count.
- ``W[i] = R_w[i] + (H << 8)``, where H is the sum of ``h[j]`` of the same segment for j from
  ``max(0, i - tau_f)`` to i - 1.
- ``D``, ``D'``, ``E``, the clamp flag and ``c[i]`` then follow the rules above.

The pre-window detections are taken as spread evenly over the span. The segment of a window that
is not valid holds zeros and comes out as zeros. The pass adds no cycle to a channel. Only the
first windowed channel of a frame can hold the readout, for at most 38 cycles, because its counts
are read once its buffer is processed. The frame length check is therefore the same with
FINE_PILEUP set.

Ambient
~~~~~~~

Each channel gets one ambient level ``a`` in counts per bin with 16 fraction bits (UQ18.16, 34
bits), known after the channel's last bin. The extra fraction bits keep the threshold close to
the exact one for ambient levels down to 0.001 counts per bin.

- Coarse channel: ``a = floor((sum(c[i] for i in the ambient window) << 8) / ambient_length)``.
  The window is bins ``ambient_start`` to ``ambient_start + ambient_length - 1``.
- Windowed channel: the out-of-window span U is the number of ticks of ``[gate_start,
  gate_end)`` that lie in no valid window of the channel. When ``U >= 256`` and FINE_PILEUP
  is clear,
  ``a = floor((N << (16 + zoom_shift)) / U)`` with N the channel's out-of-window count, capped
  at ``2^34 - 1``.
- Windowed channel with ``U >= 256`` in a profile with FINE_PILEUP set: the out-of-window rate
  is corrected for dead time, with ``Delta = tau_f << zoom_shift`` ticks and S the channel's
  fired shots ``S_c``.
  ``a = floor(((N * S) << (16 + zoom_shift)) / max(1, S * U - N * Delta))``, with the
  difference signed, capped at ``2^34 - 1``. With ``S = 0`` this gives 0.
- Windowed channel with ``U < 256``: the bins of each valid window form eight blocks of 64 bins.
  ``a = min over those blocks of (sum of c[i] in the block) << 2``.

Spatial filter
~~~~~~~~~~~~~~

A profile with SPATIAL set replaces each filtered channel's corrected values by a weighted sum
of its own and its neighbours' corrected values, bin by bin, and gives the channel a matching
ambient level and variance level. A profile with SPATIAL clear leaves every value and ambient
level as above, and every channel's variance level is ``a_v = a``.

The 64 channels form a grid of COLS columns and 64 / COLS rows. Channel c lies in row
``c >> log2(COLS)`` and column ``c mod COLS``. COLS is 1, 2, 4 or 8 (the MODE field, whose 0
means 8), is committed with the mode and is held in the frame's snapshot. The eight neighbours
of c are the channels one row and/or one column away. The four edge neighbours share its row or
its column, and the four corner neighbours share neither. With COLS = 1 the only neighbours that
lie in the grid are c - 1 and c + 1.

- A channel is filtered when the frame's profile sets SPATIAL, the channel is enabled in the
  mask, and it is coarse-binned. Every other channel passes with its values, ambient level and
  flags unchanged and ``a_v = a``, and is never a neighbour.
- A neighbour is present when it lies in the grid, is enabled in the mask and is coarse-binned.
  Presence is fixed for the channel and frame.
- The weights ``w_c``, ``w_e`` and ``w_k`` are W_CENTRE, W_EDGE and W_CORNER in UQ4.4. A present
  edge neighbour has weight ``w_e`` and a present corner neighbour ``w_k``. The channel-level
  centre weight is ``W_c = w_c + w_e * (4 - present edges) + w_k * (4 - present corners)``.
- The gate level is ``G = (g * s) >> 12`` with 8 fraction bits, where g is GATE (UQ4.4) and
  ``s = floor(sqrt(max(a, 2^16) << 16))`` is the square root of the channel's own ambient level
  a, at least 1, with 16 fraction bits.
- When g is nonzero, a present neighbour n is gated at bin i when ``x_n[i] > 2 x[i] + G``, with x
  the channel's own corrected values, compared at full width. A gated neighbour counts as absent
  at that bin only. When g is 0 no neighbour is gated.

Per bin, with ``e[i]`` and ``k[i]`` the numbers of ungated present edge and corner neighbours,
``E[i]`` and ``K[i]`` the sums of their corrected values, and
``w[i] = w_c + w_e * (4 - e[i]) + w_k * (4 - k[i])``:

``y[i] = w[i] * x[i] + w_e * E[i] + w_k * K[i]`` (12 fraction bits)

``x'[i] = min(2^26 - 1, (y[i] + 8) >> 4)``

The clamp sets the channel's saturated flag. Absent and gated neighbours give their weight to
the centre, so a flat field keeps its level at edges and corners, and identity weights (1, 0, 0)
give ``x' = x``.

The filtered channel's ambient and variance levels use the channel-level weights, over the
channel itself with ``W_c`` and its present neighbours with their weights:

- ``a' = min(2^34 - 1, (W_c * a + sum(w_n * a_n)) >> 4)``;
- ``a_v = min(2^34 - 1, (W_c^2 * a + sum(w_n^2 * a_n)) >> 8)``;

where ``a`` and ``a_n`` are the ambient levels from Ambient. The filtered channel's saturated and
pile-up clamped flags are its own ORed with those of every present neighbour whose weight is
nonzero, and its saturated flag also with the clamp above.

The filter delays the channels of a SPATIAL frame by ``(COLS + 1) * 256`` cycles plus at most
16 cycles of its own, because a channel's last neighbour is read COLS + 1 channels later. The
filter holds one frame at a time. The channels of a frame without SPATIAL pass without delay,
but a frame's first channel waits until the previous frame has left the filter. After a commit
that clears SPATIAL, or after a SPATIAL frame in INTERLEAVE, the next frame's readout can
therefore wait up to ``(COLS + 1) * 256 + 16`` cycles, and one boundary can be held for as long.
The latency bound of Processing still holds for that frame.

Matched filter
~~~~~~~~~~~~~~

The frame's kernel has taps ``k[0..L-1]`` (signed 8-bit), length L and centre C. Within each
segment, with zero history at the segment's first bin:

``y[i] = sum(k[j] * c[i - j] for j in 0..L-1 with i - j in the segment)``

y is signed with 8 fraction bits, saturated to 40 bits (SQ31.8). This equals ``lfilter(k, 1,
c)`` per segment.

Threshold
~~~~~~~~~

Per channel, with ``sum_k`` the sum of taps, ``sum_k2`` the sum of squared taps, and a the
ambient level after the spatial filter:

- ``B = a * sum_k`` (signed, 16 fraction bits);
- ``V = a_v * sum_k2`` (16 fraction bits), with the variance level ``a_v`` of Spatial filter;
- ``sigma = floor(sqrt(V << 16))``, which is sqrt(V) with 16 fraction bits (UQ19.16);
- ``T = B + ((k * sigma) >> 4)`` with 16 fraction bits, where k is the profile's threshold factor
  in UQ4.4.

A filtered value passes when ``(y << 8) > T``, compared at full width. The background that an
echo carries onward (for outside neighbours, centroid weights and intensity) is ``Bc = B >> 8``,
with 8 fraction bits like y, saturated to a signed 40-bit value. The saturation only matters for
ambient levels far above any count a bin can hold.

Peak search
~~~~~~~~~~~

With the profile's NMS radius r (1 to 4), bin i of a segment is a candidate when it is neither
the segment's first nor its last bin and, over the bins of the same segment:

- ``y[i] > y[j]`` for every j from i - r to i - 1;
- ``y[i] >= y[j]`` for every j from i + 1 to i + r.

On a plateau the leftmost bin is the candidate. Two echoes with one bin between them are both
candidates only with r = 1.

Candidates rank by y descending, and equal y by lower bin first. The channel's echoes are the
top four ranked candidates that pass T, strongest first. The echo index (0 to 3) is this rank.
Each echo keeps its neighbourhood ``y[i-2] .. y[i+2]``. A neighbour outside the segment reads as
``Bc`` in the neighbourhood.

Interpolation
~~~~~~~~~~~~~

The sub-bin offset ``delta`` is in 1/64 bin. It lies within -32 to 32 for the parabolic method
and within -64 to 64 for the centroid method.

- Parabolic: ``delta = round(32 * (y[i+1] - y[i-1]) / (2 y[i] - y[i-1] - y[i+1]))``. The
  divisor is positive at a candidate.
- Centroid: with ``w[j] = max(y[i+j] - Bc, 0)`` for j from -2 to 2, the rise ``r = y[i] -
  y[i-1]`` (positive at a candidate), the fall ``f = y[i] - y[i+1]`` (not negative) and the outer
  weights capped at the peak weight, ``v[j] = min(w[j], w[0])`` for j = -2 and 2, the weights are

  - ``u[-2] = v[-2] * f / (r + f)`` and ``u[2] = v[2] * r / (r + f)``;
  - ``u[j] = w[j]`` for j from -1 to 1;

  and ``delta = round(64 * sum(j * u[j]) / sum(u[j]))``.

The outer weights are shared between the two sides by the drops, so the centroid stays
continuous where two bins tie for the peak. At a tie f is 0, so bin i gives the window ``y[i-1]
.. y[i+2]`` with ``u[2] = v[2]``, and bin i + 1, whose rise tends to 0, gives the same window. A
tie broken the other way by rounding then moves the result by a small amount only. The rule is
the same for every channel, whatever its shift ``s_c`` (see Adaptive shot counts).

The block evaluates these weights on reduced operands and divides once:

- r and f are shifted right by the fewest bits that bring both below 2^15, giving r' and f';
- every weight, with ``v[j]`` for the outer two, is shifted right by the fewest bits that bring
  ``w[0]`` below 2^16, giving ``w'[j]``;
- with ``d = r' + f'``, ``U[-2] = f' w'[-2]``, ``U[2] = r' w'[2]`` and ``U[j] = d w'[j]`` for j
  from -1 to 1, ``delta = round(64 * sum(j * U[j]) / sum(U[j]))``.

The divisor is positive because d and ``w'[0]`` are. The rise is positive, and each reduction
keeps the leading one of the larger drop and of ``w[0]``, which is positive because ``y[i] << 8 >
T >= B`` when k and sigma are not negative.

Distance, intensity and confidence
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Distance is in 1/64 tick (one fine bin), 20 bits. With p = i - C, the bin index less the
kernel centre, and the channel's zero offset ``o``:

- coarse: ``distance = (((p * 64) + delta + 32) << bin_shift) + o``;
- windowed, echo in window w: ``distance = start_w * 64 + (((p - 512 w) * 64 + delta + 32) <<
  zoom_shift) + o``.

The result is clamped to 0 to 2^20 - 1. For a channel that the ingress aligned (see Gating and
binning), the coarse formula adds ``o - (o_t << 6)`` in place of o, because the bins already
carry ``o_t``.

- intensity before scaling: ``I = min(65535, max(0, y[i] - Bc) >> 8)`` counts.
- intensity: I for a channel with ``s_c = 0``, otherwise
  ``min(65535, floor(I * count[0] / count[s_c]))``, and 0 when ``count[s_c]`` is 0. Only the
  scaled value leaves the block. The unscaled I is what the AUTO rule judges.
- confidence: ``min(255, floor(((y[i] - Bc) << 11) / sigma))`` in 1/8 sigma, 255 when sigma is
  0.

Intensity and confidence use the carried ``Bc``.

Zoom tracks
-----------

Each channel has two tracks, each with a valid bit, a centre in ticks and a miss count. Tracks
reset to invalid. A frame's updates are staged and applied at the boundary of the frame two
later, the next boundary on the same buffer, before that frame's window table is taken, so frame
k's windows reflect exactly the frames up to k - 2 whatever the frame length, the dither or the
bus latency. Unlike the AUTO results, track updates do not depend on the configuration ID. A
reset discards the staged updates with the tracks.
Version 1.2 applied them when the frame completed, so a frame that completed before
the next boundary (a long frame, for example shots = 2 at period_cyc = 18,000) reached that
next frame's windows one frame early. This is the one change of results against version 1.2
settings.

A track lives in raw tick time, the time base on which the ingress places windows. An echo's
track position is ``clamp(floor(r / 64), 0, 16,383)``, where r is its distance as computed under
Distance, intensity and confidence but without the zero offset ``o`` and before the clamp. For
an aligned channel the position is ``clamp(floor(r / 64) - o_t, 0, 16,383)``, so tracks stay in
raw ticks. The zero offset calibrates the reported distance only and never moves a window.

- A channel flagged by an uncorrectable error in the frame (see ECC on the histogram SRAM)
  stages no update, so its tracks stay as they are. The rules below apply to every other channel.
- A channel processed with coarse binning that has at least one echo replaces its tracks. Track
  w takes echo w (w = 0, 1) with centre at its track position and miss count 0. A track with no
  echo becomes invalid. A channel with no echo keeps its tracks.
- A windowed channel updates each track w whose window was valid in the frame, AUTO or MANUAL
  alike. If an echo lies in window w, track w becomes valid with its centre on the strongest
  such echo's track position and a miss count of 0. Otherwise, if track w is valid, its miss
  count increments, and the track becomes invalid when the count exceeds the profile's miss
  limit.
- Only echoes 0 and 1 of a coarse channel are used. A frame's staged results are applied to the
  tracks as they stand at the boundary that applies them.

For an AUTO zoom frame, valid track w gives valid window w with start
``clamp(centre - (256 << zoom_shift), 0, max(0, range_end - (512 << zoom_shift)))``. A channel
whose tracks are both invalid has no window and falls back to coarse binning.

Point records
-------------

Points of a frame leave in channel order, and within a channel in echo order. The trailer
follows the frame's last point, with ``tlast`` set. Frames leave in the order they started.

.. list-table:: Point record
   :header-rows: 1

   * - bits
     - field
   * - 19:0
     - distance, 1/64 tick
   * - 35:20
     - intensity
   * - 43:36
     - confidence
   * - 49:44
     - channel
   * - 51:50
     - echo index
   * - 59:52
     - configuration ID of the frame
   * - 60
     - channel saturated in this frame
   * - 61
     - channel pile-up clamped in this frame
   * - 62
     - channel windowed
   * - 63
     - 0

.. list-table:: Trailer record
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - frame number, counting frames started since reset from 0
   * - 39:32
     - configuration ID of the frame
   * - 48:40
     - point count, 0 to 256
   * - 49
     - histogram drops in the frame
   * - 50
     - saturation in the frame
   * - 51
     - ingress errors in the frame (missed markers)
   * - 52
     - frame ran profile B
   * - 53
     - dump frame
   * - 54
     - a DMA error hit this frame
   * - 55
     - the frame's packed dump was cut by its pattern (see Packed dumps)
   * - 56
     - an uncorrectable error hit the frame's histogram (see ECC on the histogram SRAM)
   * - 62:57
     - 0
   * - 63
     - 1

DMA
---

Two streams share the AXI4 write master. The histogram stream writes each dump frame whose
boundary found HIST_ENABLE set. In the RAW format it writes the frame's bins, 65,536 elements of
2 bytes in readout order (channel-major, bins ascending). In the PACKED format it writes the
bins as a lossless bit string of 2-byte elements (see Packed dumps). The point
stream writes, for every frame, 256 elements of 8 bytes, slot ``channel * 4 + echo``, holding
the point record, or all ones for an empty slot. A stream is active only while its enable bit in
``DMA_CTRL`` is set at the frame's boundary.

Stream tables
~~~~~~~~~~~~~

A stream table has ``NUM_DIMS`` (1 to 4) dimensions, each with offset, stride (signed) and size,
and ``NUM_MODS`` (0 to 4) static modifiers, each with a target dimension, a parameter (offset,
stride or size), add or subtract, a displacement and a count. Dimension 0 is innermost. The
element address of index vector ``(i0, .., i3)`` is

``address = BASE + esize * sum over d of (offset_d + i_d * stride_d)``

with esize 2 for the histogram stream and 8 for the point stream, computed modulo 2^32.

A pass walks the index vector in order, dimension 0 fastest, and each frame of the stream is one
pass. A point-stream pass starts when the frame's first element reaches the DMA. A
histogram-stream pass starts when the DMA takes the frame's first readout word (see Packed
dumps). The base address is sampled at the pass start. A size of 0 and a modifier count of 0
both mean 65,536. Unused dimensions act as offset 0, stride 0 and size 1. Before any load a
stream writes each frame contiguously from its base, as one dimension of stride 1. A modifier is applied each time its target dimension completes a pass of its own: when its
index wraps to 0, and for the outermost dimension exactly once when the stream finishes a frame. After
``count`` applications the parameter returns to its loaded value and the modifier's count starts
again. Modifier state is kept across passes. Example: dimension 0 {offset 0, stride 1, size
1,024}, dimension 1 {offset 0, stride 1,024, size 64} and a modifier {dimension 1, offset, add,
65,536, count 4} write frames to four slots in rotation.

When a pass's pattern is shorter than its frame, the frame's extra elements are discarded. When
it is longer, the pass ends with the frame and the remaining addresses are skipped. Either way
the next frame starts a new pass with the modifiers advanced once.

Beats and bursts
~~~~~~~~~~~~~~~~

A beat carries a run of elements that follow one another in address-generation order, each at
the next element address and all within one 16-byte line, with ``wstrb`` marking their bytes.
Rows of a unit-stride dimension 0 that meet in memory therefore share the line where one ends
and the next begins. With any other stride a beat carries one element, unless consecutive
elements happen to be adjacent. Beats to consecutive lines form INCR bursts of up to 16 beats
that never cross a 4 KB boundary. A burst's address is issued only when all of its data is
buffered, and at most eight bursts are outstanding. The order between the two streams' bursts is
free, and within a stream bursts are issued in address-generation order.

The histogram stream must keep up with the readout, which delivers four elements per cycle.
The address generator forms one iteration per cycle, and with stride 1 an iteration covers the
part of one row of dimension 0 that lies in one line. A histogram load is therefore refused
when its rows could need more than one iteration per four elements. A point-stream load is
checked only for its counts and its modifier targets, and unlike a histogram load it may modify
dimension 0. The checks run in the order of the table, and the first that fails gives the
reason.

.. list-table:: Load refusal reasons
   :header-rows: 1
   :widths: 6 16 58 20

   * - code
     - name
     - refused when
     - streams
   * - 0
     - NONE
     - accepted
     - both
   * - 3
     - DIMS
     - NUM_DIMS is not 1 to 4
     - both
   * - 1
     - INNER_STRIDE
     - dimension 0 does not have stride 1
     - histogram
   * - 2
     - INNER_SIZE
     - the size of dimension 0 is below 8, where a size of 0 means 65,536
     - histogram
   * - 4
     - MOD_TARGET
     - NUM_MODS is above 4, or one of the first NUM_MODS modifiers targets a dimension at or
       above NUM_DIMS, or, on the histogram stream, dimension 0
     - both
   * - 5
     - PACKED_ALIGN
     - FORMAT is PACKED and one of these is not a multiple of 8 (bits 2:0 not zero): the size
       of dimension 0, where 0 means 65,536, the offset of one of the first NUM_DIMS dimensions,
       the stride of one of dimensions 1 to NUM_DIMS - 1, or the displacement of one of the
       first NUM_MODS modifiers whose PARAM is offset or stride. Size displacements are not
       checked, and a RAW load is never refused for alignment
     - histogram

A dump that passes the check needs at most one beat per cycle. Where rows do not meet in
consecutive lines, every row of n elements ends a burst, and eight outstanding bursts then keep
pace with the readout only while write responses return within about 2n cycles. That depends
on the memory, so the load check does not judge it.

Loading
~~~~~~~

Firmware fills a stream's staging entries through ``DESC_SEL`` and the descriptor registers,
then writes the stream to ``DMA_LOAD``. The descriptors move into the stream's inactive table,
one dimension and one modifier per cycle. The inactive table becomes active in one cycle at the
first pass start after the load was accepted, so a pass never runs on a mix of old and new
descriptors. A load whose result arrives in the cycle of a pass start is used by that pass. A
load takes its stream's staging entries as they stand when the DMA_LOAD write completes. A
DMA_LOAD write that completes in W cancels the stream's pending table (an accepted load that has
not yet become active) from W + 1, whether the new load is then accepted or refused, and a pass
that starts from W + 1 until the new result runs the active table. A refused load leaves the active table unchanged and sets the reason in
``DMA_STATUS`` with ``IrqDmaRefused``. A write to ``DMA_LOAD`` while a load is moving gets
``pslverr``. An accepted write clears that stream's LOADED bit and reason, and sets LOAD_BUSY
until the result arrives, which sets them again.

Errors
~~~~~~

A SLVERR or DECERR response accepted in cycle E aborts the rest of that stream's current pass.
Bursts already issued or queued for the address channel in E complete, and at most one of them
raises AWVALID after E, as the next address. The pass's remaining data is consumed and discarded
without stalling processing, and the address state advances exactly as for a complete pass, so
the next pass lands in its slot.
The first such burst's address is captured in ``DMA_ERR_ADDR`` while ``DMA_STATUS.ERROR`` is
clear, ``DMA_STATUS.ERROR`` is set, and ``IrqDmaError`` is raised. The frame's trailer carries the
DMA error flag.

Address generation efficiency
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Following the address generation efficiency metric of the streaming engine thesis (Section
6.1.1), each stream counts iterations that produce an address (``AGE_LOWER``) and iterations
spent only on rolling over dimensions or applying modifiers (``AGE_HIGHER``). An iteration
covers one element, or with a unit-stride dimension 0 the part of one row that lies in one
line. Iterations that continue one another share a beat, so ``AGE_LOWER`` can exceed the number
of beats. The block produces an address on every iteration, rollovers and modifier
applications included, so ``AGE_HIGHER`` stays zero and the efficiency is exactly 1.0.

Packed dumps
~~~~~~~~~~~~

Most bins of a dump frame hold ambient counts of a few bits, so a raw dump spends most of its
128 KB on leading zeros. In the PACKED format the histogram stream writes each dump frame as a
bit string from which firmware recovers every bin exactly. A packed frame is 197 to 8,389
beats, against the 8,192 beats of a raw frame. RAW is the reset format, and a RAW frame is
written exactly as in version 1.3.

The stream fills each 128-bit beat from bit 0 upward, and every field is written least
significant bit first. Element k of a packed frame is stream bits 16k + 15 to 16k, so beat b
holds elements 8b to 8b + 7 with element 8b in bits 15:0. A packed frame in a contiguous slot is
therefore the bit string read upward from the slot's first byte, in the byte order of raw bins.

A packed frame is four header beats, 64 channel blocks in channel order and one trailer beat.
Every channel has a block, enabled or not, so the layout never depends on the configuration.
The header and trailer fields come from the frame's snapshot and shot counts, and every bit not
named is zero.

.. list-table:: Packed header beat 0
   :header-rows: 1
   :widths: 14 86

   * - bits
     - field
   * - 7:0
     - format version, 1
   * - 15:8
     - configuration ID of the frame
   * - 47:16
     - frame number
   * - 48
     - frame ran profile B
   * - 49
     - binning, 1 for zoom
   * - 51:50
     - ADAPT of the profile
   * - 52
     - SPATIAL
   * - 53
     - pile-up ENABLE
   * - 54
     - FINE_PILEUP
   * - 58:56
     - BIN_SHIFT
   * - 61:60
     - ZOOM_SHIFT
   * - 79:64
     - channel count, 64
   * - 95:80
     - bins per channel, 1,024
   * - 111:96
     - shots per frame of the profile

Header beat 1 holds the frame's eight shot counts, ``count[s]`` in bits 16s + 15:16s (see
Triggers and gates). Header beats 2 and 3 hold the frame's 64 shifts, ``s_c`` of channel c in
stream bits 256 + 4c + 2:256 + 4c with bit 256 + 4c + 3 zero. Read as 32-bit words, beats 2 and
3 therefore have the layout of ``ADAPT_STATE_A`` 0 to 7.

A channel's block is its 64 groups in order, where group g holds bins 16g to 16g + 15. A group
is a 5-bit width w followed by its 16 counts of w bits each, bins ascending. The width is the
bit length of the OR of the group's 16 counts, from 0 for a group of zeros, which is its width
alone, to 16 for a group with bit 15 set in some count. A saturated count (0xFFFF) is kept
exactly. The block is padded with zero bits up to the next beat, so every block starts on a
beat. A block holds 320 + 16 W_c bits, where W_c is the sum of the channel's 64 widths, so it
is ``ceil((20 + W_c) / 8)`` beats and the frame is ``5 + sum over c of ceil((20 + W_c) / 8)``
beats.

.. list-table:: Packed trailer beat
   :header-rows: 1
   :widths: 14 86

   * - bits
     - field
   * - 7:0
     - format version, 1
   * - 15:8
     - configuration ID of the frame
   * - 47:16
     - frame number
   * - 63:48
     - LENGTH, the frame's beats from header beat 0 to the trailer inclusive
   * - 127:64
     - 0

The bounds follow from the block size:

- A block of zeros is 3 beats, because its 64 widths take 320 bits, so the shortest frame is
  4 + 64 x 3 + 1 = 197 beats.
- A block whose groups all have width 16 is 131 beats, because 64 x (5 + 16 x 16) = 16,704
  bits fill 130.5 beats, so the longest frame is 4 + 64 x 131 + 1 = 8,389 beats.
- The longest frame is 8,389 x 8 = 67,112 elements (134,224 bytes), 2.4% above the 65,536
  elements of a raw frame.

A group of 16 bins arrives in four readout cycles and makes at most 261 bits, about 0.51 beats
per cycle, and a small queue absorbs the five header and trailer beats. Packing therefore never
stalls the readout while the AXI port accepts a beat per cycle. The point stream and the
latency from a frame's last slot to its last point do not depend on the format.

Format and pass start
.....................

The histogram stream's table has a FORMAT field, RAW (0) or PACKED (1). Firmware stages it in
``DESC_COUNT`` bit 8 while ``DESC_SEL`` selects the histogram stream. ``DMA_LOAD`` moves it into
the inactive table with the descriptors, and it becomes active with them at a pass start, so a
pass never runs the descriptors of one load with the format of another. The table is RAW after
reset and until a load sets PACKED. The point stream has no FORMAT: bit 8 reads 0 and ignores
writes while ``DESC_SEL`` selects it.

A frame's format is the FORMAT of the table active at its pass start. The histogram stream's pass
start is the cycle in which the DMA takes the frame's first readout word, which is in front of
the packer. The DMA takes a dump frame's first word only once every element of the previous
dump frame has left the packer for the address generator. The readout therefore waits a few
cycles when a dump frame follows closely on the tail of another. In the pass start cycle the
pending table, FORMAT included, becomes active, BASE is sampled and the packer takes the
format. A frame is therefore never part raw and part packed, and it is laid out by the table
whose format it was packed in.

Note that in version 1.3 a histogram pass started when the frame's first element reached the
address generator, a few cycles after its first readout word. A load result that arrives in
those few cycles now waits for the next pass. Frames written RAW are otherwise unchanged, and a
dump frame's first word waits only behind a packed or raw frame still in the packer.

Placement
.........

A packed frame's elements fill the pattern of its pass as raw bins do, element k at the pass's
k-th element address. The load check (reason 5, PACKED_ALIGN) makes the size of dimension 0,
every offset, every outer stride and every offset or stride displacement a multiple of 8
elements, and ``DMA_HIST_BASE`` bits 3:0 are always zero. Elements 8b to 8b + 7 therefore lie at
consecutive addresses in one 16-byte line, and packed beat b is one iteration of the address
generator and one AXI beat with ``wstrb`` all ones. A packed pass without an error counts one
``AGE_LOWER_HIST`` iteration per beat, and ``AGE_HIGHER_HIST`` stays zero.

A pattern longer than the frame ends the pass with the trailer beat, and its remaining addresses
are skipped. A pattern with fewer elements than the frame cuts it: the beats past the pattern's
end, the trailer included, are consumed and discarded without stalling the readout. Either way
the next pass starts with the modifiers advanced once. A cut frame is reported when it completes,
in trailer record bit 55, ``DMA_STATUS.DUMP_CUT``, interrupt DUMP_CUT and ``LD_INFO.CUT``.
Whether a frame is cut depends only on the lengths of its pattern and of its packed stream. A RAW
frame is never flagged, and a pattern shorter than a raw frame still discards the rest silently.
Firmware that gives each slot at least 67,112 elements never sees a cut. Example: dimension 0
{offset 0, stride 1, size 1,024}, dimension 1 {offset 0, stride 1,024, size 66} and a modifier
{dimension 1, offset, add, 67,584, count 4} write packed or raw frames to four slots of 67,584
elements in rotation.

Last dump
.........

When a frame that the histogram stream wrote completes, the last-dump registers (``LD_NUMBER``,
``LD_INFO``, ``LD_LENGTH`` and ``LD_SHIFTS``) latch its frame number, ID, format, cut and DMA
error flags, length and 64 shifts. The length is 8,192 for a RAW frame and the trailer's LENGTH
for a PACKED frame, also when the frame was cut or hit a DMA error, so firmware learns the slot
size that a cut frame needed. Other frames leave the set unchanged, so firmware has until the
histogram stream's next frame completes to read it. The set has no hold copy. Firmware that
must not mix two frames reads ``LD_NUMBER`` first and last and reads again when the two differ.

Errors and reset
................

A SLVERR or DECERR response in a packed pass aborts the rest of the pass as in a raw pass (see
Errors). The rest of the packed stream, trailer included, is consumed and discarded, and the
next pass lands in its slot. The frame's trailer record carries the DMA error flag, and
``LD_INFO.DMA_ERROR`` follows it. A cut frame that also hits an error reports both.

Reset clears the packer with the rest of the block. FORMAT is RAW, and the LD registers and
``LF_SHIFTS`` read zero. ``LD_INFO.VALID`` stays clear until the first frame that the histogram
stream wrote completes.

Decoding a packed frame
~~~~~~~~~~~~~~~~~~~~~~~

Firmware's decoder and the reference model's decoder follow these rules. The decoder is given
the beats of a slot from header beat 0 and the number of beats the slot holds. It makes each
check as its walk reaches the field concerned and stops at the first that fails, which names the
frame malformed:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - check
     - the frame is malformed when
   * - HEADER
     - header beat 0 has a version other than 1, a channel count other than 64, bins per
       channel other than 1,024 or a reserved bit set, or bit 256 + 4c + 3 is set for some
       channel c
   * - OVERRUN
     - a header beat, a field of the walk or the trailer beat lies past the slot's last beat
   * - WIDTH
     - a group's width is above 16, or a group of width w above 0 has no count with bit w - 1
       set
   * - PADDING
     - a padding bit at the end of a block is set
   * - TRAILER
     - the beat after the last block has a version, ID or frame number that differs from
       header beat 0, a LENGTH that differs from the walked length (its own index plus one), or
       a bit of 127:64 set

The walk starts at stream bit 512 (beat 4). For each channel in order it reads 64 groups, each a
5-bit width w and then 16 counts of w bits, and moves to the next beat after the block's
padding. The count j of group g of block c is bin 16g + j of channel c. Only a frame that passes
every check yields its 65,536 bins, its header fields, its eight shot counts and its 64 shifts.
Firmware scales channel c with ``count[0] / count[s_c]`` as for intensity. Because the packer
writes exactly this encoding, a frame that passes every check decodes to one set of bins, and
encoding those bins again gives the same beats.

The trailer check catches a walk that runs into an older dump. Past a frame shorter than the
slot, the slot still holds the tail of an earlier, longer frame, whose trailer repeats an older
frame number and its own length. A cut frame has no trailer in the slot, so its walk fails one of
the checks.

Frame completion
----------------

A frame is complete when its trailer has been accepted on the point stream and every DMA
response of the frame has arrived. The trailer itself waits for the frame's last DMA response,
so its error and cut flags are final. Then its buffer becomes FREE, its counters and its 64
shifts are latched into the LAST_FRAME registers, ``FRAMES_DONE`` increments and
``IrqFrameDone`` is raised. A frame that the histogram stream wrote also updates the last-dump
registers, and a cut packed frame sets ``DMA_STATUS.DUMP_CUT`` and raises ``IrqDumpCut`` (see
Packed dumps). Its zoom track updates and AUTO results wait for the next boundary on its buffer
(see Zoom tracks and AUTO state). Frames complete in the order they started. When the sink
takes the trailers of the two buffers' frames back to back, the two frames complete in
consecutive cycles.

Point-stream backpressure stalls processing, and processing stalls the readout. A stalled
readout delays the buffer's return to FREE, which holds the next boundary. Nothing is dropped on
the way.

APB4 register interface
-----------------------

Transfers
~~~~~~~~~

A transfer is taken in its setup phase, where address, direction, strobes and write data are
valid, and ``pready``, ``pslverr`` and ``prdata`` are driven from flops in the access phase. A
read therefore returns the register as it stood in the setup cycle. A write takes effect in the
cycle in which it completes, so a transfer set up in the next cycle sees it.

Every transfer completes with no wait state except a COMMIT write (see Commit) and a transfer
whose setup phase falls into the internal reset (see Clock and reset). Whether a transfer gets
``pslverr`` is decided in its setup cycle. ``pslverr`` is raised, with no side effect, for:

- an address with no register;
- a write to a read-only register;
- a write whose ``pstrb`` is not ``4'b1111``;
- a write to ``SAFETY_CAP`` that raises the cap, or any write to it while locked;
- a write to ``DMA_LOAD`` while a load is moving.

Reads of write-only registers return zero. Reserved bits read as zero and ignore writes.
The registers that version 1.3 adds (the ADAPT and MARKS profile words, LF_SHIFT_SHOTS and
ADAPT_STATE) answered with ``pslverr`` in version 1.2 and complete normally now, whatever ADAPT
says, and the ID register reads the new version. Calibration table 3 (SHOTS), which read as zero
and ignored writes, now holds its entries and advances ``CAL_ADDR`` like the other tables, and
``ADAPT_STATE`` shows the seeded tables after the first boundary even with ADAPT OFF. These are
the only register differences with ADAPT OFF.

The registers that version 1.4 adds (``LF_SHIFTS`` and the last-dump registers ``LD_NUMBER``,
``LD_INFO``, ``LD_LENGTH`` and ``LD_SHIFTS``) answered with ``pslverr`` in version 1.3 and
complete normally now, and ``DESC_COUNT`` bit 8, reserved in version 1.3, holds the histogram
stream's FORMAT. With FORMAT RAW these and the ID are the only register differences, and
reason 5, ``DMA_STATUS.DUMP_CUT`` and interrupt bit 10 stay zero.

The registers that version 1.5 adds (``LF_ECC``, ``LF_UE_MASK_LO`` and ``_HI``,
``LD_UE_MASK_LO`` and ``_HI`` and 0x300 to 0x310) answered with ``pslverr`` in version 1.4 and
complete normally now. Without stored errors and with no injection armed, they read zero apart
from ECC_INJECT's stored fields, interrupt bits 11 and 12 and trailer bit 56 stay zero, and
``STATUS.INIT_DONE`` comes at R + 1,024 instead of R + 4,096. These and the ID are the only
register differences. The saturation interrupt's range and the latest move to PROCESSING each
come one cycle later, because the update pipeline has one more stage (see Update cycles).

Register map
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 8 18 8 12 54

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ID
     - RO
     - 0x4C52_5015
     - 31:8 BLOCK (0x4C5250, "LRP"), 7:4 MAJOR, 3:0 MINOR. This block is version 1.5. Version 1.1
       added fine-window pile-up correction to version 1.0, version 1.2 the spatial filter,
       version 1.3 adaptive shot counts, version 1.4 packed histogram dumps, and version 1.5
       adds ECC on the histogram SRAM.
   * - 0x004
     - CTRL
     - RW
     - 0
     - 0 ENABLE
   * - 0x008
     - STATUS
     - RO
     - 0x0000_00F0
     - 0 CFG_VALID, 1 RUNNING (a frame started and not yet complete), 2 HELD, 3 INIT_DONE,
       5:4 BUFFER0_STATE, 7:6 BUFFER1_STATE (FREE 0, ACCUMULATING 1, DRAINING 2, PROCESSING 3).
       Both buffers read PROCESSING during the init sweep.
   * - 0x00C
     - ACTIVE_ID
     - RO
     - 0
     - 7:0 ID of the most recently started frame, 8 PROFILE_B, 9 BUFFER
   * - 0x010
     - COMMIT
     - WO
     - 
     - 0 COMMIT
   * - 0x014
     - COMMIT_STATUS
     - RO
     - 0
     - 3:0 REASON, 4 REFUSED, 5 PROFILE (0 A, 1 B), 15:8 COMMITTED_ID, 16 CFG_VALID
   * - 0x018
     - IRQ_STATUS
     - W1C
     - 0
     - one bit per interrupt, see below
   * - 0x01C
     - IRQ_ENABLE
     - RW
     - 0
     - same layout
   * - 0x020
     - SAFETY_CAP
     - RW
     - 0x0000_0400
     - 10:0 CAP, 31 LOCK
   * - 0x024
     - CAL_ADDR
     - RW
     - 0
     - 7:0 INDEX, 9:8 TABLE
   * - 0x028
     - CAL_DATA
     - RW
     - 
     - table entry, see Calibration tables
   * - 0x02C
     - MODE
     - RW
     - 0
     - 1:0 MODE, 5:4 COLS (0 for 8 columns, 1 for 1, 2 for 2, 3 for 4), see Spatial filter
   * - 0x030 + 4 n
     - KERNEL_META n
     - RW
     - 0x0000_0001
     - 4:0 LENGTH, 11:8 CENTRE, for kernel n from 0 to 3
   * - 0x040
     - profile A
     - RW
     - 
     - profile block, see below
   * - 0x080
     - profile B
     - RW
     - 
     - profile block
   * - 0x0C0
     - RUN_PROFILE
     - RO
     - 0
     - profile block of the most recently started frame, same layout, with the profile's own
       ZOOM bit
   * - 0x100
     - FRAMES_STARTED
     - RO
     - 0
     - frames started since reset
   * - 0x104
     - FRAMES_DONE
     - RO
     - 0
     - frames completed since reset
   * - 0x108
     - HELD_CYCLES
     - RO
     - 0
     - cycles held at a boundary, saturating
   * - 0x10C
     - UNATTRIBUTED
     - RO
     - 0
     - unattributed events, saturating
   * - 0x110
     - STRAY_MARKERS
     - RO
     - 0
     - stray start markers, saturating
   * - 0x114
     - COUNTER_CLEAR
     - WO
     - 
     - 0 CLEAR (a write of 1 clears 0x108 to 0x110, ``ECC_CE_COUNT`` and ``ECC_UE_COUNT``; a
       write of 0 has no effect)
   * - 0x120
     - LF_NUMBER
     - RO
     - 0
     - frame number of the last completed frame; a read loads the hold set
   * - 0x124
     - LF_INFO
     - RO
     - 0
     - 7:0 ID, 8 PROFILE_B, 9 BUFFER, 10 DUMP, 24:16 POINT_COUNT
   * - 0x128
     - LF_SHOTS
     - RO
     - 0
     - 15:0 FIRED, 31:16 SUPPRESSED
   * - 0x12C
     - LF_ACCEPTED
     - RO
     - 0
     - accepted events
   * - 0x130
     - LF_GATED
     - RO
     - 0
     - gated events
   * - 0x134
     - LF_OUT_OF_WINDOW
     - RO
     - 0
     - out-of-window events
   * - 0x138
     - LF_MISSED
     - RO
     - 0
     - missed start markers
   * - 0x13C
     - LF_DROPPED
     - RO
     - 0
     - updates dropped at full bank queues
   * - 0x140
     - LF_SAT_LOST
     - RO
     - 0
     - counts lost to saturation
   * - 0x144 + 4 n
     - LF_SHIFT_SHOTS n
     - RO
     - 0
     - 15:0 ``count[2n]``, 31:16 ``count[2n+1]``, for n from 0 to 3 (see Triggers and gates)
   * - 0x154
     - LF_ECC
     - RO
     - 0
     - 15:0 CE, 31:16 UE: the frame's corrected and uncorrectable row reads, each saturating at
       0xFFFF
   * - 0x158
     - LF_UE_MASK_LO
     - RO
     - 0
     - bit c: channel c was flagged by a UE in the frame, channels 0 to 31
   * - 0x15C
     - LF_UE_MASK_HI
     - RO
     - 0
     - same, channels 32 to 63
   * - 0x160 + 4 j
     - LF_SHIFTS j
     - RO
     - 0
     - the frame's shifts, bits ``4k+2:4k`` the shift of channel ``8j + k``, for j from 0 to 7
   * - 0x180 + 4 j
     - ADAPT_STATE_A j
     - RO
     - 0
     - AUTO state of profile A, bits ``4k+2:4k`` the shift of channel ``8j + k``, for j from 0
       to 7
   * - 0x1A0 + 4 j
     - ADAPT_STATE_B j
     - RO
     - 0
     - AUTO state of profile B, same layout
   * - 0x200
     - DMA_CTRL
     - RW
     - 0
     - 0 HIST_ENABLE, 1 POINTS_ENABLE
   * - 0x204
     - DMA_STATUS
     - RO, bits 0 and 17 W1C
     - 0
     - 0 ERROR, 1 ERROR_STREAM, 3:2 ERROR_RESP, 4 HIST_LOADED, 5 POINTS_LOADED (the stream's
       last load was accepted), 10:8
       HIST_LOAD_REASON, 14:12 POINTS_LOAD_REASON, 16 LOAD_BUSY, 17 DUMP_CUT (a packed frame
       was cut by its pattern)
   * - 0x208
     - DMA_ERR_ADDR
     - RO
     - 0
     - address of the first failing burst
   * - 0x20C
     - DMA_HIST_BASE
     - RW
     - 0
     - byte address, bits 3:0 read as zero
   * - 0x210
     - DMA_POINTS_BASE
     - RW
     - 0
     - byte address, bits 3:0 read as zero
   * - 0x214
     - DESC_SEL
     - RW
     - 0
     - 0 STREAM, 2:1 INDEX, selects the staging entry below
   * - 0x218
     - DIM_OFFSET
     - RW
     - 0
     - offset of the selected dimension, elements
   * - 0x21C
     - DIM_STRIDE
     - RW
     - 0
     - signed stride, elements
   * - 0x220
     - DIM_SIZE
     - RW
     - 0
     - 15:0 size
   * - 0x224
     - MOD_CTRL
     - RW
     - 0
     - 1:0 TARGET, 5:4 PARAM (offset 0, stride 1, size 2), 8 SUBTRACT, 31:16 COUNT
   * - 0x228
     - MOD_DISP
     - RW
     - 0
     - displacement
   * - 0x22C
     - DESC_COUNT
     - RW
     - 0
     - 2:0 NUM_DIMS, 6:4 NUM_MODS, 8 FORMAT (RAW 0, PACKED 1, histogram stream only), of the
       stream selected by DESC_SEL
   * - 0x230
     - DMA_LOAD
     - WO
     - 
     - 0 STREAM, loads that stream's staging entries
   * - 0x234
     - AGE_LOWER_HIST
     - RO
     - 0
     - address-producing iterations, histogram stream
   * - 0x238
     - AGE_HIGHER_HIST
     - RO
     - 0
     - rollover-only iterations, histogram stream
   * - 0x23C
     - AGE_LOWER_POINTS
     - RO
     - 0
     - address-producing iterations, point stream
   * - 0x240
     - AGE_HIGHER_POINTS
     - RO
     - 0
     - rollover-only iterations, point stream
   * - 0x280
     - LD_NUMBER
     - RO
     - 0
     - frame number of the last frame that the histogram stream wrote
   * - 0x284
     - LD_INFO
     - RO
     - 0
     - 7:0 ID, 8 FORMAT, 9 CUT, 10 DMA_ERROR (the trailer's DMA error flag), 11 VALID (such a
       frame has completed since reset)
   * - 0x288
     - LD_LENGTH
     - RO
     - 0
     - 15:0 beats of the dump, 8,192 for RAW, the trailer's LENGTH for PACKED
   * - 0x290 + 4 j
     - LD_SHIFTS j
     - RO
     - 0
     - the dumped frame's shifts, layout of LF_SHIFTS, for j from 0 to 7
   * - 0x2B0
     - LD_UE_MASK_LO
     - RO
     - 0
     - the dumped frame's ``LF_UE_MASK_LO``
   * - 0x2B4
     - LD_UE_MASK_HI
     - RO
     - 0
     - the dumped frame's ``LF_UE_MASK_HI``
   * - 0x300
     - ECC_STATUS
     - W1C
     - 0
     - 0 CE (a CE since last cleared), 1 UE (a UE since last cleared; clearing it lets the next UE
       be captured), 2 INJECT_FIRED (an injection fired since last cleared)
   * - 0x304
     - ECC_CE_COUNT
     - RO
     - 0
     - CEs since reset or COUNTER_CLEAR, saturating
   * - 0x308
     - ECC_UE_COUNT
     - RO
     - 0
     - UEs since reset or COUNTER_CLEAR, saturating
   * - 0x30C
     - ECC_UE_CAPTURE
     - RO
     - 0
     - the first UE since ``ECC_STATUS.UE`` was clear: 0 BUFFER, 4:1 BANK, 14:5 ROW, 23:16
       SYNDROME, 31 VALID (reads as ``ECC_STATUS.UE``; the other fields read zero while VALID is
       clear)
   * - 0x310
     - ECC_INJECT
     - RW
     - 0
     - 6:0 BIT_A, 14:8 BIT_B, 15 DOUBLE, 19:16 BANK, 29:20 ROW, 30 ANY_ROW, 31 ARM. A write
       stores the fields and arms the injection when ARM is 1, or disarms it when ARM is 0. Bit
       31 reads ARMED, which firing and reset clear (see ECC on the histogram SRAM)

Profile block
~~~~~~~~~~~~~

Offsets are from the block's base. Both profiles reset to zero in every field except those
named.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - offset
     - name
     - fields
   * - 0x00
     - BINNING
     - 2:0 BIN_SHIFT, 5:4 ZOOM_SHIFT, 8 ZOOM, 9 MANUAL, 15:12 MISS_LIMIT
   * - 0x04
     - SHOTS
     - 15:0 shots per frame
   * - 0x08
     - PERIOD
     - 15:0 PERIOD_CYC, 23:16 DITHER_AMPLITUDE, 31 DITHER_ENABLE
   * - 0x0C
     - CHMASK_LO
     - channels 31 to 0 enabled
   * - 0x10
     - CHMASK_HI
     - channels 63 to 32 enabled
   * - 0x14
     - SPAD
     - 11:0 SPAD_ON, 27:16 SPAD_OFF, cycles after the trigger
   * - 0x18
     - GATE
     - 13:0 GATE_START, 30:16 GATE_END, ticks
   * - 0x1C
     - RANGE
     - 14:0 RANGE_END ticks, 27:16 TDC_BOUND cycles
   * - 0x20
     - AMBIENT
     - 9:0 AMBIENT_START, 26:16 AMBIENT_LENGTH, bins
   * - 0x24
     - PILEUP
     - 0 ENABLE, 15:8 DEAD_TIME bins, 16 FINE_PILEUP, 31:24 FINE_DEAD_TIME fine bins
   * - 0x28
     - DETECT
     - 1:0 KERNEL, 15:8 K (UQ4.4), 18:16 NMS_RADIUS, 20 CENTROID
   * - 0x2C
     - DUMP
     - 7:0 DUMP_INTERVAL, frames
   * - 0x30
     - SPATIAL
     - 0 SPATIAL, 15:8 GATE (g, UQ4.4)
   * - 0x34
     - WEIGHTS
     - 7:0 W_CENTRE, 15:8 W_EDGE, 23:16 W_CORNER (each UQ4.4)
   * - 0x38
     - ADAPT
     - 1:0 ADAPT (OFF 0, MANUAL 1, AUTO 2), 6:4 SHIFT_MAX, 15:8 CONF_HIGH (1/8 sigma)
   * - 0x3C
     - MARKS
     - 15:0 INT_LOW, 31:16 INT_HIGH (counts of echo 0 before scaling)

Interrupts
~~~~~~~~~~

A status bit is set by its event and cleared by writing 1 to it. ``irq_o`` is the OR of status
bits whose enable is set, registered. Each event below has a first read, the earliest setup
cycle of an APB read of ``IRQ_STATUS`` that returns the bit set because of it. Reads set up
before that cycle do not see the event. The cycles are named in Update cycles below.

.. list-table::
   :header-rows: 1
   :widths: 6 16 44 34

   * - bit
     - name
     - event
     - first read
   * - 0
     - FRAME_DONE
     - a frame completed, with its trailer accepted in cycle A
     - A + 2
   * - 1
     - COMMIT_DONE
     - a commit was accepted by the COMMIT write that completes in cycle W
     - W + 1
   * - 2
     - COMMIT_REFUSED
     - a commit was refused by the COMMIT write that completes in cycle W
     - W + 1
   * - 3
     - QUEUE_DROP
     - a histogram update was dropped, for an event on the lanes in cycle t
     - t + 8
   * - 4
     - SATURATION
     - a bin saturated, through the event on the lanes in cycle t that first takes its count
       past 0xFFFF
     - from t + 14 to t + 30
   * - 5
     - SAFETY_CAP
     - the limiter refused the slot at cycle T
     - T + 2
   * - 6
     - FRAME_HELD
     - the sequencer held, with H its first held cycle
     - H + 1
   * - 7
     - INGRESS_ERROR
     - a stray marker or an unattributed event on the lanes in cycle t
     - t + 3
   * -
     -
     - a missed marker, for the shot that closes in cycle C
     - C + 6
   * - 8
     - DMA_ERROR
     - a SLVERR or DECERR response accepted in cycle E
     - E + 2
   * - 9
     - DMA_REFUSED
     - a descriptor load was refused, for the ``DMA_LOAD`` write that completes in cycle W
     - W + 7, or later (see Update cycles)
   * - 10
     - DUMP_CUT
     - a packed frame cut by its pattern completed, with its trailer accepted in cycle A
     - A + 2
   * - 11
     - ECC_CE
     - a corrected row read, counted for the frame whose trailer is accepted in cycle A
     - free, no later than A + 2
   * - 12
     - ECC_UE
     - an uncorrectable row read, counted for the frame whose trailer is accepted in cycle A
     - free, no later than A + 2

The delay of SATURATION depends on the bank queue that the update waits in and on in-flight
combining with an earlier update of the same bin, so the first read is free within the stated
range. DMA_REFUSED can come later than W + 7 only in the case described under Update cycles.
ECC_CE and ECC_UE come from row reads whose cycles the ports do not show, so their first read is
free up to the frame's A + 2. Every other first read is exact.

A W1C write that completes in cycle W clears the events whose first read is W or earlier. An
event whose first read is W + 1 or later leaves its bit set. ``irq_o`` is high in cycle s + 1
exactly when reads of ``IRQ_STATUS`` and ``IRQ_ENABLE`` set up in cycle s would show a bit set in
both. A write of ``IRQ_ENABLE`` that completes in cycle W therefore acts on ``irq_o`` from cycle
W + 2.

Counters
~~~~~~~~

Every counter is 32 bits and saturates at its maximum, except the frame numbers, which wrap, and
the 16-bit shot counts of LF_SHOTS and LF_SHIFT_SHOTS, which cannot exceed the frame's shots.
Per-frame counters accumulate under the frame's buffer tag, start from zero at the frame's
boundary, and are latched as one set into the LF registers when the frame completes, together
with the frame's shifts from its snapshot (``LF_SHIFTS``). A read of ``LF_NUMBER`` copies the
latched set into a hold set, and the other LF registers read the hold set, so a read of
LF_NUMBER followed by the others never mixes two frames.

A per-frame count belongs to the frame of the shot or slot that caused it, never to the frame
running in the cycle it is counted:

- fired and suppressed slots count for the frame whose slot it is, so slot 0 at cycle B counts
  for the frame that starts at B;
- accepted, gated and out-of-window events count for the frame of the shot that is open when
  they arrive, and a missed marker for the frame of the missed shot;
- dropped updates and saturation loss count for the frame of their events.

Every event of a frame is counted before the frame completes, so the latched set holds the
whole frame. The first reads of the counters and of the LF set are listed in Update cycles.

Update cycles
~~~~~~~~~~~~~

Every timing rule for counters and status is given at the ports, in these cycles:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - cycle
     - meaning
   * - R
     - the first cycle after the internal reset is released
   * - W
     - the completion cycle of an APB write, in which ``pready`` is high
   * - t
     - a lane cycle, in which a marker or an event is present on the TDC inputs
   * - T
     - a slot, the cycle in which ``laser_trig_o`` pulses, or would pulse if the limiter had
       permitted it
   * - C
     - the close of a shot, ``T + spad_off + tdc_bound``, and C_f the close of the frame's last
       slot
   * - B
     - a frame boundary, the cycle in which ``frame_sync_o`` pulses
   * - H, h
     - held cycles, in which the sequencer holds at a boundary (H is the first)
   * - A
     - the cycle in which a frame's trailer is accepted (``m_axis_tvalid``, ``m_axis_tready`` and
       ``m_axis_tlast`` high)
   * - E
     - the cycle in which a write response is accepted (``m_axi_bvalid`` and ``m_axi_bready``
       high)

A register's first read for an event is the earliest setup cycle of an APB read that returns
the register with the event applied. Reads set up earlier return it without the event.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - register
     - event
     - first read
   * - FRAMES_STARTED
     - boundary B
     - B + 1
   * - FRAMES_DONE
     - trailer accepted in A
     - A + 2
   * - HELD_CYCLES
     - held cycle h
     - h + 1
   * - UNATTRIBUTED
     - unattributed event in lane cycle t
     - t + 3
   * - STRAY_MARKERS
     - stray marker in lane cycle t
     - t + 3
   * - LF_NUMBER and the LF set, LF_SHIFT_SHOTS and LF_SHIFTS included
     - trailer accepted in A
     - A + 2
   * - LD_NUMBER, LD_INFO, LD_LENGTH, LD_SHIFTS and LD_UE_MASK
     - trailer accepted in A, of a frame that the histogram stream wrote
     - A + 2
   * - ECC_CE_COUNT, ECC_UE_COUNT, ECC_STATUS CE and UE, ECC_UE_CAPTURE
     - a CE or UE counted for the frame whose trailer is accepted in A
     - free, no later than A + 2
   * - ECC_STATUS.INJECT_FIRED, ECC_INJECT.ARM clear
     - an injection that fires on a write to a buffer, while the frame whose trailer is accepted
       in A accumulates or processes it
     - free, no later than A + 2
   * - ECC_INJECT
     - a write completing in W
     - W + 1
   * - ADAPT_STATE_A and ADAPT_STATE_B
     - seeding or apply at boundary B
     - B + 1
   * - AGE_LOWER and AGE_HIGHER, both streams
     - an iteration of a frame's pass
     - no later than A of that frame
   * - STATUS.CFG_VALID
     - the first accepted COMMIT write, completing in W
     - W + 1
   * - COMMIT_STATUS
     - a COMMIT write of 1, completing in W
     - W + 1
   * - STATUS.RUNNING
     - set for reads set up from B + 1 to A + 1 of any frame, clear otherwise
     -
   * - STATUS.HELD
     - set for reads set up in a held cycle, clear otherwise
     -
   * - STATUS.INIT_DONE
     - end of the init sweep
     - R + 1,024
   * - ACTIVE_ID and RUN_PROFILE
     - boundary B
     - B + 1
   * - DMA_STATUS.ERROR
     - SLVERR or DECERR response accepted in E
     - E + 2
   * - DMA_STATUS.DUMP_CUT
     - trailer accepted in A, of a cut packed frame
     - A + 2
   * - DMA_STATUS.LOAD_BUSY set, LOADED and reason of the stream cleared
     - ``DMA_LOAD`` write completing in W
     - W + 1
   * - DMA_STATUS.LOAD_BUSY clear, LOADED or reason set
     - the result of that load
     - W + 7, or later (see below)

A COUNTER_CLEAR write that completes in cycle W clears the events whose first read is W or
earlier and keeps those whose first read is W + 1 or later, like a W1C write. The per-frame
counters and the LF set are never cleared.

A read of LF_NUMBER set up in cycle A + 1 or earlier returns, and copies into the hold set, the
set latched before the frame whose trailer is accepted in A. One set up in A + 2 or later takes
that frame's set.

The sequencer holds from the cycle in which a boundary is due up to the cycle before
``frame_sync_o`` pulses. A hold that ends because the buffer became FREE ends with
``frame_sync_o`` in cycle A + 2, where A is the trailer cycle of the frame that last used the
buffer, so HELD_CYCLES grows by A + 2 - H. A CTRL write that clears ENABLE and completes in cycle
W during a hold makes W the last held cycle, and no boundary follows.

The buffer states in ``STATUS`` change as follows. The move to PROCESSING waits for the frame's
last update to pass the bank queues and for the other buffer's readout, so its first read is
free within the stated range. Every other change is exact.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - change
     - first read
   * - both buffers PROCESSING to FREE after reset
     - R + 1,024
   * - FREE to ACCUMULATING
     - B + 1 of the frame that takes the buffer
   * - ACCUMULATING to DRAINING
     - C_f + 10
   * - DRAINING to PROCESSING
     - from C_f + 11 to the later of C_f + 31 and A' + 1, where A' is the trailer cycle of the
       frame on the other buffer
   * - PROCESSING to FREE
     - A + 2

A SLVERR or DECERR response accepted in cycle E sets ``DMA_STATUS.ERROR`` for reads set up in
E + 2 or later, and a W1C write of ERROR follows the rule of ``IRQ_STATUS``. The response's
address, stream and code are taken into ``DMA_ERR_ADDR``, ERROR_STREAM and ERROR_RESP only when
a read set up in E + 1 would return ERROR clear, so those fields keep the first failure after
the last clear. A W1C write of DUMP_CUT follows the same rule. Each of the two bits is cleared
only by a 1 in its own position.

The result of a descriptor load lands at W + 7 when none of its descriptor beats waits. The
beats wait only when a pass start has already taken the stream's pending table and the previous
pass has not yet produced its last address. They then wait until that pass has produced its last
address, so the result lands no later than the later of W + 7 and A'' + 8, where A'' is the
trailer cycle of the frame whose pass was running. The same result sets DMA_REFUSED in
``IRQ_STATUS``.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - requests
     - outcome
   * - commit completes in a boundary cycle
     - the boundary takes the old committed bank; the commit applies at the next boundary
   * - a CTRL write that clears ENABLE completes in a due boundary cycle B, or in A + 2 that
       ends a hold
     - the boundary comes and its frame runs; a write that completes one cycle earlier stops it
   * - a DMA_CTRL write completes in a boundary cycle B
     - the frame that starts at B keeps the stream enables from before the write
   * - two accepted commits before a boundary
     - the second replaces the first, whose ID never becomes active
   * - a W1C write completing in cycle W and an event on that bit whose first read is W + 1 or
       later
     - the bit stays set
   * - a COUNTER_CLEAR completing in cycle W and an event whose first read is W + 1 or later
     - the event is counted after the clear
   * - a slot in the boundary cycle B
     - counts for the frame that starts at B
   * - a register changes between the setup and the access phase of a read
     - the read returns the value of the setup cycle
   * - a trailer accepted in cycle A and an LF_NUMBER read set up in A + 1 or earlier
     - the read returns, and the hold set takes, the set latched before that frame
   * - a load finishes between the setup and the access phase of a ``DMA_LOAD`` write
     - the write still gets ``pslverr`` and has no effect
   * - commit completes in the cycle before a boundary
     - the boundary takes the new committed bank, including for the gates of slot 0
   * - a frame completes while firmware reads the LF set
     - the hold set is unchanged until the next LF_NUMBER read
   * - marker and events of one shot in one cycle
     - the events belong to the shot the marker opens
   * - several same-cycle events on one bin
     - combined, every one counted
   * - a descriptor load during a pass
     - goes into the inactive table, active at the next pass start
   * - a histogram load result in the cycle in which the DMA takes a dump frame's first
       readout word
     - that cycle is the pass start, so the frame takes the new table's FORMAT and
       descriptors
   * - a histogram load result while the previous dump frame's tail is still in the packer
     - the previous frame keeps its table and format, and the next dump frame's first word,
       which waits for the tail, takes the new table
   * - a packed frame cut by its pattern that also hits a SLVERR or DECERR
     - both are reported: trailer bits 54 and 55, ``DMA_STATUS`` ERROR and DUMP_CUT, both
       interrupts and ``LD_INFO`` CUT and DMA_ERROR
   * - a frame that the histogram stream wrote completes while firmware reads the last-dump
       registers
     - reads set up in A + 2 or later return the new frame, earlier ones the old, so a
       sequence of reads can mix two frames. Reading ``LD_NUMBER`` first and last shows it
   * - histogram and point bursts ready in one cycle
     - order free; each stream keeps its own order
   * - a W1C write of ``ECC_STATUS`` and a CE or UE of a frame whose trailer is not yet
       accepted
     - free: the write may clear or keep the bit, since the event's first read is free up to
       that frame's A + 2
   * - two UEs detected in one cycle while ``ECC_STATUS.UE`` is clear
     - the capture takes the lower bank, and for one bank buffer 0
   * - an ``ECC_INJECT`` write completing in the cycle in which the armed injection fires
     - the fire uses the old fields and sets INJECT_FIRED, and the write's fields and ARM stand
       after that cycle
   * - an armed injection and a matching write whose row has a younger update in flight
     - no flip; the injection stays armed for a later matching write
   * - matching writes to both buffers of the injection's bank in one cycle, neither with a
       younger update of its row in flight
     - the write to buffer 0 takes the flip
   * - a limiter refusal on a frame's last slot
     - the frame still closes at its scheduled time with the fired count
   * - a SAFETY_CAP write that lowers the cap and sets LOCK
     - both take effect
   * - CAL_DATA write while a boundary copies the committed bank
     - no interaction, because boundaries read only the committed bank
   * - a boundary that seeds the AUTO tables and a staged result in the same cycle
     - the seeding wins and the result is dropped, because it was staged under an older ID
   * - an ``ADAPT_STATE`` read set up in a boundary cycle B
     - returns the table before that boundary's seeding or apply
   * - a selected slot suppressed by the limiter in an AUTO frame
     - the channel's count falls short of its selected slots and its result is dropped at the
       apply

Errors and limits
-----------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - case
     - outcome
   * - bank queue full
     - update dropped, LF_DROPPED, trailer flag, IrqQueueDrop
   * - bin at 0xFFFF
     - saturates, LF_SAT_LOST, record and trailer flags, IrqSaturation
   * - unattributed event, stray marker
     - dropped or ignored, global counter, IrqIngressError
   * - missed marker
     - LF_MISSED, trailer flag, IrqIngressError
   * - commit refused
     - reason code, old configuration runs, IrqCommitRefused
   * - next buffer not FREE at a boundary
     - frame held, no shots or gates, HELD_CYCLES, IrqFrameHeld
   * - safety cap reached
     - trigger suppressed, LF_SHOTS.SUPPRESSED, IrqSafetyCap, frame closes on time
   * - stream or DMA backpressure
     - processing stalls, frames held if needed, nothing dropped
   * - SLVERR or DECERR
     - rest of that pass discarded, address captured, IrqDmaError, next pass in its slot
   * - descriptors that fail the load check, histogram descriptors that cannot keep up among them
     - load refused with a reason, old descriptors kept, IrqDmaRefused
   * - PACKED load whose pattern can put a packed beat across two lines
     - load refused with reason 5 (PACKED_ALIGN), old descriptors kept, IrqDmaRefused
   * - pattern with fewer elements than a packed frame
     - rest of the frame discarded, trailer bit 55, ``DMA_STATUS.DUMP_CUT``, IrqDumpCut,
       ``LD_INFO.CUT``, next pass in its slot
   * - packed frame that does not decode
     - the decoder names the first failing check (see Decoding a packed frame)
   * - single-bit error in a histogram row
     - corrected and the row rewritten at its next used read; LF_ECC CE, ECC_CE_COUNT,
       ``ECC_STATUS.CE``, IrqEccCe; counts, points and dumps unchanged
   * - double-bit error, or an address fault of one or two bits, in a histogram row
     - data used as read; the channel flagged: no echoes (with SPATIAL also its neighbours of
       nonzero weight), zoom tracks and AUTO entry held; LF_ECC UE, LF and LD UE masks, trailer
       bit 56, ECC_UE_COUNT, ``ECC_STATUS.UE``, the first-UE capture, IrqEccUe
