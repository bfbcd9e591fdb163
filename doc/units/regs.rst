lrp_regs
========

``lrp_regs`` is the APB4 slave of the block. It holds the four configuration copies, validates
and commits the shadow bank, writes a frame's snapshot at its boundary, keeps the interrupt,
counter, last-frame and last-dump registers, and stages DMA descriptors and the histogram
stream's dump format for ``lrp_out``. For adaptive shot counts it also chooses each frame's
shifts, gives ``lrp_adapt`` what it needs of the committed bank, and reads back the AUTO state
tables that ``lrp_adapt`` keeps. Every register is a flop, so no RAM wrapper is used.

Structure
---------

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``lrp_regs``
     - APB decode, PSLVERR and PREADY, COMMIT wait states, CTRL, SAFETY_CAP, interrupts,
       ADAPT_STATE read-back, ECC_STATUS, ECC_UE_CAPTURE and ECC_INJECT
   * - ``lrp_regs_bank``
     - shadow and committed banks, calibration access, ID allocation, snapshots, next snapshot
   * - ``lrp_regs_validate``
     - the commit checks of both profiles, five stages
   * - ``lrp_regs_counters``
     - per-buffer frame counters and flags, the eight per-shift shot counts, the per-frame CE and
       UE counts, last-frame latch and hold set, last-dump set, global counters with
       ECC_CE_COUNT and ECC_UE_COUNT
   * - ``lrp_regs_dma``
     - DMA_CTRL, bases, descriptor staging with FORMAT, the descriptor beats, DMA_STATUS
   * - ``lrp_regs_pkg``
     - word addresses, access kinds, profile word packing, shift table words, saturating adds

Each unit decodes its own words from the setup-phase word address and returns zero for words it
does not own, so the read data is the OR of five small multiplexers (the four units and the
ADAPT_STATE read-back), registered into PRDATA.

APB transfers
-------------

A transfer is sampled in the first cycle in which PSEL is high and no transfer is pending. That
is its setup phase, or its first access cycle when the setup fell into reset. The sample
registers the word address, the direction, the write data, the PSLVERR decision and whether it
is a commit, and it registers the read data and PREADY for the next cycle. PREADY, PSLVERR and
PRDATA are therefore flop outputs, and a read returns the state of its setup cycle.

Writes, W1C clears, COUNTER_CLEAR and the commit act in the completion cycle from the sampled
registers, so the write decode no longer starts at ``paddr_i``. The read path runs from
``paddr_i`` through one decode and the unit multiplexers into the PRDATA flops. The calibration
entry is read combinationally from ``CAL_ADDR``, because a transfer set up right after a
CAL_DATA write must see the moved index.

A COMMIT write with bit 0 set and a full strobe holds PREADY low for ``CommitCycles`` (8)
access cycles and completes in the ninth. The shadow bank cannot change during the wait,
because the bus is held.

PREADY resets to low, so it is low while the synchronized reset is active. A transfer set up in
the last reset cycle is sampled in the first cycle after release and completes in the second,
with one wait state. A flop cannot answer in the first cycle after release, because every flop
of the unit is still held by the reset at that clock edge.

``lrp_regs`` also gives the sequencer two values one cycle ahead. ``enable_next_o`` is CTRL.ENABLE
as it will stand in the next cycle, with a CTRL write completing now applied.
``first_gates_next_o`` is the channel mask of the next frame's profile when its spad_on is 0,
else zero, taken from the shadow profile A when a commit is accepted in this cycle. An accepted
commit restarts the INTERLEAVE alternation, so the first frame after it always runs profile A.

Commit
------

``lrp_regs_validate`` runs freely on the shadow bank and has its result five cycles after the
shadow last changed, well inside the eight wait states. The stages are:

1. single compares per profile (the two dead times, the zero weights of a SPATIAL profile and
   the three ADAPT checks among them), the minimum period, the window limit
   ``range_end - (512 << zoom_shift)`` and the processing time P;
2. two 16 x 8 products of ``shots`` with the bytes of the minimum period, the slot check and
   128 window compares per profile;
3. the sum of the two products and the OR of the window compares;
4. the failing-code vector per profile, codes 1 to 15, with the compare of the product against P;
5. the lowest code of profile A, else of profile B, registered.

We split the product because a whole 16 x 16 product in one stage was the slowest path of the
block in the unbuffered report of ``make synth``.

The ADAPT checks need no divider. ``ceil(shots / 2^SHIFT_MAX) < 16`` holds exactly when
``shots <= 15 << SHIFT_MAX``, and the right side is at most 1,920, so code 14 is one 16-bit
compare against a shifted constant. Code 15 compares INT_HIGH with ``INT_LOW << 2`` at 18 bits,
so an INT_LOW above 16,383 always fails it, and CONF_HIGH with the K field of the same profile.
An ADAPT of 3 joins the FIELD_RANGE compares.

