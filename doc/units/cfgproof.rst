Frame configuration proof
=========================

A frame's acquisition and processing read only the snapshot of its buffer, and the register file
writes that snapshot from the committed bank at the frame's boundary. We prove on the whole
``lrp_regs`` that a frame therefore runs under exactly one configuration. The harness
``lrp_cfg_formal`` leaves every input of the unit free: the APB signals, ``boundary_i`` and its
buffer, the zoom windows, the counter events, the frame completions and the DMA load results.
The APB signals keep the bus protocol, because the unit samples a transfer in its setup cycle
and acts on it at completion: ``penable`` is high exactly in the access cycles, and address,
direction, data and strobes hold from the setup cycle until ``pready``. Reset is asserted in the
first cycle and released for the rest of the trace. The unit has no size parameters, so the
proof runs at the full sizes of the design (64 channels, four kernels, two buffers).

Properties
----------

The harness keeps a copy of the previous cycle and checks every cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - property
     - statement
   * - snapshot held
     - ``snapshots_o[b]`` differs from the previous cycle only if that cycle had ``boundary_i``
       with ``boundary_buffer_i == b``
   * - snapshot taken
     - after a boundary, the snapshot of its buffer equals ``next_snapshot_o`` of the boundary
       cycle
   * - snapshot ID
     - after a boundary, the snapshot's ``cfg_id`` equals the committed ID at the start of the
       boundary cycle
   * - accepted on completion
     - the bank accepts a commit only in a cycle in which a commit write completes on the bus
       (``COMMIT`` written with bit 0 set, all strobes, ``pready`` high)
   * - committed held
     - the committed bank and its ID change only in the cycle after an accepted commit
   * - committed from shadow
     - an accepted commit loads the shadow of its cycle and an ID that differs from the
       replaced one

The commit is decoded from the bus in its completion cycle. The committed bank, its ID, the
shadow and the bank's verdict are read from inside ``lrp_regs_bank`` by hierarchical reference,
because the unit does not export them. Two lemmas tie the unit's sampled transfer to the bus:
a transfer is pending in the unit exactly while one is in progress on the bus, and the pending
transfer is a commit exactly when the held bus signals decode to one.

Results
-------

.. list-table:: Proof tasks
   :header-rows: 1

   * - task
     - method
     - depth
     - result
   * - ``prove``
     - k-induction, Bitwuzla
     - 2
     - pass, unbounded
   * - ``cover``
     - bounded cover, Yices
     - 16
     - reached at step 11

The properties compare one cycle with the next, so with the two lemmas on the sampled transfer
they are inductive at a depth of 2, and the ``prove`` task holds for traces of any length. With
Yices the induction step was still open after five minutes, so the ``prove`` task uses
Bitwuzla, which closes it in about two minutes. The cover reaches a commit that the bank decides
in the same cycle as a boundary at step 11, which shows that commits and boundaries both occur
in the proof's traces. With legal APB transfers an accepted commit needs several profile writes
and eight wait states first, and a cover of an accepted commit in a boundary cycle was still
open at step 24 after three minutes. The testbench checks accepted commits and boundaries that
change their buffer's ID instead.

We applied three deliberate test bugs to copies of ``lrp_regs_bank`` and ran the ``prove`` task
and the testbench on each. This was done before the unit sampled APB transfers in their setup
cycle, and has not been repeated since. For every bug the induction step fails on the listed property (the task ends undecided,
which the proof runner counts as a failure), and the testbench fails on the same property from
reset. The base case at a depth of 2 is too short to reach a commit, so it passes for all three.

.. list-table:: Planted bugs
   :header-rows: 1

   * - bug
     - failing property
   * - a refused commit also loads the committed bank
     - committed held
   * - a boundary also updates the frame number of the other buffer's snapshot
     - snapshot held
   * - the snapshot takes the ID committed in the boundary cycle
     - snapshot ID

