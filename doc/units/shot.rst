Shot sequencer
==============

``lrp_shot`` starts frames, places the dithered slots of each frame, fires the laser trigger,
drives the SPAD gates and tells the ingress about every fired shot and every close. The
eye-safety limiter ``lrp_safety`` sits in front of the trigger.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_shot``
     - boundary, slot schedule, dither, gates, closes and shot counts
   * - ``lrp_safety``
     - sliding-window limiter over a ring of the last 1,024 fire times, held in two
       ``lrp_ram_1r1w`` of 512 entries (even and odd entries)

Boundary and slots
------------------

The sequencer is either running a frame or waiting for a boundary. Every pin is a flop, so the
boundary and each slot are decided in the cycle before they show. While it waits, the sequencer
decides a boundary for the next cycle when these hold:

- ``enable_next_i``, the value CTRL.ENABLE will have in the next cycle, is set;
- ``cfg_valid_i`` and ``init_done_i`` are set now. Both only ever rise, so taking them one
  cycle late can only delay the first boundary by that cycle;
- the next buffer in turn will be FREE in the next cycle, which is the case when it is FREE now
  or when ``frame_done_i`` frees it now. A held frame therefore starts in the first FREE cycle.

The sequencer waits from the second cycle after reset and from the scheduled start of the next
frame, which is the last slot time plus one dithered interval.

At a slot the sequencer advances the LFSR and multiplies the new state by ``2A + 1`` (one 16 x 9
multiply, registered). In the next cycle a two-cycle interval is recognised directly from the
two registered terms, and a longer one loads a down counter. No adder feeds a compare in any
stage. Slot 0 reads its settings from ``next_snapshot_i`` in the boundary cycle, and later slots
read the copy registered there. The one exception is the gate mask of a trigger cycle when
spad_on is 0, which is needed a cycle before the boundary. ``lrp_regs`` supplies it as
``first_gates_next_i``, taken from the shadow profile A when a commit completes in that cycle
and from the next profile otherwise.

Every slot counts towards the frame, fired or not. A close counter runs from each slot to
``spad_off + tdc_bound``, which validation keeps below the next slot. The frame close leaves in
the close cycle of the last slot, with the frame's shot counts.

Slot selection
--------------

The frame's 64 shifts are registered at the boundary with the rest of the frame copy. We call
the level of slot n the 8-bit vector whose bit s is set when n is a multiple of 2^s. Channel c
is selected in slot n when bit ``s_c`` of the level is set, which is the same rule as
``slot_selected``. The level of the next slot is registered at each slot from the index of the
current one: bit s of the level of n + 1 is the AND of bits 0 to s - 1 of n, so no add sits in
that path. Slot 0 has every bit set. A second register keeps the level of the latest slot for
the rest of its gate window.

The gate flops then take, per channel, the mask bit AND the level bit picked by the channel's
3-bit shift, a mux of eight registered bits. The gate of slot 0 in its trigger cycle still comes
from ``first_gates_next_i``, because slot 0 selects every channel. With every shift 0 the
selection is always set and the pins are those of version 1.2.

Per frame the sequencer keeps eight 16-bit counts and eight missed bits. At a fired slot, count
s increments when bit s of the slot's level is set. At a refused slot, missed bit s is set under
the same condition. The frame close carries the counts as ``shots.fired`` and the inverted
missed bits as ``shots.complete``, both including a last slot whose close falls in its own cycle.
``shot_counts_o.fired`` is the level of a fired slot and zero otherwise, so bit 0 is the fired
flag of version 1.2.

Port timing
-----------

.. list-table::
   :header-rows: 1

   * - output
     - cycle
     - source
   * - ``frame_sync_o``, ``boundary_o``
     - B
     - flop, decided in B - 1
   * - ``zoom_boundary_o``
     - B
     - flop of its own, decided in B - 1 with the same value
   * - ``boundary_buffer_o``
     - B
     - flop
   * - ``laser_trig_o``, ``shot_push_o``
     - slot t, fired
     - one flop, slot AND the limiter's permit for t, decided in t - 1
   * - ``shot_ctx_o``
     - slot t, fired
     - registers, slot 0 read from ``next_snapshot_i`` in B
   * - ``spad_gate_o``
     - t + spad_on to t + spad_off - 1
     - 64 flops, decided one cycle ahead
   * - ``held_o``
     - every held cycle
     - flop, decided with the boundary
   * - ``shot_close_o``
     - t + spad_off + tdc_bound, fired slots
     - register
   * - ``frame_close_valid_o``, ``frame_close_o``
     - t(shots - 1) + spad_off + tdc_bound
     - register, eight counts and eight complete bits
   * - ``shot_counts_o``
     - t + 1
     - register, one slot outcome and the level of a fired slot, tagged with the frame's buffer

