Dalim-LRP microarchitecture
===========================

This note fixes what passes between the units inside ``lrp_top``. The port behaviour is in the
interface specification, and the types are in ``lrp_pkg``. Every internal stream is a
valid/ready handshake in which a raised valid holds its payload until accepted, and no ready
depends combinationally on its own valid.

Unit map
--------

.. code-block:: text

          APB ──► lrp_regs ◄── counters, frame done, DMA status ──────────────┐
                   │ next_snapshot, snapshots[2]                              │
                   ▼                                                          │
   laser, gates ◄─ lrp_shot ── shot contexts, closes ──► lrp_ingress ◄── TDC  │
                   ▲  boundary                              │ 4 updates, close│
                   └── buffer states ── lrp_hist ◄──────────┘                 │
                                          │ readout (fork) ──────────┐        │
       ┌──────────────────────────────────┘                          │        │
       ▼                                                             ▼        │
   lrp_bgest ─► lrp_spatial ─► lrp_mf ─► lrp_peak ─► lrp_range ─► lrp_out ─► AXI-S, AXI4
                                                        │ accepted points
                                                        ▼
                                          lrp_zoom, lrp_adapt ◄── boundary
                                   auto windows, auto shifts ──► lrp_regs

Boundary
--------

Every pin of ``lrp_shot`` is a flop, so the sequencer decides the boundary in cycle B - 1 and
raises ``boundary_o`` for one cycle (the ``frame_sync_o`` cycle B) with the frame's buffer. For
that decision ``lrp_regs`` supplies ``enable_next`` (the value CTRL.ENABLE will have in the
next cycle) and ``first_gates_next`` (the slot-0 gate mask, from the shadow profile A when a
commit completes in that cycle), and ``lrp_out`` supplies ``frame_done``, which frees its buffer
in the next cycle. In cycle B:

- ``lrp_shot`` reads ``next_snapshot_i`` combinationally for slot 0 and registers the profile
  fields it needs for the rest of the frame;
- ``lrp_regs`` writes ``snapshots[buffer]`` from ``next_snapshot`` (visible from B+1), advances
  the frame number, the INTERLEAVE alternation and the dump counters, and clears the buffer's
  per-frame counters;
- ``lrp_hist`` moves the buffer from FREE to ACCUMULATING;
- ``lrp_ingress`` clears the buffer's out-of-window and pre-window counts.

The trigger flop is also the limiter's fire input, so the limiter counts exactly the pulses on
``laser_trig_o``.

``next_snapshot`` depends only on registers of ``lrp_regs``, on ``auto_windows`` from
``lrp_zoom`` and on ``auto_shifts`` from ``lrp_adapt``. ``next_profile`` and ``adapt_next``
depend only on registers of ``lrp_regs``. ``lrp_zoom`` derives ``auto_windows`` combinationally
from its tracks, the results staged in ``boundary_buffer`` and ``next_profile``, and
``lrp_adapt`` derives ``auto_shifts`` in the same way from its tables (see Adaptive shot
counts).

Sequencer to ingress
--------------------

- ``shot_push`` pulses in the trigger cycle T of every fired shot, with its buffer, ID and
  index.
- ``shot_close`` pulses in cycle T + spad_off + tdc_bound of every fired shot. Events that reach
  the ports in that cycle still belong to the shot.
- ``frame_close_valid`` pulses in cycle t(shots-1) + spad_off + tdc_bound with the buffer and the
  frame's shot counts (``frame_shots_t``, eight counts and eight complete bits), in the same
  cycle as the last shot's close when that slot fired. The ingress handles the shot close first.

Ingress to histogram
--------------------

Four lanes of ``hist_update_t`` per cycle, no backpressure. ``close_valid_o`` carries the
frame's close (buffer and shot counts) in a cycle after the frame's last update. The histogram
keeps the close in order behind the frame's updates. The out-of-window counts are read
combinationally through ``oow_read_buffer``, ``oow_read_channel`` and ``oow_read_count``.

The pre-window counts ``P_0`` and ``P_1`` of each buffer and channel are kept in flops beside the
out-of-window count N. They come out on ``prewin_read_counts`` at the same read address and in
the same cycle, with no register between the address and the counts. Like N they clear in the
boundary cycle of their buffer and are final once the frame's close has left the ingress, so
every read during processing sees final counts. ``lrp_bgest`` takes N in one cycle of its
ambient job and both ``P_w`` in one cycle of its rate job. The address belongs to the ambient
job in its cycle and to the rate job otherwise.