Choosing P takes no arithmetic. It is 17,000 cycles, or for a profile that filters one of four constants
picked by COLS of the shadow MODE (17,512, 17,768, 18,280 and 19,304 cycles for 1, 2, 4 and 8
columns). In INTERLEAVE both profiles take the filter's value when either sets SPATIAL. The
selected P travels with the stages and is compared with the whole 32-bit product, so no bit of
either side is dropped.

The new ID is taken in the completion cycle from four candidates, ``last + 1`` to ``last + 4``.
At most three IDs are excluded (the committed bank and two snapshots), so one of the four is
always free. The exclusion uses the snapshots as they stand in that cycle.

Snapshots
---------

``next_snapshot_o`` is formed from registers and from ``auto_windows_i`` only. The profile
select comes from the INTERLEAVE phase, and the kernel meta and taps are indexed by the selected
profile's kernel. ``next_profile_o`` and ``next_binning_o`` do not depend on ``auto_windows_i``.
The profile select and the selected profile are registers, loaded from the next committed bank
and the next phase, so no select with a fan-out of hundreds sits in front of the snapshots or the
sequencer's dither.
The incremented frame number is kept as a net of its own, so the boundary only selects it and
never enters the carry chain.

The shifts of ``next_snapshot_o`` follow the ADAPT field of the selected profile. OFF gives
zero for every channel, MANUAL gives ``min(SHOTS[c], SHIFT_MAX)`` from the committed SHOTS table,
and AUTO passes ``auto_shifts_i`` through. The clamp is 64 three-bit compares on registers, and
AUTO adds one multiplexer behind ``auto_shifts_i``, which ``lrp_adapt`` makes valid in the
boundary cycle. ADAPT 3 selects zero shifts, but no frame runs with it, because validation
refuses it.

``adapt_next_o`` is driven from flops only: the committed ID, the registered profile select of
the next frame, SHIFT_MAX of both committed profiles and the committed SHOTS table.
``lrp_adapt`` derives ``auto_shifts_i`` from it combinationally, so a path from ``auto_shifts_i``
back into ``adapt_next_o`` would close a loop. The ``regs_pins`` check asserts that no input
reaches ``adapt_next_o`` without a flop, and that ``auto_shifts_i`` and ``auto_windows_i`` are
the only inputs that reach ``next_snapshot_o`` without one.

.. list-table:: Ports for adaptive shot counts
   :header-rows: 1
   :widths: 22 8 22 48

   * - port
     - dir
     - type
     - use
   * - ``adapt_next_o``
     - out
     - ``adapt_next_t``
     - committed ID, ``profile_b`` of the next frame, SHIFT_MAX of profiles A and B, committed
       SHOTS table
   * - ``auto_shifts_i``
     - in
     - ``shift_table_t``
     - shifts of an AUTO frame, read in the boundary cycle only
   * - ``adapt_state_i``
     - in
     - ``shift_table_t [1:0]``
     - the AUTO state tables, index 0 for profile A, read by ADAPT_STATE_A and ADAPT_STATE_B

The registers of the feature are held as follows.

.. list-table:: Registers for adaptive shot counts
   :header-rows: 1
   :widths: 30 24 46

   * - register
     - held in
     - read path
   * - ADAPT and MARKS (profile words 14 and 15)
     - ``profile_t`` of the shadow, committed bank and snapshots
     - ``profile_word`` of ``lrp_regs_pkg``, for profiles A and B and RUN_PROFILE
   * - SHOTS (calibration table 3)
     - ``cfg_bank_t.shots_table``, shadow and committed
     - CAL_DATA from the shadow, bits 2:0
   * - LF_SHIFT_SHOTS 0 to 3
     - ``frame_counters_t.fired`` per buffer, in the latch and in the hold set
     - ``lrp_regs_counters``, from the hold set
   * - ADAPT_STATE_A and ADAPT_STATE_B 0 to 7
     - ``lrp_adapt``
     - ``lrp_regs``, from ``adapt_state_i``, eight 3-bit fields per word

At a boundary the snapshot of ``boundary_buffer_i`` is written, the frame number advances, the
INTERLEAVE phase toggles and the selected profile's dump count advances. Each profile has a
down counter that is zero on a dump frame and reloads with ``dump_interval - 1``. An accepted
commit clears both counters and the phase.

Counters
--------

The cycles at which counters and status bits appear at the APB port are given in the interface
specification (APB4 register interface, Update cycles). Inside the unit, the per-frame
increments from the sequencer, the ingress and the histogram are registered on entry, together
with the boundary and its buffer, so the long wires from those units end at a flop rather than
in front of the adders. The counter registers therefore trail the events by one cycle. The latch
takes the adders' outputs rather than the counter registers, so the latched set is the same as
without the entry stage. The frame flags still take the increments as they arrive.

