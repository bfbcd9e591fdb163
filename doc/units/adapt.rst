lrp_adapt
=========

``lrp_adapt`` keeps the two AUTO state tables of adaptive shot counts, one per profile, and gives
``lrp_regs`` the shifts of an AUTO frame at its boundary (interface specification, Frames and the
sequencer, Adaptive shot counts and AUTO state). It watches every point item that ``lrp_out``
accepts, as ``lrp_zoom`` does, and never stalls it. A frame whose profile runs AUTO stages one
result per enabled channel in its buffer, and the boundary that next takes the buffer, two
frames later, applies the results or drops them. A boundary under a new configuration ID seeds
both tables instead.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - port
     - type
     - use
   * - ``snapshots_i``
     - ``snapshot_t [2]``
     - profile, ID and shifts of the item's frame and of the staged frame
   * - ``point_valid_i``, ``point_i``
     - ``point_item_t``
     - point item accepted by ``lrp_out``
   * - ``frame_shots_i``
     - ``frame_shots_t [2]``
     - complete bits of the staged frame
   * - ``boundary_i``, ``boundary_buffer_i``
     - ``logic``, ``buffer_t``
     - boundary cycle B and the buffer it takes
   * - ``adapt_next_i``
     - ``adapt_next_t``
     - committed ID, SHIFT_MAX of both profiles, SHOTS table, the next frame's profile
   * - ``auto_shifts_o``
     - ``shift_table_t``
     - table of the next frame's profile after this cycle's seeding or apply, combinational
   * - ``state_o``
     - ``shift_table_t [2]``
     - both tables as registered, index 0 profile A, for ADAPT_STATE_A and ADAPT_STATE_B

The parameter ``Channels`` (default 64) sets the channels kept in the tables. Entries from
``Channels`` up read as zero, and items of those channels are ignored. The block uses the
default, and the proof uses smaller values.

State
-----

.. list-table::
   :header-rows: 1

   * - state
     - bits
     - reset
   * - AUTO table per profile, 64 shifts
     - 384
     - 0
   * - staged result per buffer and channel (none, fall, stay, rise)
     - 256
     - none
   * - ID of the last seeding, and a flag that a boundary has seeded since reset
     - 9
     - 0, clear
   * - echo 0 of the current channel: seen, high, low
     - 3
     - clear

Everything is in flops. Only one staged entry is written per item, and a boundary clears the 64
entries of its buffer.

Staging
-------

Items of one channel arrive together (echoes by index, then the channel end) and frames follow
one another, so one set of flags serves the current channel. Echo 0 is judged on arrival
against the thresholds of its frame's snapshot (``snapshots_i[point_i.buffer]``):

- high, when ``raw_intensity >= INT_HIGH`` and ``confidence >= CONF_HIGH``;
- low, when ``raw_intensity < INT_LOW``.

Any item other than an echo clears the flags. At the channel end, a frame with ADAPT AUTO stages
a result for a channel enabled in its mask:

.. list-table::
   :header-rows: 1

   * - result
     - when
   * - rise
     - the channel end's saturated flag is set, or echo 0 was high
   * - fall
     - otherwise, when the channel had no echo or echo 0 was low
   * - stay
     - otherwise

OFF and MANUAL frames, disabled channels and channels whose channel end has ``ue`` set (flagged
by an uncorrectable error) stage nothing, so their entries stay none and the apply leaves the
table entry as it was. A flagged channel that is saturated stages no rise either.

Seed and apply
--------------

In cycle B the unit seeds both tables when no boundary has seeded since reset or the committed
ID (``adapt_next_i.cfg_id``) differs from the ID of the last seeding. Entry c of profile p then
becomes ``min(SHOTS[c], SHIFT_MAX of p)``, and the ID is kept. Otherwise it applies the results
staged in ``boundary_buffer_i``. The snapshot of that buffer still holds the staged frame in B,
because ``lrp_regs`` writes the new one at the end of the cycle. A result of channel c moves
entry s of the staged frame's profile only when all of these hold:

- the staged frame's ID equals the ID of the last seeding;
- the staged frame's shift for c (``snapshots_i[boundary_buffer_i].shifts[c]``) equals s;
- ``frame_shots_i[boundary_buffer_i].complete[s]`` is set.

A rise then gives ``min(s + 1, SHIFT_MAX)`` and a fall ``max(s - 1, 0)``. Either way the
buffer's results are cleared in B, so each is applied or dropped exactly once. Results staged in
the other buffer in the same cycle are kept.

``auto_shifts_o`` is the table of ``adapt_next_i.profile_b`` as it will stand after the cycle,
so the snapshot written in B holds the new entries. Outside B it equals that table. Its inputs
are flops of this unit and of ``lrp_regs`` and the snapshot and shot count flops, and it feeds
the snapshot flops of ``lrp_regs`` in the same cycle. ``state_o`` is the registered tables, so
an ADAPT_STATE read set up in B returns the tables before the boundary.

Timing
------