Histogram to processing
-----------------------

``buffer_state_o`` and ``frame_shots_o`` are registered. ``frame_done.valid`` frees its buffer
in the next cycle.

The readout beat goes to two consumers, ``lrp_bgest`` (``readout_valid``/``readout_ready``) and
the DMA dump in ``lrp_out`` (``dump_valid``/``dump_ready``). Each side sees its own valid until
it has taken the beat, and the next beat comes only after both sides took the current one. The
dump side takes every beat, dump frame or not, and discards what it does not write.

Processing stream
-----------------

- ``lrp_bgest`` turns readout beats into ``value_beat_t`` one to one, and sends one
  ``channel_info_t`` per channel, in channel order, no earlier than the channel's last value
  beat.
- ``lrp_spatial`` passes every value beat and channel info on in the same order. In a frame
  whose profile sets SPATIAL it replaces the values, ambient level and variance level of each
  filtered channel and delays the frame by ``(COLS + 1) * 256`` cycles plus its own 10 stages.
  A frame without SPATIAL passes in the same cycle once the previous frame has left the unit.
  An info leaves no earlier than its channel's last beat.
- ``lrp_mf`` turns value beats into ``filtered_beat_t`` one to one and forwards the channel
  infos in order.
- ``lrp_peak`` sends, per channel in order, the channel's echoes (``ItemEcho``, strongest
  first), then ``ItemChannelEnd`` with the echo count, and after the frame's last channel
  ``ItemFrameEnd``.
- ``lrp_range`` turns each echo into a point item, with the echo's track position in raw ticks
  for ``lrp_zoom``, and passes the channel and frame ends through in order.
- ``lrp_zoom`` sees every point item that ``lrp_out`` accepts and never stalls.
- ``lrp_out`` sends the records, a trailer per frame end, and reports ``frame_done`` once the
  trailer is accepted and every DMA response of the frame is back.

The multi-cycle divider ``lrp_divider`` serves ``lrp_range`` and ``lrp_bgest``, which has two
instances, one for the ambient level and one for the pre-window rates.

Adaptive shot counts
--------------------