Simulation testbench
--------------------

``tb_lrp_cfg_formal`` states the same properties as concurrent assertions on ``lrp_regs`` and
drives 100,000 cycles of random traffic. Like the proof, it keeps to legal APB transfers.
Unlike the proof, it also keeps to the other contracts that the unit's own assertions check:
boundaries only with a committed configuration and on a buffer with no frame in flight, frame
completions only for a started frame, and load results only while a load waits. The traffic mixes valid and invalid profile words, mode and
kernel writes, calibration writes, commits (some refused, some with partial strobes), DMA and
interrupt writes, and reads and erroneous accesses anywhere in the map. The test fails unless it
sees boundaries, boundaries with a new ID and at least two accepted commits.

``make formal`` runs both proof tasks with the other proofs. The testbench runs in the simulator
from the file list ``formal/cfg/sim.f`` with seed 1 and ends with
``PASS tb_lrp_cfg_formal <n> checks``.

Limits
------

- The proof is on the register file alone. The sequencer and the ingress are covered by the
  proof across the three units below. That the histogram and the processing units read only
  their buffer's snapshot is a property of their wiring at the top level and is not proved.
- Free inputs include sequences that the rest of the chip never produces (a boundary without a
  committed configuration, a frame completion for an idle buffer). The properties hold for
  those as well. APB transfers follow the bus protocol.

Proof across the register file, sequencer and ingress
-----------------------------------------------------

The harness ``lrp_cfgchain_formal`` connects ``lrp_regs``, ``lrp_shot`` and ``lrp_ingress`` as
``lrp_top`` does, and checks on the pins between them that every shot, gate, slot, histogram
update and close of a frame follows the snapshot that the register file wrote at the frame's
boundary. The APB signals are free within the bus protocol, as in the proof above, so commits
complete in any cycle, the boundary cycle included. The TDC marker and the four event lanes are
free without the TDC contract, because the ingress counts and drops input that breaks it. The
histogram is replaced by a model of its buffer states: a buffer accumulates from its boundary,
drains from its ingress close, moves to processing at a free input, and is free in the cycle
after a frame done, which comes only for a buffer in processing. The zoom windows, the AUTO
shifts (``auto_shifts_i``), the AUTO state tables (``adapt_state_i``), the histogram counts and
the DMA inputs of the register file are free. The shifts of an AUTO frame can therefore take
any value in any boundary cycle. Reset is asserted in the first cycle only.

.. list-table:: Sizes
   :header-rows: 1

   * - setting
     - proof
     - design
   * - shortest frame accepted by validation (shots times the shortest interval)
     - 4 cycles, or 4 + (COLS + 1) * 256 with SPATIAL
     - 17,000 cycles, or 17,000 + (COLS + 1) * 256 with SPATIAL
   * - eye-safety window and ring of fire times
     - 8 cycles, 4 entries
     - 333,500 cycles, 1,024 entries
   * - channels, lanes, bins, configuration ID, buffers
     - full size
     - 64, 4, 1,024, 8 bits, 2

The register file has no size parameters, so the harness sets the frame-length limit of its
validation stage with a ``defparam``. The spatial filter's term is added to that limit
unchanged. No property depends on that limit or on the limiter's answer, and a lower limit only
lets more commits through. The proof runs at the full channel count, since the properties cost
no more with it.

Properties
~~~~~~~~~~