The unit alone was synthesized for the ASAP7 slow corner at 3.0 ns with the block's constraints
(``make synth SYNTH_TOP=lrp_adapt``): 6,819 cells and 652 registers, with a worst slack of
+136 ps by ideal clocks and +23 ps by the layout estimate. The worst path runs from
``boundary_buffer_i`` through the staged buffer's select and the apply to ``auto_shifts_o``, so
it is timed between the 900 ps input and output delays of the constraints. In the block it starts
at the buffer flop of ``lrp_shot`` and ends at the snapshot flops of ``lrp_regs`` behind their
shift select, and the block has not been synthesized with the unit yet.

Rules we fixed
--------------

- The saturated flag is the one on the channel end item, which is the flag that the channel's
  point records carry. A channel without echoes has no records but still has this flag.
- The apply limits a rise by the SHIFT_MAX of the committed bank. It equals the staged frame's
  own SHIFT_MAX, since the apply needs the staged frame's ID to be the seeded one and no
  seeding has happened since.
- Both tables are seeded at every seeding, whatever ADAPT the profiles have and whether the mode
  uses profile B.
- In COARSE or ZOOM mode every frame runs profile A, so a result of frame k - 1 meets an entry
  that frame k - 2's result has just moved, and it is dropped as stale. A channel's shift then
  moves at most every second frame.

Assertions
----------

- Items: every item of a frame is on one buffer, echoes and channel ends follow channel order,
  echoes come by index, a channel end's echo count matches its echoes, and no item of the
  boundary's buffer arrives in B.
- Staging: a result is staged only by an AUTO frame and at most once per buffer and channel
  between boundaries, and the buffer's results are clear after its boundary.
- Tables: they change only in B, and after a boundary without seeding every entry is within its
  profile's SHIFT_MAX.
- ``boundary_i`` and ``point_valid_i`` are never unknown after reset.

A cover point reaches the channel end of a flagged channel that an AUTO frame would otherwise
have staged.

Tests
-----

``dv/unit/adapt/model.py`` follows the AUTO state section frame by frame and writes a step
script: commits (ID, SHIFT_MAX of both profiles, SHOTS table), boundaries with the new frame's
snapshot and complete bits, point items and resets. Each boundary line carries the shifts that
``auto_shifts_o`` must show in B and both tables before and after it. The boundary of frame
k + 1 falls at a random place among the items of frame k, and two boundaries without items end
each run of frames so that the last results are applied.

The model draws each committed profile's ADAPT (AUTO, MANUAL or OFF), SHIFT_MAX, thresholds
around which it places the echoes (including the exact limits), and a mask with disabled
channels. Channels are dark (no echo), saturated or carry one to four echoes. A frame runs
profile B every second frame in INTERLEAVE settings. Frames miss a selected slot at some shifts
(complete bits clear below a random bound), and commits come with a new ID at random boundaries,
so stale, incomplete and older-ID results are all dropped in every run. AUTO frames run the
table's shifts and MANUAL frames the clamped SHOTS table. In a run of AUTO frames of one profile
a result often meets an entry that the frame before it has moved, and it is dropped as stale.

``tb_lrp_adapt`` checks ``auto_shifts_o`` and ``state_o`` in every boundary cycle, ``state_o``
in the cycle after each boundary and at random cycles between them, and ``state_o`` after each
reset. Between boundaries it drives ``boundary_buffer_i`` with the next boundary's buffer and a
random ``profile_b``. Items carry random values in the fields the unit must not read, and an
item of the other buffer can share the boundary cycle.

.. list-table::
   :header-rows: 1

   * - test
     - frames
     - settings
   * - ``adapt_seed1``
     - 2 runs of 60
     - new ID at 15% of boundaries, idle cycles
   * - ``adapt_seed2``
     - 2 runs of 60
     - new ID at 40% of boundaries, no idle cycles, every boundary beside an item if allowed
   * - ``adapt_seed3``
     - 4 runs of 30
     - new ID at 5% of boundaries, so most results meet the entry they ran

With ``--ue`` (``adapt_ue_seed4`` and ``adapt_ue_seed5``) a generator of its own flags about 15%
of the channels of each frame. Their echoes are drawn and withheld, their channel ends carry
``ue`` and an echo count of 0, and the model stages no result for them. The model fails unless
flagged channels hold entries of AUTO frames, saturated ones among them. A copy of
``lrp_adapt`` that staged their results failed ``adapt_ue_seed4`` with 4,908 errors in 215,936
checks (a deliberate test bug, applied to a copy only).

Each run makes about 120 boundaries and over 180,000 checks. With seed 1 the model applies
3,254 results and drops 281 as stale and 541 as incomplete, and 11 boundaries drop a buffer's
results for an older ID.

Proof
-----

The harness ``lrp_adapt_formal`` (``formal/adapt``) instantiates the unit and proves with
SymbiYosys that its tables follow a frame-level reference of the AUTO state section. It makes
the sequencer, the register file and the item stream itself:

- boundaries alternate buffers from buffer 0 and take a buffer only after its frame's last item;
- each boundary writes the buffer's snapshot and complete bits from free inputs, with the
  committed ID, and they hold until the buffer's next boundary;
- a commit, free in any cycle, takes a free 3-bit ID that is neither the committed one nor that
  of a valid snapshot, as Configuration IDs gives it, with free SHIFT_MAX and SHOTS values;
- items come for the oldest busy frame, channel by channel, each channel with zero to four
  echoes and a channel end, then the frame end, with free intensity, confidence, saturated and
  ``ue`` flags and free idle cycles. The reference stages nothing for a channel end with ``ue``
  set, and ``ue`` is free on echoes and frame ends too, where the unit must ignore it;
- ADAPT, thresholds, mask, shifts and complete bits of each frame, and the next frame's profile
  in every cycle, are free.

The properties are:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - property
     - statement
   * - ``TablesMatch``
     - ``state_o`` equals the reference tables in every cycle
   * - ``ShiftsMatch``
     - in B, ``auto_shifts_o`` equals the reference table of the next frame's profile after
       the seeding or apply
   * - ``AppliedTwoBack``
     - at a boundary without seeding an entry moves only by a result of its profile that the
       frame two boundaries back staged (by ghost frame numbers), so results are applied at
       the boundary two frames later and in frame order
   * - ``NeverOlderId``
     - at a boundary without seeding an entry moves only when the staged frame's ID is the ID
       of the last seeding
   * - ``StagedOnce``
     - the unit's staged results equal the reference's, which hold a frame's results from its
       items until the boundary that applies or drops them, so each is taken exactly once

The lemmas tie the seeding ID, the echo flags and the ghost frame numbers to the harness's
stream and buffer state, and bound the tables by SHIFT_MAX under the seeded ID. The proof is
unbounded, by k-induction at depth 2, and closes at 2 channels (``prove_ch2``, about 15 s) and
at the block's 64 channels (``prove_ch64``, about 35 s). The ``cover`` task reaches an apply of
profile B, an older-ID drop, a stale drop, a seeding over waiting results and a boundary beside
an item. The IDs are 3 bits wide in the harness, so they wrap and are reused within a few
commits. Every property and lemma is also a concurrent assertion, and ``adapt_formal_sim``
checks them with 8 channels over 400,000 cycles with two resets, together with the unit's own
assertions. It fails unless it sees applies, stale drops, older-ID drops, seedings over waiting
results and boundaries beside an item.

The proof leaves out the thresholds' arithmetic beyond the judgement of echo 0, which the
reference states in the same form, and everything outside the unit: that ``lrp_regs`` writes
``auto_shifts_o`` into AUTO snapshots, that ``lrp_shot`` and ``lrp_hist`` report complete bits
that match the shifts, and that the item stream keeps the order the harness makes.

Planted bugs
~~~~~~~~~~~~

``formal/adapt/plant.py`` applies each deliberate test bug below to a copy of the RTL in the
build folder, then runs ``prove_ch2``, the bounded task ``bmc`` (depth 16, from reset), the
proof's testbench with seed 1 and the unit testbench on the vectors of seed 1. These are
deliberate test bugs, never part of the product. It needs ``SIM`` set to the simulator command
of the make include in ``tools/``. Every bug fails the induction step, and the bounded run from
reset finds a real trace for each. Testbench cycles count from the start of reset.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 22 26 26 26

   * - bug
     - proof
     - proof testbench
     - unit testbench
   * - applies the results of the other buffer, the frame one back, at the next boundary
     - induction fails on ``AppliedTwoBack``, bmc on ``ShiftsMatch`` at step 6
     - ``ShiftsMatch`` fails at cycle 613
     - 54,257 errors
   * - applies results staged under an ID older than the last seeding
     - induction fails on ``NeverOlderId``, bmc on ``ShiftsMatch`` at step 5
     - ``NeverOlderId`` fails at cycle 49
     - 2,069 errors
   * - keeps a buffer's results after its boundary, so a later boundary applies them again
     - induction and bmc (step 6) fail on ``StagedOnce``
     - ``StagedOnce`` fails at cycle 50
     - 4,974 errors
   * - seeds only after reset, never on a new ID
     - induction fails on ``ShiftsMatch``, bmc on ``ShiftsMatch`` at step 2
     - ``ShiftsMatch`` fails at cycle 46
     - 142,308 errors
   * - stages a result for a channel end with ``ue`` set
     - induction fails on ``StagedOnce``, bmc on ``StagedOnce`` at step 3
     - ``StagedOnce`` fails at cycle 241
     - passes, because the vectors of seed 1 flag no channel (``adapt_ue_seed4`` fails with
       4,908 errors)
   * - applies a result whose frame ran another shift than the entry
     - induction fails on ``ShiftsMatch``, bmc on ``ShiftsMatch`` at step 6
     - ``ShiftsMatch`` fails at cycle 613
     - 4,666 errors