The trigger flop drives ``fire_i`` of the limiter, so the ring records exactly the pulses on the
pin.

Only ``lrp_zoom`` reads ``zoom_boundary_o``. The zoom unit applies its tracks in the boundary
cycle, and the auto windows of the new snapshot are computed from the applied tracks in the
same cycle. Driven from the shared boundary flop and its wide fan-out, that path had
too little slack by the layout estimate of synthesis, so the zoom unit gets a copy of the flop.
The copy's block carries the ``keep`` attribute, because synthesis would otherwise join the two
equal flops.

Decisions
---------

These rules fill gaps in the interface specification.

- ``held_o`` is high in every cycle in which the sequencer waits with ENABLE, CFG_VALID and
  INIT_DONE set and the next buffer not FREE. This includes the first frame after ENABLE is set.
- ENABLE set again before the scheduled start of the next frame keeps that start. Set later, it
  starts a frame in the first cycle the other conditions hold.
- The first boundary comes one cycle after the later of CFG_VALID and INIT_DONE rises, or in
  the cycle ENABLE is set if that is later.
- The LFSR advances only at slots. Held cycles and waiting cycles do not advance it.
- ``shot_ctx_o.shot_index`` is the slot index within the frame, counting refused slots.
- ``shot_counts_o`` reports a slot one cycle after the slot, so it never meets the clearing of
  the per-frame counters at the boundary.
- A count saturates nowhere. ``shots`` is 16 bits, so no count can pass 65,535.
- ``complete`` is set for every shift of a frame whose slots all fired, including shifts that no
  channel of the frame uses.

Eye-safety limiter
------------------

A trigger at cycle t is permitted when the cap-th most recent fire lies at or before t - 333,500,
or when fewer than cap fires are on record. The ring holds the fire time stamps (32-bit cycle
count since the reset release), and the permit test compares one entry, at ``write_pointer - cap``.
``permit_next_o`` is the permit for the next cycle, which the sequencer registers into the
trigger, and ``permit_o`` is the same value registered, so the test for cycle t uses the fires
up to t - 2. A fire in t - 1 refuses the trigger in t. Validation keeps slots at least two cycles
apart, so this never refuses a slot.

The entry to compare depends on whether the cycle before the decision fires, and that is known
only late in the cycle before. The ring is therefore split into an even and an odd bank, and one
read three cycles ahead of the trigger fetches both candidates, the entry at
``write_pointer - cap`` and the one after it. In the next cycle both are compared with the limit
and the results are registered. The decision cycle only picks one of the two flags by the
registered fire, so no adder lies between the RAM and the trigger and gate flops.

- After the reset release every trigger is refused until cycle R + 333,500, where R is the first
  cycle after release.
- A cap of 0 refuses every trigger. A cap above 1,024 is taken as 1,024.
- A change of ``safety_cap_i`` applies to triggers from the third cycle after it. The register
  file changes the input in the cycle after the write completes, so a write applies from the
  fourth cycle after it completes.
- The limiter counts the fires since the last quiet window (no fire for 333,500 cycles). Older
  fires are out of every later window, and dropping them keeps every compared time stamp younger
  than 2^31 cycles, so the wrapping time stamps never alias.
- With a cap of 1, the entry to compare can be a fire of the last two cycles, which the early
  read does not see yet, because the RAM returns the old word. Such a fire is always inside the
  window, so the flag of that entry is cleared instead of forwarding the time stamp.

``WindowCycles``, ``RingDepth``, ``TimeBits`` and ``CapBits`` are parameters. The instance must
satisfy ``(RingDepth + 2) * WindowCycles < 2^(TimeBits - 1)``, with a window of at least 4 cycles
and a ring of at least 4 entries.

Timing
------