The checker ``lrp_cfgchain_check`` keeps its own record of the frames from the boundary pins:
the buffer of the running frame, the ID committed at the start of each buffer's latest boundary
cycle (``next_snapshot_o.cfg_id``), each buffer's phase (running, closing in the ingress,
closed), the slots seen on the sequencer's counter port, and the latest trigger with the gate
fields of its frame. A trigger in a boundary cycle takes its profile and shifts from
``next_snapshot_o``, which the register file writes in that cycle, and every later cycle reads
the snapshot of the buffer. The checker counts the slot index itself from the counter port, so
the level of a slot (bit s set when the index is a multiple of 2^s), the channels that a slot
selects and the eight shot counts and missed flags of a frame come from its own bookkeeping and
the trigger pin, not from the sequencer's registers. A fired shot is in the ingress from two cycles after its trigger up to the cycle after
its shot close leaves the sequencer, and its events leave the lanes four cycles after they are
attributed.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - property
     - statement
   * - snapshot ID
     - from a buffer's first boundary, its snapshot carries the ID of that buffer's latest frame
   * - boundary
     - only on a FREE buffer, alternating from buffer 0, and only after the sequencer close of
       the previous frame
   * - shot tag
     - every trigger carries the buffer and ID of the running frame and the index of its slot,
       which is below the frame's ``shots``
   * - slots
     - every slot is counted for the running frame's buffer, no frame has more slots than its
       snapshot's ``shots``, and consecutive slots are ``period_cyc`` apart, within plus or
       minus ``dither_amplitude`` when dither is on
   * - gates
     - in every cycle ``spad_gate_o`` is the frame's channel mask, restricted to the channels
       whose shift in the frame's snapshot selects the trigger's slot, from T + ``spad_on_cyc``
       to T + ``spad_off_cyc`` - 1 after each trigger T, and zero otherwise
   * - shot levels
     - ``shot_counts_o.fired`` bit 0 is the trigger of the previous cycle, and the whole vector
       is the level of that slot's index when it fired and zero otherwise
   * - sequencer close
     - comes ``spad_off_cyc + tdc_bound_cyc`` cycles after the frame's last slot, after exactly
       ``shots`` slots, with the frame's buffer and the number of triggers of the frame
   * - frame shot counts
     - the sequencer close carries, for every s of 0 to 7, the number of triggers of the frame
       whose slot index is a multiple of 2^s, and a complete bit that is set exactly when no
       such slot of the frame was refused
   * - ingress close
     - comes six cycles after the sequencer close with the same contents, and exactly then,
       while the buffer's snapshot still carries the frame's ID
   * - histogram update
     - carries the buffer and ID of the shot that was open when its event was attributed, that
       ID is its buffer's frame ID, its frame has not closed in the ingress, and its channel is
       enabled in the snapshot's mask
   * - update selected
     - the shift of the update's channel in the snapshot of its buffer selects the slot of the
       shot that was open when its event was attributed

Lemmas
~~~~~~

The properties are proved by k-induction with lemmas that read the units' state by
hierarchical reference.

- Register file: the sampled APB transfer (as in the proof above), the validation stages that
  agree with the held shadow while a commit waits, the committed bank and every snapshot in use
  holding a profile that can run (nonzero ``shots``, ``spad_on_cyc`` below ``spad_off_cyc``,
  and ``spad_off_cyc + tdc_bound_cyc`` below the shortest interval), and the registered profile
  select. Only the validation fields that decide those three conditions and the field range are
  tied to the shadow. With the whole stages tied to it, partial products included, the
  induction step was still open after five minutes at a depth of 3 and after four minutes at a
  depth of 2.
- Sequencer: the frame copy equals the snapshot of its buffer, shifts included, and the slot
  index, the eight shot counts and missed flags, the last flag, base interval, dither, down
  counter, age counter, close flag and fired flag agree with the checker's counts since the
  latest slot. The registered level of the next slot is the level of the slot index, and the
  level of the latest slot is that of the index less one.
- Ingress: at most one shot waits or is open, and it is the latest trigger, with the low bits
  of its slot index. The pushed shot and the shot close follow the trigger's age, every lane
  stage carries the tag of its attribution cycle, the delay stage's channel enable is the mask
  bit AND the selection of the tag's slot by the snapshot's shift, the close pipeline equals the
  checker's copy, and no tag of a frame is in flight once its close has passed the lanes.
