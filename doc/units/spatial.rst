lrp_spatial
===========

``lrp_spatial`` sits between ``lrp_bgest`` and ``lrp_mf`` and filters each channel of a SPATIAL
frame with its grid neighbours, bin by bin, as the interface specification gives it (Processing,
Spatial filter). It takes one value beat per cycle and passes every beat and channel info on in
input order. A frame without SPATIAL passes in the same cycle, with ``ambient_var`` set to the
ambient level.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_spatial``
     - frame mode, input and issue counters, slot tags, output FIFO, pass-through multiplexers
   * - ``lrp_spatial_ring``
     - one ``lrp_ram_1r1w`` of ``Groups`` x 104 bits per slot, read selects and tap multiplexers
   * - ``lrp_spatial_grid``
     - the eight neighbours of a channel, their presence and ring slots, two instances
   * - ``lrp_spatial_sum``
     - gate compares and weighted sums of four bins, 7 stages
   * - ``lrp_spatial_info``
     - per-slot channel infos, gate levels, clamp flags and the order of the output infos
   * - ``lrp_spatial_gate``
     - gate level ``G`` of one channel through ``lrp_isqrt``
   * - ``lrp_spatial_level``
     - filtered ambient and variance levels and flags of one channel, one partial product per
       cycle

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``Channels``
     - 64
     - channels of a frame, which also sets the number of grid rows
   * - ``Groups``
     - 256
     - groups of four bins per channel, a power of two
   * - ``ColsLimit``
     - 8
     - widest grid the ring holds, so the ring has ``2 * ColsLimit + 3`` slots

A frame whose COLS exceeds ``ColsLimit`` is outside the unit's range, and an assertion fails on
it. With the block's parameters every COLS fits.

Frames
------

A frame's first beat decides its mode from ``snapshots_i[buffer].profile.spatial``. A frame
without SPATIAL connects the input to the output and ``in_ready_o`` to ``out_ready_i``, so it
adds no cycle. A SPATIAL frame is taken into the ring. The first beat of any frame waits while a
SPATIAL frame still holds the unit, which lasts until that frame's last info has been accepted.
A frame never shares the ring or the output with another, and the unit needs no frame tag beyond
an epoch bit.

The first beat is taken on ``out_ready_i`` in both modes. Its mode depends on its buffer field,
and a ready that depended on the payload would be unknown whenever an idle input carries an
unknown payload. The ring is empty at that point, so a SPATIAL frame loses nothing by it.

Every channel of a SPATIAL frame goes through the ring, filtered or not. A channel that is
disabled or windowed gets the identity weights (16, 0, 0) and no neighbours, which gives its
values back unchanged and never clamps. Its info passes with ``ambient_var`` equal to its ambient
level.

The frame's weights, gate factor, COLS and the filterable channels (enabled and coarse-binned)
are registered from the ring frame's snapshot one cycle after its buffer is known. Nothing reads
them before the first channel is complete.

The mode of every started frame enters a two-entry queue, and the infos take their route from
its head, which leaves with the frame's last info. An info of a frame without SPATIAL passes
straight through, and an info of the ring frame is stored in the slot of its channel. At most two
frames are open between the beats and the infos, because a buffer is reused only after its frame
is done, and a third frame's first beat waits while the queue is full. The two kinds of info are
never valid at the output in the same cycle, because the infos of one frame all arrive ahead of
the next frame's.

Ring and slot schedule
----------------------

Channel c is written into slot ``c mod (2 * ColsLimit + 3)``, group by group at the group's
address. Output channel c is issued with input channel ``c + COLS + 1``, at the same group in
the same cycle. Its centre and seven of its neighbours are read from their slots, and the eighth
neighbour ``c + COLS + 1`` (position SE) is the input beat itself. The write slot is therefore
not a read slot, and each slot RAM sees at most one read and one write per cycle.

Input channels 0 to COLS are only written. After the frame's last input beat, the remaining
COLS + 1 output channels are issued without input, one group per cycle, with SE absent. A slot
is rewritten by channel ``n`` only after output channel ``n - Slots + COLS + 1``, the last reader
of its old contents, has been issued, which the schedule gives whenever COLS is at most
``ColsLimit``.

Each slot keeps a tag in flops: valid, epoch, buffer, channel, windowed, complete and last in
frame. Every issue is checked against these tags (see Assertions).

Issue waits for the centre's gate level, which needs the centre's info. The info of channel c
normally arrives long before input channel ``c + COLS + 1`` starts. If it is late, the input
stalls.

Datapath
--------

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - issue
     - neighbour slots and presence of the output channel, RAM reads of the group
   * - 1
     - RAM words, input word registered as SE
   * - 2
     - nine taps selected from the slot words
   * - 3
     - limit ``2 x + G`` of every bin, 28 bits
   * - 4
     - 32 compares of a neighbour against its bin's limit, gated and absent values set to zero
   * - 5
     - pair sums of edges and corners, counts of absent edges and corners
   * - 6
     - edge sum E and corner sum K, per-bin centre weight ``w[i]`` of 12 bits
   * - 7
     - 24 partial products, each value split at bit 13, the largest 12 x 13 bits
   * - 8
     - low and high half sums of ``y``, with the rounding constant 8 in the low half
   * - 9
     - halves joined into ``(y + 8) >> 13``, 27 bits
   * - 10
     - clamp to ``2^26 - 1`` and into the output FIFO