The sequencer reports a slot on ``shot_counts_i`` with ``fired`` as an 8-bit vector, bit s set
for a fired slot whose index is a multiple of 2^s, so the set bits always run from bit 0 upward.
Each buffer keeps eight 16-bit saturating counts, one per bit. Count 0 is LF_SHOTS.FIRED, and
the eight counts are latched with the rest of the LF set and read from the hold set as
LF_SHIFT_SHOTS. The counts belong to the frame of the slot, like the fired count before them.

Per-buffer counters restart at their buffer's boundary, and the restart selects after the adders
to keep the boundary off the carry chains. At ``frame_done_i`` the counts of that
buffer and the frame's ID, profile, dump flag and number from its snapshot are latched. A read
of LF_NUMBER copies the latched set into the hold set in its setup cycle, the same cycle whose
latched number it returns.
``frame_flags_o`` are sticky per-buffer flags that a boundary clears.

Packed histogram dumps
----------------------

Version 1.4 adds the registers of packed dumps, and the ID reads 0x4C52_5014. Every register
that the version adds answered with PSLVERR in version 1.3. With FORMAT left at RAW, DESC_COUNT
bit 8 is the only other difference.

.. list-table:: Registers for packed dumps
   :header-rows: 1
   :widths: 30 26 44

   * - register
     - held in
     - read path
   * - DESC_COUNT.FORMAT (bit 8)
     - ``lrp_regs_dma``, one bit for the histogram stream
     - 0 whenever DESC_SEL selects the point stream
   * - DMA_STATUS.DUMP_CUT (bit 17)
     - ``lrp_regs_dma``
     - W1C, like ERROR
   * - IRQ_STATUS and IRQ_ENABLE bit 10 (DUMP_CUT)
     - ``lrp_regs``
     - as the other interrupts
   * - LF_SHIFTS 0 to 7 (0x160)
     - ``last_frame_t.shifts``, in the latch and in the hold set
     - ``lrp_regs_counters``, from the hold set
   * - LD_NUMBER, LD_INFO, LD_LENGTH, LD_SHIFTS 0 to 7 (0x280 to 0x2AC)
     - ``last_dump_t`` in ``lrp_regs_counters``
     - straight from the set, which has no hold set

FORMAT is written with DESC_COUNT when DESC_SEL selects the histogram stream and is ignored
otherwise. A DMA_LOAD of the histogram stream copies it with the staging entries, and every
descriptor beat of that load carries it in ``dma_desc_t.format``. A point-stream load sends RAW.
FORMAT resets to RAW.

Load reason 5 (PACKED_ALIGN) needs no new path. HIST_LOAD_REASON is three bits wide and takes
whatever reason the result brings, and any refused result raises DMA_REFUSED.

Both shift sets come from the snapshot of the completing frame's buffer, in the cycle in which
``frame_done_i.valid`` is high, so their first read is A + 2 like the rest of the LF set.
LF_SHIFTS is latched with every frame and read through the hold set that a read of LF_NUMBER
loads. The last-dump set is latched only when ``frame_done_i.dump_written`` is also set, and it
is then kept over any number of frames that dump nothing.

.. list-table:: Last-dump fields
   :header-rows: 1
   :widths: 30 70

   * - field
     - source
   * - LD_NUMBER
     - frame number of the snapshot
   * - LD_INFO 7:0 ID
     - configuration ID of the snapshot
   * - LD_INFO 8 FORMAT, 9 CUT
     - ``frame_done_i.dump_format`` and ``frame_done_i.dump_cut``
   * - LD_INFO 10 DMA_ERROR
     - ``frame_done_i.dma_error``, the frame's trailer flag
   * - LD_INFO 11 VALID
     - set by the first dump frame after reset
   * - LD_LENGTH 15:0
     - ``frame_done_i.dump_length``
   * - LD_SHIFTS j
     - the snapshot's shifts, channel 8j + k in bits 4k+2:4k

DUMP_CUT is set in DMA_STATUS and IRQ_STATUS by ``frame_done_i.valid`` together with
``frame_done_i.dump_cut``, so its first read is A + 2, as for FRAME_DONE. A W1C of either bit
that completes in the cycle in which ``frame_done_i`` reports the cut leaves the bit set.

ECC on the histogram SRAM
-------------------------

Version 1.5 adds the registers of the histogram ECC, and the ID reads 0x4C52_5015. The histogram
reports its row reads on four ports, and ``lrp_regs`` drives the injection on a fifth:

.. list-table:: ECC ports
   :header-rows: 1
   :widths: 28 22 50

   * - port
     - type
     - use
   * - ``ecc_events_i``
     - ``ecc_events_t``
     - CE and UE reads of each buffer in one cycle, 0 to 16 each
   * - ``ecc_capture_i``
     - ``ecc_capture_t``
     - the UE of the lowest bank in that cycle, valid exactly when some UE count is nonzero
   * - ``ecc_ue_flags_i``
     - 2 x 64 bits
     - UE-flagged channels of each buffer, cleared by the histogram at the buffer's boundary
   * - ``ecc_inject_o``
     - ``ecc_inject_t``
     - the ECC_INJECT fields with ARMED, from flops
   * - ``ecc_inject_fired_i``
     - pulse
     - the injection fired on a write in this cycle

