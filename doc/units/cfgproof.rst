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

- The proof is on the register file alone. A proof over ``lrp_regs``, ``lrp_shot`` and
  ``lrp_ingress`` together, with every shot, tagged event and close token checked against its
  frame's snapshot, has not been built. That the sequencer, the histogram and the processing
  units read only their buffer's snapshot is a property of their wiring at the top level and is
  not proved here.
- Free inputs include sequences that the rest of the chip never produces (a boundary without a
  committed configuration, a frame completion for an idle buffer). The properties hold for
  those as well. APB transfers follow the bus protocol.