The partial products and half sums stay below 26 bits. Every lane and half loads its own copy
of the weights so that no weight bit drives more than one multiplier (see Timing).

With no stall, a beat leaves 10 cycles after its issue, and a SPATIAL frame's last beat leaves
``(COLS + 1) * 256 + 10`` cycles after its last input beat.

Infos and levels
----------------

On arrival, an info is stored in its channel's slot and ``lrp_spatial_gate`` forms
``G = (g * s) >> 12`` with ``s`` from ``lrp_isqrt`` over 25 cycles and the product in two halves.
The unit takes the next info only when this is done, about 28 cycles later. An info also waits
while its slot still holds the info of channel ``n - Slots``, until the level of the last
channel that reads it has been accepted.

``lrp_spatial_level`` forms the output info of one channel at a time, in channel order, once the
infos of every channel it reads have arrived. For a filtered channel it forms ``W_c`` and the
squared weights, then runs 36 steps, one for each term, ambient half and squared-weight half.
Each step takes a 12 x 17-bit product for ``a'`` and one for ``a_v``, and adds both into
carry-save accumulators of 58 bits. The sums are then resolved in two 29-bit halves, shifted and
clamped. A filtered channel takes about 44 cycles, an unfiltered one a single cycle.

The saturated, pile-up clamped and ``ue`` flags of a filtered channel are its own ORed with those
of every present neighbour whose weight is nonzero. An unfiltered channel keeps its own flags,
and so does every channel of a frame without SPATIAL.

The clamp flags of a channel are collected as its beats leave the output, and a four-entry queue
holds one flag per finished channel. An output info waits for its channel's entry, so it never
leaves before the channel's last beat. A channel's last beat waits while the queue is full.

Flow control
------------

The ring, the sums and the output FIFO advance together while the two-entry FIFO has room, so no
stage depends on ``out_ready_i`` in the same cycle. Input beats are taken only when the pipeline
advances. In a frame without SPATIAL, ``in_ready_o`` follows ``out_ready_i`` and
``info_ready_o`` follows ``info_ready_i``.

Assertions
----------

- Handshakes: ``out_o`` and ``info_o`` hold while stalled, and the FIFO and the clamp queue never
  overflow.
- Order at the ports: the input, the output beats and the output infos each follow channel 0 to
  the last and group 0 to ``Groups - 1``, with the channel and frame ends in place.
- Issue in step: a streamed issue has the input's group and is exactly COLS + 1 channels behind
  the input, and the write slot is never read.
- Slot ownership: a slot is never rewritten while its channel still has a pending read in the
  frame (``SlotNotOverwritten``), and an info never replaces one that a level still needs
  (``InfoSlotFree``).
- Frame separation: at every issue the centre slot and every slot read for a present neighbour
  hold the same frame's (epoch and buffer) expected channel, complete, and the SE beat is the
  input's expected channel and group (``ReadsOwnFrame``). Levels read only infos of their own
  frame's expected channels (``LevelReadsOwnFrame``).
- Infos: an output info leaves only behind its channel's last beat (``InfoAfterItsBeats``), the
  queued mode of an info matches its buffer's snapshot, and the pass-through and ring infos are
  never valid together.
- Outputs, their valids and both readies are never unknown after reset.
- Identity weights never clamp, and the unit's own stages stay within the 16 cycles that the
  specification allows.

The issue checks, the slot ownership check and the output order also have immediate forms under
``FORMAL`` for a proof. Cover points reach a drain issue, a gated bin, a clamped value, COLS 1
and 8, a stalled input, a stalled output and a frame without SPATIAL after a SPATIAL one. Two
more reach a ``ue`` flag taken from a neighbour and a flagged present neighbour of zero weight
that leaves the centre clear.

Tests
-----

With ``--ue`` the model flags about 12% of the channels and adds four SPATIAL frames: COLS 8
with a zero edge weight, COLS 8 with a zero corner weight and some windowed channels, COLS 4
with a zero centre weight and COLS 1. It fails unless some channel takes the flag from a
neighbour, some flagged present neighbour has a zero weight and some flagged neighbour is
absent. Without the option every ``ue`` is clear, and the other vectors are as before.
``spatial_ue_bp1``, ``spatial_ue_fullrate`` and ``spatial_ue_reset`` run them. The following
deliberate test bugs were applied to copies of ``lrp_spatial_level`` only, and both failed
``spatial_ue_bp1``:

.. list-table::
   :header-rows: 1

   * - fault
     - errors in 1,042,874 checks
   * - the centre keeps only its own flag
     - 172
   * - the flag also spreads from present neighbours of zero weight
     - 22

Timing
------