The events and the capture are registered on entry, like the other increments, and every use
below takes the registered copy. The frame flag is the exception, as for the saturated flag.

.. list-table:: ECC registers
   :header-rows: 1
   :widths: 30 26 44

   * - register
     - held in
     - rule
   * - LF_ECC (0x154)
     - ``frame_counters_t.ecc_ce`` and ``.ecc_ue``, 16 bits each
     - counted per buffer from ``ecc_events_i``, restarted at the buffer's boundary, saturating
       at 0xFFFF, latched at ``frame_done_i`` and read through the hold set
   * - LF_UE_MASK_LO and _HI (0x158, 0x15C)
     - ``last_frame_t.ue_mask``
     - ``ecc_ue_flags_i`` of the completing buffer, taken in the ``frame_done_i`` cycle, read
       through the hold set
   * - LD_UE_MASK_LO and _HI (0x2B0, 0x2B4)
     - ``last_dump_t.ue_mask``
     - the same mask, taken only when ``frame_done_i.dump_written`` is set
   * - ECC_STATUS (0x300)
     - ``lrp_regs``, three bits
     - CE and UE set by the registered events, INJECT_FIRED by the fire pulse, each W1C
   * - ECC_CE_COUNT and ECC_UE_COUNT (0x304, 0x308)
     - ``lrp_regs_counters``, 32 bits each
     - the sum of both buffers added with saturation, cleared by COUNTER_CLEAR
   * - ECC_UE_CAPTURE (0x30C)
     - ``lrp_regs``, one ``ecc_capture_t``
     - taken while UE is clear, read as zero while UE is clear, bit 31 is UE
   * - ECC_INJECT (0x310)
     - ``lrp_regs``, one ``ecc_inject_t``
     - RW, reset to zero, ARMED cleared by the fire pulse
   * - IRQ_STATUS and IRQ_ENABLE bits 11 and 12
     - ``lrp_regs``
     - set by the same events as ECC_STATUS CE and UE

The masks come from the histogram's flags in the completion cycle. They still hold the frame's
channels then, because the buffer's next boundary comes later. Trailer bit 56 comes from
``frame_flags_o[b].ue``, which any UE of buffer b sets and the boundary of b clears. The trailer
is built after the readout, so every UE of the frame has reached the flag by then.

A CE or UE of the histogram reaches ECC_STATUS, the global counts, the capture and the interrupts
two cycles after its read is reported, one for the histogram's output register and one for the
entry register here. The interface leaves this delay free up to A + 2 of the frame, and every
read of a frame is reported long before its trailer.

Injection needs no state beyond the register. The histogram compares ``ecc_inject_o`` with its
writes and pulses ``ecc_inject_fired_i`` in the cycle of the write that takes the flip. That
pulse clears ARMED at the next edge, unless an ECC_INJECT write completes in the same cycle, in
which case the written word stands. The fire used the fields of the flops in that cycle, which
are the old ones, so the write never changes a flip already made.


The interface specification leaves these cases open. We chose the following rules.

- A COMMIT write of 0 completes without wait states and has no effect. A COMMIT write with a
  partial strobe gets PSLVERR without wait states.
- When profile A fails, its lowest code is reported with PROFILE 0, even if profile B has a
  lower code. Profile B is reported only when profile A passes.
- MODE 3 is stored and read back. A commit with it is refused with FIELD_RANGE.
- COLS is committed with the mode and copied into every snapshot, also for frames whose profile
  does not filter. Any COLS value is accepted, and it acts on validation only through P.
- FINE_DEAD_TIME is checked whenever FINE_PILEUP is set in a checked profile, also when that
  profile runs coarse binning. PILEUP ENABLE and DEAD_TIME play no part in code 11, and
  FINE_DEAD_TIME plays none in code 6.
- A CAL_ADDR index past the table size addresses the entry modulo the size, and the increment
  wraps inside the table. This holds for the SHOTS table (table 3) as for the others.
- The SHOTS table is stored and committed unclamped, and CAL_DATA reads back the written value.
  SHIFT_MAX clamps it only where it is used, in the MANUAL shifts.
- ADAPT 3 is stored and read back, like MODE 3. A commit with it is refused with FIELD_RANGE
  (code 10), which is lower than codes 13 to 15, so SPATIAL with ADAPT 3 also reports 10.
  Profile B with ADAPT 3 is accepted outside INTERLEAVE, because profile B is not checked there.
- Codes 13 and 14 count ADAPT 3 as "not OFF". This never shows in COMMIT_STATUS, because code
  10 is lower.
- SHIFT_MAX, CONF_HIGH and the marks are stored and checked only as codes 14 and 15 require.
  With ADAPT OFF they are ignored, and with MANUAL the marks and CONF_HIGH are ignored.