- Latest trigger: its slot index is the sequencer's slot index less one, and the gates it
  opens are the channels of the frame's mask that its slot selects.
- Checker and buffer model: the phases, the buffer states and the latest trigger agree.

Results
~~~~~~~

.. list-table:: Proof tasks
   :header-rows: 1

   * - task
     - method
     - depth
     - result
   * - ``prove``
     - k-induction, Bitwuzla
     - 2
     - pass, unbounded
   * - ``cover``
     - bounded cover, Bitwuzla, APB limited as below
     - 44
     - all four reached, by step 36

The induction holds for traces of any length, so no depth has to cover a frame. The new
properties (gates with slot selection, shot levels, frame shot counts and update selected)
are proved at the same depth of 2. The base case
at a depth of 2 checks the first cycles after reset, and the induction step starts from any
state that meets the properties and lemmas. Every assumption of the harness can be met in every
state (an idle bus, a held transfer and no frame done are always allowed), so no trace is cut
short by the environment and the proof cannot pass by excluding traces. ``make formal`` runs
the ``prove`` task. With the slot selection and the shot counts per shift it passed at the same
depth of 2, run with ``sby -f lrp_cfgchain.sby prove`` beside other jobs, in 93 to 124 s over
three runs, the last against the register file with the ports of adaptive shot counts. Before
that extension it took 76 s through the proof runner on its own and 101 s beside another solver
run.

The ``cover`` task is not part of ``make formal``, because it needs more than 30 steps from
reset. An accepted commit alone needs seven profile writes and the eight wait states of the
commit. It runs with ``sby -f lrp_cfgchain.sby cover`` and limits the APB master to full-strobe
writes of profile A, MODE, CTRL and COMMIT, which shortens the search but not the traces. It
reached a boundary of a second frame at step 31, an ingress close at step 34, a histogram update
at step 35 and a boundary in the cycle of an accepted commit at step 36, in 26 minutes. The
traces show that frames, updates and commits in the boundary cycle all occur under the
harness's assumptions. Run again on 2026-12-21 with the slot selection, the gates and the shot
counts in the units, it reached the same four covers at the same steps, in 63 minutes on a
loaded machine. A frame with a nonzero shift needs at least 16 shots under validation, so no cover of
such a frame was attempted.

Planted bugs
~~~~~~~~~~~~

``formal/cfgchain/plant.py`` applies each deliberate test bug below to a copy of the RTL in the
build folder, runs the ``prove`` task and the testbench with seed 1 on it, and reports the
first failure of each (``make formal-bugs``). These are deliberate test bugs, never part of
the product. An induction step that fails is undecided for the proof runner and fails the
target. The base case at a depth of 2 is too short to reach a boundary, so for every bug the
failure is in the induction step, two cycles after a state that meets the properties and
lemmas. The testbench counts cycles from the start of reset. The script copies
``formal/common`` with the harness, because the testbench includes its APB master from there.

All seven bugs were run with ``formal/cfgchain/plant.py`` against the harness with slot
selection, each proof in 106 to 186 s, and each was caught by both. Before the extension, a
bounded run from reset in bmc mode with the cover task's APB limits failed at step 28 on
snapshot ID for the late snapshot, after 9 minutes. That run has not been repeated.