The unit alone was synthesized for the ASAP7 slow corner at 3.0 ns with the block's constraints
(``make synth SYNTH_TOP=lrp_spatial``). The unbuffered figure is the worst slack with ideal
clocks and fan-out wires, and the estimate adds wires, clock tree and port buffers. Each design
has the 76 register-file macros of the ring.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - registers
     - worst slack, unbuffered
     - worst slack, estimate
   * - weights shared by the lanes, output select from the input's snapshot
     - 46,751
     - 7,828
     - +151 ps
     - +54 ps
   * - weights copied per lane and half, output select from a flop
     - 47,476
     - 7,946
     - +318 ps
     - +324 ps

In the first design a weight flop drove 74 multiplier inputs through its fan-out tree. A first
build with the copied weights then had its worst path from the input buffer field through the
SPATIAL select of the snapshot to every output bit (+123 ps by the estimate), which the select
from ``ring_busy_q`` removed. The worst path by ideal clocks is now the 12 x 17-bit product of
the level unit, and by the estimate the path from the FIFO count to ``in_ready_o``.

A frame without SPATIAL passes ``in_i`` to ``out_o`` and ``out_ready_i`` to ``in_ready_o``
without a register. In the block these paths join the output FIFO of ``lrp_bgest`` to the first
stage of ``lrp_mf``, and the unit's synthesis times them only against the port delays of the
constraints.

Proof
-----

We prove the ring's order and slot schedule with SymbiYosys at reduced sizes. The harness
``lrp_spatial_formal`` (``formal/spatial``) instantiates the unit with 16 channels and 4 groups
per channel, in two tasks of ``make formal``: ``ColsLimit`` 2 (7 slots) and ``ColsLimit`` 4 (11
slots). COLS is free per buffer up to ``ColsLimit``, so the tasks take COLS 1, 2 and 4, and COLS 4
fills the larger ring exactly. Both sides of both streams stall freely, and values, ambient
levels, flags, weights, gate factor, channel mask and window bits are free. The proof is
unbounded, by k-induction at depth 3.

The harness makes the beat and info headers from its own counters, so the input is in order by
construction. It keeps the contract of the background unit and of the buffers:

- beats and infos are held until taken,
- every frame has all 16 channels of 4 groups,
- an info comes only after its channel's last beat was taken,
- a frame starts only on a buffer that no frame in the unit uses, and a buffer's settings hold
  from the cycle its first beat is offered until its last beat and last info have left.

The properties are:

- Order. Each output beat carries the next buffer, channel and group of the input sequence, with
  the channel and frame ends in place, and only while a beat is in the unit. No beat is
  duplicated, dropped or reordered. Output infos follow in channel order, each after its
  channel's last beat. A stalled output keeps its header, and a frame's first beat is taken only
  after every beat of the frames before it has left.
- Issue. Each issue is the next group of the ring frame, with the presence and filtered bits that
  the harness works out from the rows and columns of the frame's COLS, mask and windows.
- Slot tags. At every issue the centre slot and the slot of every present neighbour hold, by the
  unit's tags, a valid and complete channel of the current epoch and buffer, and it is the
  neighbour expected. The SE neighbour is the input beat of the same group.
- Slot reuse. A write of group g into a slot that holds channel c of the same frame comes only
  after output channel c + COLS + 1, the last reader of c, has issued group g in an earlier
  cycle.
- Data. One word (channel and group), chosen by the solver and held, is recorded as it enters.
  Every tap that stands for it, centre or present neighbour, returns it unchanged two pipeline
  steps after its issue.

The unit's own immediate assertions under ``FORMAL`` are proved with them. The induction needs
lemmas that tie the unit's mode and position registers, slot tags, mode queue, the tags in the
ring stages, the sums and the output FIFO, and the watched word in the RAM and the read stage to
the stream positions the harness counts. Every property and lemma is also a concurrent assertion,
and the testbench ``spatial_formal_sim`` checks them in the simulator at the same sizes with
``ColsLimit`` 4. It runs 2,000 frames, about 70% of them SPATIAL with COLS 1, 2 and 4, with the
real info unit and random stalls on every handshake whose rates change every few hundred cycles.

The proof leaves out the following.

- The info unit (``lrp_spatial_info`` with the gate and level units) is cut at its ports. The
  proof assumes what the ring needs from it: the ring ends exactly with the accepted last ring
  info, a ring info is the next channel's, comes after that channel's info arrived and its last
  beat left, and holds while stalled, ``info_ready_o`` of the ring is raised only while the ring
  is busy, and the clamp queue becomes full only after a push. The testbench checks these as
  assertions on the real info unit. Gate levels, ambient and variance levels, flags and the
  levels' slot schedule are not proved.
- The arithmetic of ``lrp_spatial_sum`` is outside the proof. Values are followed up to the nine
  taps into the sums, and only the tags go on through the sum stages and the output FIFO. The
  output values, and their hold while stalled, are checked in simulation only.
- Liveness is not proved. A beat that never leaves would only stop the testbench on its watchdog.
- COLS 8 and the block's sizes (64 channels, 256 groups, 19 slots) are not proved. The lemmas
  rely on a frame having more channels than the ring has slots, which holds at both sizes.