- An ADAPT_STATE read returns ``adapt_state_i`` as it stood in the setup cycle.
- CAL_DATA returns a zero offset in bits 15:0 without sign extension.
- ``irq_o`` is registered from IRQ_STATUS and IRQ_ENABLE, so it follows them one cycle later.
- PSLVERR of a transfer is decided in its setup cycle. A DMA_LOAD write set up while a load is
  moving gets PSLVERR even when the load finishes before the access phase.
- An increment in the cycle of COUNTER_CLEAR is kept, so the counter restarts at that increment.
- A per-frame increment in its buffer's boundary cycle counts for the new frame.
- RUNNING is set from the cycle after a boundary until the cycle after the last started frame
  completes.
- Snapshots reset to zero with their valid bit clear, so ACTIVE_ID and RUN_PROFILE read zero
  until the first boundary. A snapshot stays valid until reset, so its ID stays excluded after
  its frame has completed.
- RUN_PROFILE shows the committed profile words. Its ZOOM bit is the profile's own bit, not the
  binning that the mode gave the frame.
- The committed bank resets to the shadow reset values. ``next_snapshot_o.valid`` is CFG_VALID.
- A FRAME_HELD event is a rising edge of ``held_i``, which includes the first cycle after reset
  when ``held_i`` is already high.
- A SAFETY_CAP write of the current cap is accepted. LOCK cannot be cleared, and every write
  while locked gets PSLVERR.
- DMA_LOAD copies the stream's staging entries, counts included, so firmware may edit them while
  the beats move. The beats start in the cycle after the write, and every beat carries the
  counts. LOAD_BUSY is set from the write until the load result arrives.
- A DMA_LOAD write clears the stream's LOADED bit and load reason. The result sets LOADED when
  accepted, or the reason when refused.
- Only bits 0 and 17 of a DMA_STATUS write have an effect. MOD_CTRL PARAM 3 is stored and
  forwarded.
- FORMAT is one bit for the histogram stream, whatever index DESC_SEL holds. It travels on all
  four descriptor beats of a histogram load, and the table takes it with the last.
- DUMP_CUT follows ``frame_done_i.dump_cut`` alone. An assertion checks that a cut frame was
  written PACKED, and another that a frame reported as written is a dump frame with
  ``dma_hist`` set in its snapshot.
- The ten interrupts of ``irq_e`` in ``lrp_pkg`` stop at DMA_REFUSED, so the DUMP_CUT bit
  (``IrqDumpCut``), the ECC bits (``IrqEccCe`` and ``IrqEccUe``) and the width of the status
  and enable registers are given in ``lrp_regs_pkg``.
- A CE or UE in the cycle in which a W1C of its ECC_STATUS bit completes keeps the bit set, as
  in IRQ_STATUS. A UE in the cycle of a W1C of UE is also captured, replacing the older capture,
  so the capture always belongs to the UE that set the bit.
- The UE bit is set by a UE count or by a valid capture. An assertion checks that the two come
  together, as the histogram's ports promise.
- The CE and UE counts of a cycle in which COUNTER_CLEAR completes are kept, like the other
  global counters.
- A fire pulse while ARMED is clear is an error of the histogram, and an assertion flags it.
- Writes of ECC_INJECT keep every field, bit 7 excepted. An index of 72 or more is stored and
  sent as written.

Timing
------

Synthesis of ``lrp_regs`` alone (``make synth SYNTH_TOP=lrp_regs``, with ``SYNTH_LISTS`` naming
only the register file's sources and the ASAP7 list) at the slow ASAP7 corner (RVT cells, 3.0 ns
clock, 0.6 ns input and output delays) gave 80,146 cells for version 1.4, 21,253 of them flops.
It met the clock with 294 ps to spare by the synthesis estimate of the layout, and with 245 ps by
ideal clocks and fan-out wires, so every path keeps the 150 ps margin. By ideal clocks the latest
path runs from ``ingress_global_counts_i`` into STRAY_MARKERS, and by the estimate from the APB
pending flag to ``first_gates_next_o``. The APB read path ends at the PRDATA flops.
``make equiv EQUIV_TOPS=lrp_regs``, given that netlist and the same lists, found it equal to the
RTL. This was not placed or routed.

The same synthesis of the version 1.5 sources, with the ECC registers, gave 81,818 cells, 21,744
of them flops. It met the clock with 225 ps to spare by the estimate of the layout and with
189 ps by ideal clocks, and the latest path is still the one from ``ingress_global_counts_i``
into STRAY_MARKERS. The ECC registers add 491 flops, most of them the three 64-bit UE masks.
Their latest endpoint is ECC_UE_COUNT, with 757 ps by ideal clocks, on the path from the entry
register of the events through the add of the two buffers' counts. ``make equiv
EQUIV_TOPS=lrp_regs``, given that netlist and the same lists, found it equal to the RTL.