.. list-table:: Deliberate test bugs
   :header-rows: 1
   :widths: 30 30 40

   * - bug
     - proof
     - testbench
   * - ``lrp_shot`` tags shots with the committed ID (``next_snapshot_i.cfg_id``) instead of
       the frame's copy
     - induction fails on shot tag
     - shot tag fails at cycle 100
   * - ``lrp_regs_bank`` writes the snapshot one cycle after the boundary
     - induction fails on the lemma for the sequencer's frame copy
     - slots fails at cycle 85, since the stale snapshot of the first frame has no shots
   * - ``lrp_regs_bank`` derives the first gates of a boundary from the old profile when a
       commit is accepted in the cycle before it
     - induction fails on gates
     - gates fails at cycle 108,004
   * - ``lrp_ingress`` gives the lanes the snapshot of the next boundary's buffer instead of
       the event's
     - induction fails on the lemma for the lanes' channel enable
     - histogram update fails at cycle 2,673
   * - ``lrp_shot`` selects the gated channels by the shifts of ``next_snapshot_i`` instead of
       the frame's copy
     - induction fails on gates
     - gates fails at cycle 3,322
   * - ``lrp_shot`` counts a fired slot by the level of the slot after it
     - induction fails on the lemma for the sequencer's shot counts
     - shot levels fails at cycle 85
   * - ``lrp_ingress`` gives the lanes slot 0 for every shot
     - induction fails on the lemma for the lane entry's tag
     - update selected fails at cycle 3,447

Simulation testbench
~~~~~~~~~~~~~~~~~~~~

``tb_lrp_cfgchain`` connects the same checker to the three units with the same sizes, where every
property is a concurrent assertion, and drives 200,000 cycles of random traffic. The APB master
writes short profiles (4 to 8 shots, periods of 12 to 21 cycles with dither up to 2), mode,
window and control words, and commits in 22% of its transfers, some refused, along with reads
and erroneous accesses. Most fired shots get a marker one to three cycles later. Each lane
carries an event in a third of the cycles, mostly on channels 0 and 1, and stray markers come
now and then. The buffer model is the proof's with random drain and processing times.
A cycle watchdog stops the run at 400,000 cycles. The test fails on any assertion, and unless
it sees at least 100 boundaries, 100 accepted commits, 100 ingress closes, a histogram update
and a commit accepted in a boundary cycle. ``cfgchain_sim_seed1`` and ``cfgchain_sim_seed2``
run it from ``formal/cfgchain/sim.f``. The SPATIAL word is drawn at random, so half the profiles
filter, and a short profile that filters always fails FRAME_SHORT. That refuses about half of
the commits that would otherwise pass.

Adaptive shot counts need at least 16 selected slots, so a third of the SHOTS words are 16 to
65. The ADAPT word draws OFF, MANUAL or AUTO with SHIFT_MAX of 0 to 2 and marks that AUTO
accepts, the calibration writes go to the SHOTS table half of the time, and ``auto_shifts_i``
and ``adapt_state_i`` take new random values in every cycle. The run also fails unless it sees
at least 10 boundaries with a nonzero shift, a trigger whose slot leaves an enabled channel
unselected, and an update on a channel with a nonzero shift.

.. list-table:: Simulation runs (``make test-unit TESTS="cfgchain_sim_seed1 cfgchain_sim_seed2"``)
   :header-rows: 1

   * - seed
     - boundaries
     - in the cycle of an accepted commit
     - accepted commits
     - triggers
     - updates
     - boundaries with a shift
     - triggers with unselected channels
     - updates with a shift
   * - 1
     - 995
     - 2
     - 1,725
     - 11,819
     - 13,849
     - 80
     - 2,976
     - 876
   * - 2
     - 1,033
     - 6
     - 1,322
     - 11,762
     - 16,211
     - 85
     - 2,861
     - 2,162

The longer frames halved the boundaries of a run compared with the short profiles alone, and
with them the boundaries that meet an accepted commit. Each run takes about 6 s.

Limits
~~~~~~

- Only the channel mask and the slot selection of an update are checked against the snapshot.
  Whether its bin follows the event's delay, the event gate and the zoom windows is left to the
  ingress unit tests.
- The gated count of an event on an unselected slot is not checked here, only that it makes no
  update. The ingress unit tests check the count.
- The histogram is a model of its buffer states. The readout and the processing units are not
  part of the proof.
- The pre-window counts of the ingress are not checked.
- The lemmas read internal state by name, so renaming a register of the three units breaks the
  harness.