The frame's shifts travel in ``snapshot_t.shifts``. In cycle B ``lrp_regs`` fills them in
``next_snapshot`` from zero (ADAPT OFF), from the committed SHOTS table clamped to SHIFT_MAX
(MANUAL) or from ``auto_shifts`` of ``lrp_adapt`` (AUTO). ``lrp_adapt`` and ``lrp_zoom`` both
apply, in cycle B, the results staged by the frame that last used ``boundary_buffer``, and
drive ``auto_shifts`` and ``auto_windows`` combinationally as they will stand after that apply,
so the snapshot written in B already holds them. Their outputs matter only in boundary cycles.
``lrp_adapt`` takes what it needs of the committed bank on ``adapt_next`` (committed ID, the next
frame's profile, both SHIFT_MAX fields and the SHOTS table), and its two state tables go to
``lrp_regs`` on ``adapt_state`` for the ADAPT_STATE registers.

- ``lrp_shot`` registers the shifts at the boundary with the other profile fields, opens
  channel c's gate only in slots selected for c, and counts per shift. ``frame_close_t.shots``
  carries the eight counts and the eight complete bits. ``shot_counts_t.fired`` has bit s set
  for a fired slot whose index is a multiple of 2^s, so ``lrp_regs`` can keep the per-frame
  shift counts for LF_SHIFT_SHOTS.
- ``lrp_ingress`` tests ``slot_selected(shot_index, shifts[channel])`` of the event's shot
  beside the mask test, before the histogram update and the pre-window counts.
- ``lrp_hist`` keeps the close's ``frame_shots_t`` per buffer and drives it registered on
  ``frame_shots``, in place of the single fired count, to ``lrp_bgest``, ``lrp_range`` and
  ``lrp_adapt``.
- ``lrp_bgest`` selects ``S_c = frame_shots[buffer].fired[shifts[channel]]`` once per channel.
- ``lrp_range`` scales the intensity with one more divide per channel and keeps the unscaled
  value in ``point_item_t.raw_intensity`` for ``lrp_adapt``.
- ``lrp_adapt`` watches the point items that ``lrp_out`` accepts, as ``lrp_zoom`` does, and
  never stalls them.

.. list-table:: New and changed connections
   :header-rows: 1

   * - unit
     - ports
   * - ``lrp_regs``
     - ``adapt_next_o`` (``adapt_next_t``), ``auto_shifts_i`` (``shift_table_t``),
       ``adapt_state_i`` (``shift_table_t [1:0]``, index 0 profile A)
   * - ``lrp_hist``
     - ``frame_shots_o`` (``frame_shots_t [NumBuffers-1:0]``) in place of ``shots_fired_o``
   * - ``lrp_bgest``
     - ``frame_shots_i`` in place of ``shots_fired_i``
   * - ``lrp_range``
     - ``frame_shots_i``
   * - ``lrp_zoom``
     - ``boundary_i`` and ``boundary_buffer_i`` in place of ``frame_done_i``
   * - ``lrp_adapt``
     - ``snapshots_i``, ``point_valid_i``, ``point_i``, ``frame_shots_i``, ``boundary_i``,
       ``boundary_buffer_i``, ``adapt_next_i``, ``auto_shifts_o``, ``state_o``

DMA descriptors
---------------

A write to ``DMA_LOAD`` makes ``lrp_regs`` send four descriptor beats (index 0 to 3) over
``desc_valid``/``desc_ready``, each with one dimension and one modifier, ``dim_valid`` and
``mod_valid`` set below the stream's counts, and ``last`` on index 3 with the counts.
``lrp_out`` checks the set and answers with one ``load_result_valid`` pulse.

Packed dumps
------------

The packer ``lrp_out_compress`` sits in ``lrp_out`` between the dump input (``dump_valid``,
``dump_ready``, ``dump_i``) and the histogram stream's element path, so the rest of the DMA sees
a stream of elements as before. In a RAW frame every readout word leaves as one element of four
bins. In a PACKED frame the packer holds each group's four words while it ORs them, writes the
width and the counts into a bit accumulator and sends whole beats of eight elements through a
small beat queue. A packed element has ``wide`` set and carries ``last`` only on the trailer. The
insertion of up to 69 bits at any of 128 positions is split over stages, and each stage holds at
most one 7-bit add or one shift network.

The pass start of the histogram stream moved from the address generator's input to the
packer's input. ``lrp_out`` offers a dump frame's first word to the packer only while
``idle_o`` is high, that is once every element of the previous frame has left the packer. In
the cycle the packer accepts that word, the histogram table switches to a pending load,
``DMA_HIST_BASE`` is sampled, and the packer takes the active FORMAT and the frame's
``packed_frame_info_t``. The address generator lays out the frame with that table and base.
The point stream keeps its pass start at its first element.

``lrp_out`` builds ``packed_frame_info_t`` from the frame's snapshot and from
``frame_shots_i``, the same ``frame_shots_t`` that ``lrp_hist`` gives ``lrp_bgest``. It reads the
length of a packed frame from its trailer beat and the cut from its pass, and reports both in
``frame_done_t`` (``dump_written``, ``dump_format``, ``dump_cut``, ``dump_length``), from which
``lrp_regs`` latches the last-dump set, ``DMA_STATUS.DUMP_CUT`` and ``IrqDumpCut``. The trailer
record takes ``dump_cut`` as bit 55. ``lrp_regs`` latches ``LF_SHIFTS`` from the frame's snapshot
with the LF set and stages FORMAT in the histogram stream's descriptor beats
(``dma_desc_t.format``, taken with the last beat).

.. list-table:: New and changed connections
   :header-rows: 1

   * - unit
     - ports
   * - ``lrp_out``
     - ``frame_shots_i`` (``frame_shots_t [NumBuffers-1:0]``), ``frame_done_o`` with the dump
       fields
   * - ``lrp_out_compress``
     - ``in_valid_i``, ``in_ready_o``, ``in_i``, ``in_first_i``, ``format_i``, ``info_i``,
       ``idle_o``, ``out_valid_o``, ``out_ready_i``, ``out_o`` (``dump_element_t``)
   * - ``lrp_regs``
     - ``frame_done_i`` with the dump fields, ``desc_o`` with ``format``

ECC on the histogram SRAM
-------------------------

The code, the matrix and the types (``ecc_events_t``, ``ecc_capture_t``, ``ecc_inject_t``,
``ecc_check``) are in ``lrp_pkg``. The matrix is generated into ``rtl/lrp_ecc_matrix.svh`` by
``rtl/gen/gen_ecc_matrix.py``.

Inside ``lrp_hist``:

- ``lrp_ecc_enc`` computes the check byte of a row (``data_i``, ``addr_i``, ``check_o``), one
  XOR tree per check bit, combinational. ``lrp_ecc_dec`` takes a stored word and its intended
  address and gives the syndrome, the corrected data and the class (``ecc_class_e``),
  combinational. Each caller places them in its own pipeline stage.
- ``lrp_hist_ram`` is one bank of one buffer: ``BankRows`` rows of 72 bits, one read and one write
  port, registered read data, a read and a write of one row in one cycle returning the old word.
  It sits on eight data RAMs of 128 x 64 (row ``r`` in RAM ``r >> 7`` at ``r & 127``) and one
  check RAM of 128 x 64 whose byte m of row ``r & 127`` belongs to data RAM m, written with an
  8-bit byte mask (``lrp_ram_1r1w_bytes``). The simulation build keeps the same mapping in
  behavioural arrays, and the testbench-only backdoor (``tb_lrp_hist_backdoor`` in ``dv/top``,
  and the unit testbench) reaches them by hierarchical reference.
- ``lrp_hist_bank`` is the row read-modify-write: pick, issue (RAM read), decode (correct,
  classify), add (lane increments with saturation, encode), write. Entries carry per-lane
  increments. An entry that meets its row one stage ahead merges into it lane by lane; one that
  meets it further ahead takes the written row as its base. It reports per cycle a used read's
  class, syndrome and row, and for its write whether a younger update of the row is in flight.
- ``lrp_hist_readout`` reads each row at its first lane, decodes it in its own stage, holds the
  other three lanes and writes the zero code word in the read cycle. Its beats carry ``ue``.
- ``lrp_hist`` muxes the three write paths onto each RAM, applies an armed injection to one
  write (``ecc_inject_i``, ``ecc_inject_fired_o``), keeps the per-buffer UE channel flags beside
  the saturation flags (cleared at the buffer's boundary), and sums the reads of each cycle into
  ``ecc_events_o`` (registered) with the capture candidate ``ecc_capture_o`` of the lowest bank.

``lrp_hist`` ports added:

.. code-block:: text

   output ecc_events_t                                  ecc_events_o     // CE and UE reads per buffer, this cycle
   output ecc_capture_t                                 ecc_capture_o    // valid: a UE read this cycle
   output logic [NumBuffers-1:0][NumChannels-1:0]       ecc_ue_flags_o   // UE-flagged channels of each buffer
   input  ecc_inject_t                                  ecc_inject_i     // armed level and fields from ECC_INJECT
   output logic                                         ecc_inject_fired_o  // pulse: the injection fired

``ecc_inject_fired_o`` is high in the cycle of the write that takes the flip, so ARMED clears at
the end of that cycle and a write of ``ECC_INJECT`` completing in it takes precedence.
``lrp_regs`` takes these four outputs and drives ``ecc_inject_i``. It counts the per-frame CE and
UE under the buffer tag like the other per-frame counters, latches them and
``ecc_ue_flags[buffer]`` into the LF set when the frame completes (the flags are still those of
the frame then, because the buffer's next boundary comes later), and copies the mask into the
last-dump set for a dumped frame. It sets ``frame_flags_t.ue`` for the trailer from the frame's
UE count.

Downstream, ``readout_beat_t.ue`` is ORed over a channel's beats by ``lrp_bgest`` into
``channel_info_t.ue``, ORed over present neighbours of nonzero weight by ``lrp_spatial`` like the
saturated flag, carried by ``lrp_mf``, and turned by ``lrp_peak`` into a channel end item with
``ue`` set and no echo items. ``lrp_range`` carries ``ue`` on the channel end item, ``lrp_zoom``
and ``lrp_adapt`` stage nothing for such a channel, and ``lrp_out`` sets trailer bit 56 from
``frame_flags_t.ue``.