The packed dump registers add 641 flops, most of them the three shift tables of the LF latch,
the LF hold set and the last-dump set. The first run with them gave 116 ps by ideal clocks, from
``held_i`` into HELD_CYCLES, the path that was already the latest in version 1.3 (158 ps).
HELD_CYCLES therefore selects an increment kept as a net of its own, like the frame counts
below. The version 1.3 sources, synthesized again with the same settings, gave 77,750 cells,
310 ps by ideal clocks and 178 ps by the estimate.

The same run on the release 1.2 sources gave 71,236 cells and 139 ps by ideal clocks, from
``frame_done_i`` into FRAMES_DONE. The per-shift counts in the latch and the shifts in the
snapshots raised the fan-out of ``frame_done_i`` and ``boundary_i``, and took those paths to
108 ps. FRAMES_STARTED and FRAMES_DONE therefore select an increment kept as a net of its own,
like the frame number, and the events no longer enter the carry chains.

Verification
------------

``dv/unit/regs/tb_lrp_regs.sv`` drives the unit through APB and drives every other input. A
behavioural model of the register file in the testbench, written from the interface
specification, checks every output on every falling edge, and PRDATA and PSLVERR on every
completed transfer. The random streams come from per-process generators seeded by ``+seed=N``.
The model checks ``adapt_next_o`` and the shifts of ``next_snapshot_o`` and of both snapshots in
every cycle, and the run fails unless boundaries with nonzero shifts under MANUAL and AUTO, an
OFF boundary with nonzero AUTO input, nonzero ADAPT_STATE and LF_SHIFT_SHOTS reads and every
reason code from 1 to 15 were seen. For packed dumps it also needs more than 20 last-dump
latches and as many non-dump completions that keep the set, more than 10 cuts with one in the
cycle of its W1C write, PACKED_ALIGN refusals, PACKED descriptor beats and nonzero reads of
LF_SHIFTS and of the last-dump set. For the ECC registers it needs more than 100 cycles with a
CE and 50 with a UE, more than 20 captures and as many UEs that find the capture held, more
than 10 fires, more than 3 nonzero LD masks and more than 10 nonzero reads each of LF_ECC and
of the UE masks. The ECC driver sends a valid capture exactly with a nonzero UE count and fires
only while the model holds ARMED, as the histogram does. The driver of ``frame_done_i`` sets ``dump_written`` exactly
for frames whose snapshot has ``dump`` and ``dma_hist``, sets a cut only on PACKED frames, and
leaves every field but ``valid`` stale between completions, as ``lrp_out`` does. The directed cases are selected with ``+test=NAME`` and run
in this order by default:

.. list-table::
   :header-rows: 1

   * - test
     - covers
   * - ``reset_values``
     - reset value of every named register, LF_SHIFT_SHOTS, ADAPT_STATE, LF_SHIFTS, the
       last-dump set and the ECC registers included, and PSLVERR over the whole map
   * - ``pslverr``
     - holes (also around LF_SHIFT_SHOTS, LF_SHIFTS, ADAPT_STATE and the last-dump set, and
       0x28C), read-only writes (RUN_PROFILE ADAPT, LF_SHIFT_SHOTS, ADAPT_STATE, LF_SHIFTS and
       every last-dump register among them), strobes, SAFETY_CAP raise and lock, a DMA_STATUS
       write of DUMP_CUT, and for version 1.5 reads of LF_ECC, LF_UE_MASK_HI and LD_UE_MASK_LO,
       writes to every read-only ECC register, holes at 0x2B8, 0x2FC and 0x314, and a partial
       strobe on ECC_INJECT
   * - ``commit_wait``
     - eight wait states, a COMMIT write of 0
   * - ``validation``
     - every reason code in both profiles, boundary values, ordering of codes and profiles,
       committed bank and snapshots unchanged after a refusal, and for ADAPT: ADAPT 3 as code
       10, 16 selected slots accepted and 15 refused at every SHIFT_MAX, the marks at their limits
       and at full width, fields ignored by OFF and MANUAL, codes 12 to 15 against each other and
       between the profiles
   * - ``zoom_window``
     - ZOOM_WINDOW over MODE 0 to 3, both profiles' ZOOM bits and both MANUAL bits, with one
       valid manual window one tick past either profile's limit: code 9 only for a profile that
       runs zoom binning with MANUAL set, profile A before profile B, FIELD_RANGE under MODE 3,
       and after each accepted commit the binning and windows of the next frame of each profile;
       then a window that ends exactly at ``range_end`` and an invalid window past it, both
       accepted
   * - ``irq``
     - W1C, an event in the cycle of the clearing write, ``irq_o``
   * - ``reset_access``
     - reset under traffic, PREADY low in reset, a read and a write set up in reset (one wait
       state), a read and a write set up in the first cycle after release (no wait state),
       back-to-back transfers
   * - ``calibration``
     - auto-increment, wrap, reads that keep the index, all four tables
   * - ``dma``
     - descriptor beats under random ``desc_ready``, DMA_LOAD while busy, staging edits
   * - ``id_skip``
     - 300 commits without a frame, then 600 with snapshots holding IDs
   * - ``commit_at_boundary``
     - commits completing in a boundary cycle
   * - ``interleave``
     - alternation and dump flags over many frames, restart at a commit
   * - ``lf_tear``
     - completions during the LF read, and in the setup and the access cycle of LF_NUMBER,
       saturation
   * - ``saturation``
     - saturation of the global counters (preloaded near their limit), of the shot counts and of
       all eight LF_SHIFT_SHOTS counts
   * - ``fine_pileup``
     - PILEUP read-back with its reserved bits, FINE_DEAD_TIME 0, 128, 200 and 255 refused and 1,
       64 and 127 accepted, any value accepted with FINE_PILEUP clear, code 11 against codes 6, 7
       and 10 and between the profiles, the fields in the next profile, the snapshots and
       RUN_PROFILE
   * - ``spatial``
     - MODE with COLS and the SPATIAL and WEIGHTS words read back with their reserved bits, code
       12 in profile A, in profile B under INTERLEAVE and against codes 7, 11 and 1, zero weights
       accepted with SPATIAL clear, FRAME_SHORT at P and P - 1 for every COLS (also with dither)
       and in INTERLEAVE with either profile filtered, COLS from the shadow MODE, and COLS and
       the new words in the next snapshot, the snapshots and RUN_PROFILE
   * - ``adapt``
     - ADAPT and MARKS read back with their reserved bits, the SHOTS table with ignored upper bits,
       wrap and indices past 64, MANUAL shifts at every SHIFT_MAX in the next snapshot, the
       snapshot and RUN_PROFILE, a SHOTS edit that reaches the shifts only through a commit, AUTO
       shifts taken from ``auto_shifts_i`` of the boundary cycle and held after it, OFF with
       nonzero SHOTS and AUTO inputs, INTERLEAVE with a MANUAL and an AUTO profile and
       ``adapt_next_o`` per frame, all sixteen ADAPT_STATE words, a read that returns the state
       of its setup cycle, and the eight shot counts of two interleaved frames through the hold
       set
   * - ``format``
     - FORMAT read back with the reserved bits of DESC_COUNT, per stream and independent of the
       index, point writes of bit 8 ignored, the format on every beat of histogram and point
       loads, FORMAT edited while the beats move, PACKED_ALIGN in HIST_LOAD_REASON with
       DMA_REFUSED, and an accepted load that clears it
   * - ``last_dump``
     - 24 AUTO frames with random shifts, every other one a dump and four of them with the
       histogram stream off: LD_NUMBER at A + 1 and after it, LD_INFO, LD_LENGTH and LD_SHIFTS
       against the last written dump, the set held across non-dump frames, LF_SHIFTS of every
       frame through the hold set, also with a frame completing between LF_NUMBER and the shift
       reads
   * - ``dump_cut``
     - cut and uncut PACKED frames and RAW frames, DUMP_CUT at A + 1 and A + 2 in both
       registers, ``irq_o``, W1C writes whose cut has its first read at W (cleared) and at W + 1
       (kept), and a W1C of ERROR alone
   * - ``ecc_status``
     - ECC_STATUS CE and UE set and cleared bit by bit, interrupts 11 and 12 with ``irq_o``,
       IRQ_STATUS cleared apart from ECC_STATUS, and reads from two cycles before to one cycle
       after the clearing write
   * - ``ecc_counters``
     - the sum of both buffers in ECC_CE_COUNT and ECC_UE_COUNT, COUNTER_CLEAR of 0 and 1, reads
       from two cycles before to one cycle after the clear, 32-bit saturation from a preload
   * - ``ecc_capture``
     - no capture by a CE, the first UE captured and held, a W1C of CE that keeps it, zero while
       VALID is clear, the next UE after a clear, and a UE from two cycles before to one cycle
       after the clearing write
   * - ``ecc_inject``
     - the fields and ARMED read back and on ``ecc_inject_o``, a fire that clears ARMED and sets
       INJECT_FIRED, a disarming write, writes of ARM 0 and 1 in the fire cycle, fires one cycle
       before and after a write, and reset
   * - ``ecc_frames``
     - six pairs of overlapping frames with reads tagged by buffer, reads in and before each
       boundary cycle, LF_ECC and both LF masks through the hold set with a completion between
       LF_NUMBER and the rest, the LD masks of dump frames only, ``frame_flags_o[b].ue``, and
       the 16-bit saturation of both per-frame counts
   * - ``random``
     - random transfers, commits, frames, counter traffic and resets, with drawn COLS, filtered
       profiles, drawn ADAPT settings, per-shift fired slots and changing AUTO inputs, DMA_CTRL
       writes, dump frames with drawn format, cut, length and DMA error, reads of the last-dump
       set, and load results with reasons 1 to 5 (5 on the histogram stream only), CE and UE
       reads of both buffers with captures and flagged channels, ECC_STATUS and ECC_INJECT
       writes, fires while armed and reads of the ECC registers