Synthesis of ``lrp_shot`` alone (``make synth SYNTH_TOP=lrp_shot``), with the same corner and
constraints as the other units, gave 2,500 cells, 519 of them flops, and met the clock by the
synthesis estimate with 1 ps to spare, because synthesis trades spare time for area. It
reported about 1 ns to spare for a build tuned for speed. The unbuffered timing report misses by
79 ps on the same path. The latest path is the dither multiply of slot 0, from
``next_snapshot_i`` to the dither register, and it is unchanged by the registered pins. This was
not placed or routed, and it predates the split ring.

With the slot selection and the eight counts, ``make synth SYNTH_TOP=lrp_shot`` gave 5,071
cells, 944 of them flops, and met the clock with 143 ps to spare by the layout estimate. By
ideal clocks the same path, the dither multiply of slot 0 from ``next_snapshot_i``, misses by
35 ps, as it did before the change. The gate flops had 994 ps to spare and the shot counts
1,144 ps by ideal clocks. ``make equiv EQUIV_TOPS=lrp_shot``, with ``EQUIV_NETLIST`` and
``EQUIV_STAGES`` set to that unit's own netlist and stages, proved the netlist equal to the RTL.

In the whole block (``make synth``) the worst path of the unit used to run from the limiter's
forwarded time stamp through the 32-bit age subtract and the trigger decision to the 64 gate
flops, at +142 to +301 ps by ideal clocks over several runs. With the compare registered a cycle
ahead, a whole-block run gave +925 ps for the age compare, +1,405 ps for the gate flops and
+547 ps for the worst path of the unit, the dither multiply.

Verification
------------

The unit testbench (``dv/unit/shot``) runs the full-size limiter against a cycle model written
from the specification. It checks every output in every cycle, the gates per channel against
the shifts of the frame, the eight counts and complete bits of every frame close and the level
bits of ``shot_counts_o``, and it counts the fires on ``laser_trig_o`` in every sliding window
of 333,500 cycles, across resets. The model types that window as specified instead of taking it
from the package, so a wrong package figure fails the test. In every cycle it also
checks that the limiter's ``fire_i`` equals the trigger pin and that the ring's write pointer
advanced by the previous cycle's pulse, that no gate bit is high outside its shot's window or
while held, and that the trigger, frame sync and gate pins keep their value from just after the
clock edge to the falling edge while every input changes in between. The stimulus gives
``frame_done_i`` one cycle before a buffer reads FREE, ENABLE one cycle ahead, and changes the
next snapshot in the cycle before a boundary as a commit would. Its phases cover
dithered frames with holds and ENABLE toggled, dither that pushes a shot into a cap of 100, a
reset in a burst at the cap, a cap of 0, refused last slots, a close one cycle after a fired last
slot and slots two cycles apart. A directed case runs a cap of 1 with a slot every 333 cycles,
placed once in R + 333,499 (refused, the next slot fires) and once in R + 333,500 (fires). In the
first run the slot 333,333 cycles after the fire must be refused and the one 333,666 cycles after
it must fire. The shifts are drawn per channel within what validation
accepts (at least 16 selected slots), with a quarter of the frames all zero and a quarter with
most channels on the largest shift. The shot counts of the random frames are rarely a multiple
of 2^s, refused slots under the limiter fall on selected slots, and one phase sets a cap of 0 for
only the last slot of a frame whose close follows in the next cycle. Each directed case has a
counter that must be nonzero: gates of a fired slot that leave an enabled channel unselected,
frames with every shift 0, a shift of 7, a count over a frame whose shots are not a multiple of
2^s, a refused selected slot, a frame complete for one shift and not for the one below, and a
frame whose only refusal is its last slot.

The formal job (``formal/safety``) proves with abc pdr, unbounded, that no window of 6 cycles
holds more than ``min(cap, 4)`` fires with a ring of 4, free requests, free caps and free resets
after an initial one. The task ``prove`` grants a request by ``permit_o`` in its own cycle, and
``prove_registered`` registers it with ``permit_next_o`` into a trigger flop, as the sequencer
does. A bounded run (smtbmc, 48 steps) checks a window of 8 cycles. The window, the ring and the
time width are parameters of the limiter and of the check, which keeps one flop per cycle of the
window, so the proof runs the unit's own RTL at a small window and the 7-bit time stamps wrap
as the full unit's do. The same
check is a concurrent assertion in ``lrp_safety_check``, bound into ``lrp_safety`` by
``lrp_safety_bind.sv`` for the small-instance simulation ``tb_lrp_safety``.