Deliberate test bugs
~~~~~~~~~~~~~~~~~~~~

``dv/unit/regs/plant.py`` applies deliberate test bugs in the adaptive shot count logic, in
the packed dump registers and in the ECC registers, each to a copy of the RTL in a build folder,
and runs the testbench with seeds 1 and 2 and then the ``regs_pins`` checks until one fails.
The product RTL is never changed. It needs ``SIM`` set to the simulator command of the make
include in ``tools/``, which ``make regs-bugs`` does. The 68 bugs are listed in the script. In
the run of ``make regs-bugs`` for version 1.5 every one was caught, each by seed 1:

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - deliberate test bugs in
     - count
     - caught by
   * - the MANUAL clamp, the OFF and AUTO sources of the shifts
     - 3
     - the next snapshot check, seed 1
   * - ``adapt_next_o`` (profile select, SHIFT_MAX, SHOTS from the shadow, ID of the running
       frame, a path from ``auto_shifts_i``)
     - 5
     - the ``adapt_next_o`` check, seed 1
   * - the SHOTS table index and read data, the ADAPT and MARKS packing, the profile block
       size, the ADAPT_STATE_B decode, the version
     - 8
     - PRDATA, PSLVERR or the next snapshot check, seed 1
   * - codes 10, 13, 14 and 15 (limits off by one, a truncated ``4 * INT_LOW``, ADAPT 3
       accepted, the marks checked in MANUAL)
     - 6
     - COMMIT_STATUS or the next snapshot check, seed 1
   * - LF_SHIFT_SHOTS (halves swapped, counts from bit 0, no saturation, count 7 latched a
       cycle late) and the ADAPT_STATE word and profile select
     - 6
     - PRDATA
   * - FORMAT (taken from point-stream writes, read on the point stream, sent on point loads,
       sent live instead of copied at DMA_LOAD)
     - 4
     - the descriptor beat check in ``dma``, or PRDATA in ``format``
   * - PACKED_ALIGN (reason dropped from DMA_STATUS, no DMA_REFUSED for it)
     - 2
     - PRDATA in ``dma`` and in ``format``
   * - DUMP_CUT (the W1C wins over a cut in its cycle, cleared by a W1C of ERROR, taken without
       ``valid``, taken from every dump frame, one cycle late)
     - 5
     - PRDATA or ``irq_o`` in ``dump_cut``
   * - the last-dump set (latched by every frame, number of the previous frame, format or DMA
       error from the cut flag, no VALID, 13-bit length, shifts of the last frame) and LF_SHIFTS
       (read from the latch instead of the hold set, from the other buffer's snapshot, the word
       index of the shift tables)
     - 10
     - PRDATA in ``last_dump``
   * - the map (0x28C answering, LF_SHIFTS missing)
     - 2
     - PSLVERR in ``reset_values``
   * - the per-frame ECC counts and masks (frame flag never cleared, UE count wrapping, LF_ECC
       halves swapped, LF mask from the other buffer or from the latch instead of the hold
       set, LD mask of the last frame)
     - 6
     - ``frame_flags_o`` check, PRDATA in ``ecc_frames``
   * - the global ECC counts (UE of buffer 0 only, CE count not cleared)
     - 2
     - PRDATA in ``ecc_counters``, the UE one also by the ``CaptureWithUe`` assertion
   * - ECC_STATUS and the capture (W1C wins over an event, capture overwritten while UE is set,
       capture not masked by VALID, interrupt 12 from CE)
     - 4
     - PRDATA in ``ecc_status``, ``ecc_capture`` and ``reset_values``, the overwrite also by the
       ``CaptureHeldWhileUe`` assertion
   * - ECC_INJECT (the fire beats a write in its cycle, the fire keeps ARMED, no INJECT_FIRED,
       BANK one bit off, 0x314 answering)
     - 5
     - the ``ecc_inject_o`` check, PRDATA in ``ecc_inject``, PSLVERR in ``reset_values``

Configuration proof
~~~~~~~~~~~~~~~~~~~

The harness in ``formal/cfg`` leaves ``auto_shifts_i`` and ``adapt_state_i`` free and adds two
properties to the ``prove`` task: ``adapt_next_o`` equals the committed ID, the next frame's
profile select, both committed SHIFT_MAX fields and the committed SHOTS table, and the shifts
of ``next_snapshot_o`` follow the rule of its ADAPT field. Both hold by k-induction at depth 2,
and the ``cover`` task still reaches a commit decided in a boundary cycle at step 11. With the
MANUAL clamp removed from a copy of ``lrp_regs_bank`` the induction step fails on the shift
property. ``tb_lrp_cfg_formal`` checks the same two properties in simulation and fails unless
some boundaries take nonzero shifts.
