Design review
=============

The plan was reviewed twice against the requirements, with nothing but the requirements and the
plan at hand. Each review worked concrete cases through the plan and reported the faults it could
show. Every finding of those two reviews was fixed in the plan before the RTL was written. A third
review read the RTL against the specification once every unit ran at the top level, and its
findings were fixed in the RTL and the specification. Each finding names the test or run that
covers it. Test names are the entries of ``dv/tests.txt``, run by ``make test`` unless another
target is named.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-1
     - The limiter refuses a frame's last slot, or every slot. Closes went out only for fired
       shots, so the frame never closed, its buffer stayed ACCUMULATING and the sequencer held
       for good two frames later.
     - critical
     - The sequencer sends a frame close of its own at the last slot's scheduled time plus SPAD
       off plus the TDC bound, fired or not, with the fired count. A frame with no fired shot is
       still processed and sends its trailer.
     - ``shot_seed1`` to ``shot_seed3`` (refused last slot, cap 0), ``top_safety_dither``
   * - DR-2
     - A reset in the middle of a burst at the cap cleared the limiter's history, so one 1 ms
       window could hold twice the cap.
     - critical
     - After reset the limiter refuses every trigger for one full window.
     - ``shot_seed1`` to ``shot_seed3`` (reset during a burst, every window across it counted),
       ``safety_small``, the limiter proof of ``make formal``
   * - DR-3
     - INTERLEAVE with one profile per snapshot. After the first frame no copy held profile B
       under the running ID, so frames did not alternate or read the shadow that firmware was
       editing.
     - major
     - The committed bank holds both profiles, snapshots are taken from it at each boundary, and
       processing reads only its snapshot.
     - ``regs_seed1`` to ``regs_seed4`` (interleave), ``top_interleave``
   * - DR-4
     - 256 commits within one frame wrapped the ID onto the running frame's ID, so the firmware
       poll matched at once and old points carried the new ID.
     - major
     - ID assignment skips the committed ID and both snapshot IDs.
     - ``regs_seed1`` to ``regs_seed4`` (more than 256 commits without a boundary),
       ``top_commit_storm``
   * - DR-5
     - A free-running 14-bit timestamp wraps inside a long-range slot, so about half of the
       returns at 150 m came out negative and were dropped.
     - major
     - Timestamps count from each shot's trigger, validation refuses a SPAD window that closes
       later than 2^14 ticks after the trigger, and the subtraction is signed.
     - ``ingress_seed1`` to ``ingress_seed4`` (gate edges, negative delays, last bin),
       ``top_gate_edges``
   * - DR-6
     - Classic Coates correction with a multi-event TDC. At four ambient events per shot the
       running sum reached the shot count by bin 256, so the rest of the channel clamped.
     - major
     - Dead-time form with a window of up to 127 bins, and zero for the classic form.
     - ``bgest_a_bp1`` and the other ``bgest`` runs (16 events per shot, dead times 8 and 127)
   * - DR-7
     - The corrected value was a per-shot rate, so the threshold depended on the binary point
       and either missed a strong return or passed ambient in many bins.
     - major
     - Corrected values are counts, and the threshold is ``B + k sqrt(V)`` with V from the
       squared taps.
     - ``top_range_accuracy`` (detection agreement with pile-up correction on)
   * - DR-8
     - A dump whose innermost dimension is not unit stride wrote one element per burst and
       throttled the readout to over three times the latency limit.
     - major
     - A histogram load that cannot sustain four bins per cycle is refused with a reason, and
       the old descriptors keep running.
     - ``out`` unit tests (refused loads), ``top_dma_rotation`` (latency of a dump frame)
   * - DR-9
     - A dump started between two descriptor cycles of a load, so a pass ran with a new base
       and the old rotation and wrote outside its space.
     - major
     - Loads fill an inactive table, which becomes active in one cycle at the first pass start
       after the load.
     - ``out`` unit tests (a load racing a pass start)
   * - DR-10
     - Zoom tracks updated as echoes left ranging, so whether a later frame saw them depended
       on dither and bus latency.
     - major
     - Updates are staged per frame and applied when the frame completes, so frame k uses the
       tracks after frame k - 2.
     - ``zoom`` and ``zoom_pairs`` (staged apply), ``top_zoom_auto``

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - The bins-over-memory check shifted the range end down, so a range end of 8,199 ticks at a
       shift of 3 passed and an event at 8,195 ticks landed in bin 1,024, which wrapped into bin
       0 or the next channel.
     - major
     - The check compares ``range_end`` with ``1024 << bin_shift`` without truncation.
     - ``regs_seed1`` to ``regs_seed4`` (validation), ``top_gate_edges`` (exactly 1,024 bins and
       one tick more at every shift)
   * - R2-2
     - A bank hash on the bin alone put a flat wall across all channels into one bank at four
       updates per cycle, which lost about half of every shot.
     - major
     - The hash XORs the low channel bits into the bank number, so for any bin the 64 channels
       fall four to a bank.
     - ``hist`` unit tests (all channels on one bin), ``top_zero_drop_wall``
   * - R2-3
     - Manual zoom windows lived outside the banks, so a boundary in the middle of firmware's
       window writes ran a mix of old and new windows under the old ID, and a refused commit
       kept the new ones.
     - major
     - The manual window table is part of the shadow and committed banks, and snapshots copy
       it from the committed bank.
     - ``regs_seed1`` to ``regs_seed4`` (random window writes across boundaries and refused
       commits)
   * - R2-4
     - A dump pattern shorter than the frame left the readout fork waiting for the DMA side
       forever, and a restart would have overwritten the dump's start.
     - major
     - A pass ends with its frame. Extra data is discarded, unused addresses are skipped, and
       modifiers advance once.
     - ``out`` unit tests (patterns shorter and longer than the frame)
   * - R2-5
     - A windowed channel whose windows cover the whole gate has no out-of-window span, so its
       ambient level was 0/0.
     - major
     - Below a span of 256 ticks the ambient is the lowest block mean over the channel's valid
       windows.
     - ``bgest_a_bp1`` and the other ``bgest`` runs (spans below and above 256 ticks)

RTL review
----------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - ``laser_trig_o``, ``frame_sync_o`` and the first-cycle SPAD gates were an AND of registers
       of three units, and the APB response was combinational from the address. A glitch on the
       trigger is a pulse that the limiter never counted, and one on a gate opens a detector
       outside its window.
     - critical
     - The sequencer decides the boundary and each slot one cycle ahead and drives the pins from
       flops. The trigger flop is the limiter's fire input. APB transfers are sampled in the
       setup phase and answered from flops.
     - ``shot_seed1`` to ``shot_seed3`` (every pin pulse counted, no gate outside its window,
       pins steady between edges), ``shot_pins``, ``regs_pins``, ``regs_seed1`` to
       ``regs_seed4`` (transfers around reset), the limiter proof of ``make formal``
   * - R3-2
     - Zero offset +300 ticks on every channel, ZOOM with AUTO windows, zoom_shift 0. Track
       centres followed the calibrated distance, so every target lay outside its own window and
       the channel alternated between zoom and coarse binning.
     - major
     - Tracks take the echo's position in raw ticks, before the zero offset, which the ranging
       unit reports with each echo.
     - ``zoom_offset_plus300``, ``zoom_offset_minus300``, ``zoom_offset_min``,
       ``zoom_offset_max``, ``top_zoom_offsets``
   * - R3-3
     - At about 0.07 counts per bin per frame detection agreement was 0.951, and in zoom bins an
       ambient below 1/16 count per bin rounded to zero, so any single count passed the
       threshold.
     - major
     - The ambient level has 16 fraction bits, and B, V, sigma and T carry 16 fraction bits.
     - ``bgest_a_bp1`` and the other ``bgest`` runs, ``top_range_night_0p001``,
       ``top_range_night_0p01``, ``top_range_night_0p07``
   * - R3-4
     - With pile-up correction and parabolic interpolation the range error was 0.01565 bin at the
       99.9th percentile against 1/64 bin. Corrected values had 4 fraction bits and the log2 16.
     - major
     - Corrected and filtered values carry 8 fraction bits, and the log2 has 20 fraction bits
       from a 513-entry table.
     - ``bgest_log2_sweep``, ``bgest_c_bp4``, ``range_accuracy_model``, ``top_range_pileup``
   * - R3-5
     - A histogram dump whose rows start or end inside a 16-byte line took two beats per eight
       bins, so a frame took about 53,000 cycles and held processing.
     - major
     - Iterations that continue each other within a line share a beat, so such rows leave as
       full beats in 16-beat bursts.
     - ``out_throughput_short_rows``, ``out_odd_rows``, ``out_refused``
   * - R3-6
     - The output FIFO and the beat packer read arrays at indices that, by their width, can pass
       the array end, so simulation and netlist could disagree.
     - minor
     - Every such read uses constant indices with explicit compares, and the elaboration check
       fails on this warning class.
     - ``make elab``, the ``out`` unit tests
   * - R3-7
     - Pile-up correction with centroid interpolation. When two bins nearly tie, float64 and fixed
       point break the tie differently, the five-bin window moves by one bin, and the range error
       was 0.53 bin at the 99.9th percentile.
     - major
     - The outer centroid weights were limited to 16 times the drop on the far side of the peak,
       so both tied bins saw the same window. VR-8 replaced the limits by weights shared between
       the two sides by the drops.
     - ``range`` (tie and near-tie echoes), ``range_accuracy_model``, ``top_range_accuracy``,
       ``top_range_pileup``

Fine-window pile-up correction
------------------------------

The plan of the fine-window pass, with its new section, and the processing sections of the
specification were read against the requirements. Every finding below was fixed in the plan before
the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - FR-1
     - Release 1.0 firmware runs ZOOM with pile-up enabled for its coarse fallback channels and
       leaves a new dead-time field at its reset value 0, the first-photon form. With several
       events per shot about 1,150 events precede a window at 112 m against 400 shots, so every
       bin clamped, no point came out and the AUTO loop dropped and reacquired the track for good.
     - critical
     - Windows are corrected only with their own enable bit FINE_PILEUP, reset 0, so release 1.0
       settings leave them uncorrected. Validation refuses FINE_PILEUP with FINE_DEAD_TIME of 0
       or above 127 (reason 11).
     - ``regs_seed1`` to ``regs_seed4`` (tau_f 0, 128 and 255 refused, 1 and 127 accepted),
       ``top_fine_reasons``, ``top_range_zoom``, ``top_zoom_auto``, ``top_zoom_offsets`` and
       ``top_zoom_reacquire`` unchanged, ``bgest_a_bp1`` to ``bgest_c_bp4`` (random pre-window
       counts with FINE_PILEUP clear)
   * - FR-2
     - The block-minimum ambient of corrected windows is 0 whenever one block is empty. Two AUTO
       windows overlapping by 312 bins left window 1's first blocks empty, the threshold fell to
       0 and the channel reported three noise echoes.
     - major
     - From 256 ticks of out-of-window span on, the ambient is the dead-time corrected
       out-of-window rate, which is the release 1.0 rule when the span before the window is 0.
       The block minimum stays only below 256 ticks.
     - ``top_fine_overlap`` (no noise echo in 576 channel frames), ``bgest_fine_bp1``,
       ``bgest_fine_bp2`` (both ambient rules)
   * - FR-3
     - The block minimum of 15 Poisson blocks is biased low (0.80 of the true level at 1 count
       per bin), which raised noise crossings about 17 times.
     - major
     - Same fix as FR-2.
     - ``top_range_fine_0p1``, ``top_range_fine_1``, ``top_range_fine_4`` (detection agreement
       and false echoes per channel)
   * - FR-4
     - A window starting inside the dead time spread its pre-window count over the whole span
       rather than the clipped one, so corrected values came out up to 14% low. Flooring the
       spread rate made the first bin's share one count short.
     - minor
     - The span is clipped at delay 0, and the rate is rounded up, so the share of the first bin
       equals the pre-window count exactly.
     - ``ingress_seed1`` to ``ingress_seed5`` (windows at delay 0 and inside the span, span edges),
       ``bgest_fine_bp1`` (the unit model checks the first share), ``top_fine_corners``
   * - FR-5
     - Dividing the rates at each channel's start added about 36 cycles per channel, so frames of
       17,000 to 18,781 cycles passed validation and were then held at every boundary.
     - minor
     - The rates of channel c + 1 are divided while channel c streams, so no channel waits but
       the first windowed channel of a frame (at most 38 cycles once), and the frame length
       check stays valid.
     - ``top_fine_short_frame`` (17,000-cycle frames, no held boundary), ``top_fine_latency``,
       ``bgest_fine_fullrate``

Spatial filtering
-----------------

The plan of the spatial filter, with its new section, and the processing sections of the
specification were read against the requirements. Every finding below was fixed in the plan before
the RTL was written. The review also found that the latency budget at
the long-range setting leaves only 50 to 100 cycles at COLS = 8, so the plan bounds the unit's
own stages at 16 cycles and the latency is measured at that setting.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - SR-1
     - Neighbours summed on different time bases. At COLS 8 with Gaussian weights and a bin
       shift of 4, channel 27 had a zero offset of 0 and its neighbours -8 ticks, so a wall at
       3,200 ticks peaked at bin 200.0 in channel 27 and 200.5 in its neighbours. The filtered
       peak moved to about 200.375 and the distance came out about 6 ticks long. The float
       estimator sees the same histograms, so the range target could not show it.
     - major
     - In SPATIAL frames the ingress adds the whole-tick part of each coarse channel's zero
       offset before binning, ranging adds only the remainder, and track positions take the
       whole-tick part back out. An event moved out of the range is gated and counted.
     - ``top_spatial_align`` (distance against the physical wall with offsets 24 ticks apart,
       events moved out of the range, the dump), ``top_spatial_zoom`` (tracks in raw ticks),
       ``ingress_spatial_seed1`` to ``ingress_spatial_seed3``, ``range_spatial``
   * - SR-2
     - A bright return leaked into all its neighbours. With Gaussian weights, ambient 0.5
       counts per bin and a sign of 2,000 counts in channel 27 beside sky, channel 28 filtered
       to 250 counts against a = 0.5, so every neighbour reported an echo at the sign's range.
     - major
     - A neighbour above ``2 x_c + g sqrt(max(a_c, 1))`` at a bin counts as absent there, and
       its weight moves to the centre. g = 0 turns the gate off.
     - ``top_spatial_gate`` (56 sign echoes in the neighbours with the gate off, 0 with it on),
       ``spatial_a_bp1`` to ``spatial_c_reset_hold``, ``model_selftest``
   * - SR-3
     - A disabled channel was filtered as a centre. Channel 27 masked off inside a wall of 40
       counts filtered to 30 counts with a = 0.75, so it reported a point from its neighbours.
     - major
     - Only enabled coarse-binned channels are filtered. Every other channel passes unchanged
       with a_v = a and is never a neighbour.
     - ``top_spatial_grid`` (no point from the disabled channel), ``top_spatial_zoom``
       (fallback channels beside windowed ones), ``spatial_a_bp1``
   * - SR-4
     - INTERLEAVE with profile A filtered (24 x 833 = 19,992 cycles) and B not (52 x 333 =
       17,316) passed validation, but B's readout waited for A's drain and the next A frame was
       held about 1,750 cycles at every boundary. A commit that turns SPATIAL off held one
       boundary the same way.
     - major
     - In INTERLEAVE FRAME_SHORT checks both profiles against the longer processing time when
       either sets SPATIAL. The one held boundary after a commit that clears SPATIAL is
       specified.
     - ``top_spatial_short_frame`` (no held boundary), ``top_spatial_commit_off`` (exactly one
       held boundary, last point within 20,000 cycles), ``top_spatial_reasons``,
       ``regs_seed1`` to ``regs_seed4``
   * - SR-5
     - Flags ORed over every present neighbour whatever its weight. With identity weights a
       clamped or saturated neighbour flagged the channel, so identity weights were not
       bit-identical to SPATIAL clear.
     - minor
     - A neighbour's flags are ORed only when its weight is nonzero.
     - ``top_spatial_flags`` (identity weights against SPATIAL clear, 630 points identical)

Adaptive shot counts
--------------------

The plan of adaptive shot counts and the specification's sections on slot selection, the AUTO
state, the commit checks, the corrections, intensity and zoom tracks were read against the
requirements. Each fix below is part of the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - AR-1
     - Two shots per frame at a period of 18,000 cycles with dither of plus or minus 255. A frame
       completes about 17,000 cycles after its close, close to the next boundary, so whether frame
       k ran with the AUTO results of frame k - 1 depended on the dither and on point-stream
       backpressure. ``lrp_zoom`` applied its track updates at completion with the same flaw.
     - major
     - ``lrp_adapt`` and ``lrp_zoom`` apply a frame's staged results at the boundary of the frame two
       later, the next boundary on the same buffer, so frame k reflects exactly the frames up to
       k - 2.
     - ``top_adapt_long_frame`` (AUTO windows at 2 shots and AUTO shifts at 31 shots of 18,000
       cycles, dither of 255 cycles, point stream ready 30% of the time)
   * - AR-2
     - With 100 shots and SHIFT_MAX 7 a channel at shift 7 has one selected shot (S_c = 1). Pile-up
       correction with S = 1 clamps nearly every bin, and AUTO rose and fell on such channels. A
       suppressed slot 0 gave S_c = 0, for which no formula was stated.
     - major
     - Validation refuses ADAPT when ``ceil(shots / 2^SHIFT_MAX) < 16`` (reason 14). An AUTO result
       is applied only when every selected slot of the channel fired. Every formula is stated at
       S_c = 0, where it gives 0.
     - ``top_adapt_fewest_shots`` (1,921 shots at SHIFT_MAX 7 run, 1,920 refused),
       ``top_adapt_reasons``, ``top_adapt_safety_dither`` (selected slots suppressed under dither,
       a frame with ``count[3]`` 0 and ``count[0]`` 5)
   * - AR-3
     - Zero ambient pinned dark channels at SHIFT_MAX. With sigma 0 any stray count has confidence
       255, so a rule on confidence alone raised the channel in every frame.
     - major
     - The rule judges the intensity before scaling as well as the confidence, and a rise needs
       ``I >= INT_HIGH`` and ``C >= CONF_HIGH``.
     - ``top_adapt_auto_steady`` (four channels with no ambient and stray counts stay at or fall
       to 0)
   * - AR-4
     - The rule ignored the detection threshold. At k = 5 with confidence marks of 16 and 48
       (1/8 sigma), channels rose and fell in turn.
     - major
     - Validation refuses ``CONF_HIGH < 16 k`` and ``INT_HIGH < 4 INT_LOW`` (reason 15), and a result
       is applied only when the staged frame ran the channel's current shift.
     - ``top_adapt_auto_steady`` (every state read against the model, settled shifts from frame 8
       on, no channel rising and falling in turn), ``top_adapt_reasons``
   * - AR-5
     - Intensity scaled as ``I << s_c`` read 28% high at 400 shots and s_c = 7, because slots 0,
       128, 256 and 384 make four selected shots, not 3.125. Firmware had no count to scale a
       histogram dump with.
     - major
     - Intensity is scaled by ``count[0] / count[s_c]`` through the divider, and the eight counts
       are latched with the LAST_FRAME set (``LF_SHIFT_SHOTS``).
     - ``top_adapt_safety_dither`` (125 shots, suppressed selected slots), ``top_adapt_storm``
       (random shot counts), ``top_adapt_range_plain``, each point and ``LF_SHIFT_SHOTS`` read
       against the model

Packed histogram dumps
----------------------

The plan of packed dumps was read against the requirements, and cases were worked through its
new section. The block and frame sizes, the element counts and the rates were recomputed and
held. Every finding below was fixed in the plan before the RTL was written, and the reason
code 5 and the last-dump registers come from these fixes.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - CR-1
     - A load result that arrived after a frame's first readout word and before its first
       element reached the address generator. The packer had chosen the frame's format at the
       first word and the generator switched tables at the first element, so the frame went
       out as 8,192 raw beats through a packed pattern, or as a packed bit string through a raw
       pattern that had never passed the alignment check.
     - major
     - The histogram stream's pass start moves to the packer's input. A dump frame's first word
       is taken only when the previous frame has left the packer, and in that cycle the pending
       table becomes active with its FORMAT and BASE is sampled.
     - ``top_packed_load_sweep`` (load results in every cycle from 20 before to 20 after a dump
       frame's first word), ``top_packed_storm_part1`` to ``top_packed_storm_part4`` (random RAW
       and PACKED loads under traffic)
   * - CR-2
     - The PACKED check wanted every stride to be a multiple of 8, but a histogram load must
       have stride 1 in dimension 0, so no PACKED load could pass. The plan's rotation example
       put its modifier on dimension 0, which the histogram stream refuses, and the plan said
       nothing of displacements, so a modifier could move a slot off its line.
     - major
     - Dimension 0 keeps stride 1 and no modifier. Its size, every offset, every outer stride
       and every offset or stride displacement must be multiples of 8 elements, else the load
       is refused with reason 5 (PACKED_ALIGN), checked last. Size displacements of outer
       dimensions cannot move a line boundary and are not checked. The rotation example
       modifies dimension 1.
     - ``top_packed_refusals`` (each refusal), ``top_packed_rotation`` (four slots)
   * - CR-3
     - An AUTO frame's dump could not be scaled. The header gave the eight shot counts but not
       the shift of each channel, and the AUTO state has moved on long before a rotated slot is
       read. Raw dumps of AUTO frames had the same gap.
     - medium
     - Header beats 2 and 3 hold the frame's 64 shifts, and ``LF_SHIFTS`` and ``LD_SHIFTS``
       latch them.
     - ``top_packed_modes`` (raw and packed dumps of an AUTO frame with mixed shifts, scaled
       from the header and from the registers against the model)
   * - CR-4
     - A footer of block lengths could not be trusted in a dump read late. The frame's length
       was only in the LAST_FRAME set, which the next frame overwrites, and past a short frame
       the slot still held an older dump whose footer looked valid, so a jump to channel c
       could decode another frame's bins.
     - medium
     - No footer. A one-beat trailer repeats the version, frame number and ID and gives the
       length, so a decoder that walks the widths knows it ended on this frame's trailer. The
       last-dump registers hold the length, format and flags until the histogram stream's next
       frame completes.
     - ``top_packed_rotation`` (slots read back after later dumps of other lengths),
       ``sw_decoder`` (a walk that ends on a stale trailer is refused)

ECC on the histogram SRAM
-------------------------

The plan of ECC on the histogram SRAM was read against the requirements, the whole plan and the
histogram unit as built, and cases were worked through the new section. The review rechecked the
macro count (288), the readout rate, the 1,024-row init sweep and the latency, which hold, and
found five faults. All five were fixed in the plan before the RTL was written.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - ER-1
     - A UE spread through the spatial filter unflagged. With SPATIAL at COLS 8, weights 1/4,
       1/8 and 1/16, the gate off and a flat ambient of 20 counts, a double flip that raised one
       count of channel 9 to 1,556 gave channel 10 about 212 counts at that bin and the corner
       neighbours over 110, so eight channels reported an echo there while only channel 9 was
       flagged.
     - major
     - The UE flag travels on the readout beats and in the channel information like the
       saturated flag, and the spatial filter ORs it over the present neighbours of nonzero
       weight.
     - ``top_ecc_double_spatial`` (double flips in SPATIAL frames at COLS 8, every unflagged
       channel against the model), ``spatial_ue_bp1``, ``spatial_ue_fullrate`` and
       ``spatial_ue_reset`` (zero edge, corner and centre weights)
   * - ER-2
     - The records had no room for the planned UE fields. Bits 62:0 of a point record are
       assigned and bit 63 tells a point from a trailer, and the trailer had only bits 62:56
       free, so neither a per-point flag nor a count and a 64-bit mask in the trailer fitted
       without a format change.
     - medium
     - A flagged channel reports no echoes for its frame, and its zoom tracks and AUTO entry are
       held. The trailer takes one UE bit (56), and the LAST_FRAME set holds the CE and UE counts
       and the mask.
     - ``top_ecc_double_zoom`` and ``top_ecc_double_adapt`` (points, trailer, LF and LD
       registers, and the held tracks and AUTO entries against the model), ``peak_ue``,
       ``zoom_ue``, ``adapt_ue_seed4``, ``out_ue_rotation``
   * - ER-3
     - An injected flip could be overwritten unseen. With every event on one bin an update of
       that row is in flight in every cycle. The injection fired on the write of update A while
       update C had already read the row and forwarded A's clean row, so C's write replaced the
       flipped word before any decode and ECC_INJECT read fired with no CE in the frame.
     - medium
     - An injection fires only on a write whose row has no younger update in flight, and stays
       armed otherwise. The specification states that a flip between a row's read and its write
       is overwritten and not counted.
     - ``top_ecc_hot_bin`` (injection armed on the hot row, flips overwritten mid-storm),
       ``hist_seed1`` to ``hist_seed3`` (injections on hot rows with the CE counted once),
       ``top_ecc_random`` (flips only in rows with nothing in flight)
   * - ER-4
     - The address term could not catch every wrong-row read. Eight check bits cannot give 11
       address bits distinct syndromes for every difference. For one matrix, 7 of the 2,047
       nonzero address differences decoded clean and 576 were miscorrected.
     - medium
     - The specification claims only that an address differing in one or two bits, the buffer
       bit included, gives a UE.
     - ``top_ecc_address`` (backdoor address faults of one and two bits, row and buffer), the
       codec proof ``lrp_ecc`` (every one- and two-bit address difference), ``model_selftest``
   * - ER-5
     - The four-lane pattern could not be zero-drop. Bins 64, 80, 96 and 112 of one channel in
       one cycle are four different bins of one bank, which the lane combiner does not merge, so
       four pushes a cycle against one pop fill the bank queue in five cycles and three of four
       updates are dropped, as in the block before.
     - minor
     - The zero-drop pattern for row hazards is all four events of a cycle on one bin that moves
       cycle by cycle over the four lanes of one row.
     - ``hist_seed1`` to ``hist_seed3`` (that pattern at four events a cycle over 100,000 events
       with and without flips, zero drops), ``top_ecc_hot_bin``

Review of version 1.5
---------------------

Version 1.5 as built, with its constraints and its sign-off and test scripts, was read against
the requirements and the specification. Each fault below was shown with a legal input, or, for a
gap in the tests (VR-11), with a deliberate test bug on a copy of the RTL. Each was fixed in the
RTL, the specification, the constraints, the scripts or the tests.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - VR-1
     - The eye-safety window was 333,333 cycles, 999,999 ns at 3.0 ns. With a cap of 1 and a
       slot every 333 cycles, two triggers 333,333 cycles apart both fired, so one 1 ms window
       held two shots, and a faster clock shortened the window further.
     - critical
     - The specification states the fastest clock (333.5 MHz, 333.33 MHz + 0.05%), and the window
       is 333,500 cycles, 1 ms at that clock.
     - ``shot_seed1`` to ``shot_seed3`` (the window's edges at release and between fires, typed
       from the specification), ``top_safety_window``, ``top_safety_ring_edges``,
       ``safety_small``, the limiter proof of ``make formal``
   * - VR-2
     - The fine-window pass floored the pre-window share to whole counts. At 25 to 40 shots with
       returns in the first ``tau_f`` fine bins of each window, 0.34% to 1.13% of peaks by mode
       lay more than 1/64 bin from a float64 estimator with the share spread evenly, against a
       target of 0.1%.
     - major
     - W, D, D' and E carry 8 fraction bits for every corrected channel, and the log2 takes
       24-bit values. Coarse channels and bins from ``tau_f`` on keep their values bit for bit.
     - ``top_range_fine_share_k5``, ``top_range_fine_share_k1``, ``top_fine_share_wide_shift``,
       ``bgest_fine_share_bp3``, ``bgest_fine_share_fullrate``, ``bgest_log2_sweep``
   * - VR-3
     - The dead-time exposure S x U was sized for a gate of at most 2^14 ticks, but validation
       accepts gates up to 32,767 ticks. A gate of [0, 16,385) at BIN_SHIFT 5 tripped an
       assertion, and with more than 32,768 fired shots the divisor wrapped and the ambient level
       of a FINE_PILEUP windowed channel was wrong.
     - major
     - S x U, the difference and the divisor are sized for every accepted gate, and the
       assertions state the real bounds.
     - ``top_ambient_wide_gate``, ``top_ambient_wide_gate_long``, ``bgest_wide_gate_bp2``,
       ``bgest_wide_gate_fullrate``
   * - VR-4
     - With the point stream stalled until the trailers of both buffers waited, the two
       trailers left in consecutive cycles and an assertion that forbade frame done in two
       consecutive cycles failed, although every consumer takes frame done per buffer.
     - minor
     - The assertion is replaced by the per-buffer invariant: one frame done per trailer.
     - ``top_trailers_back_to_back``, ``top_trailers_back_to_back_dump``, ``out_trailer_pair``
   * - VR-5
     - Every output had a minimum delay of +100 ps, so its hold requirement was -80 ps and no
       path between units or to the neighbouring dies was ever checked for hold.
     - major
     - Outputs have a minimum delay of -100 ps, the 100 ps after the edge that every input
       assumes.
     - ``make pnr`` of ``lrp_shot``, ``lrp_bgest`` and ``lrp_out`` (hold at BC)
   * - VR-6
     - ``make pnr`` and ``make synth`` exited 0 with negative slack, router DRC faults or
       endpoints under the margin, and no target checked for unrouted nets.
     - major
     - Both targets fail on each sign-off figure, and on a report line they cannot read.
     - ``make pnr``, ``make synth``
   * - VR-7
     - The known failure of ``out_random_seed1`` in the coverage build was keyed by test name
       only, so ``make test`` excused the same test in the simulator and the mutant runner left
       it out of the tests that may kill a mutant.
     - medium
     - Each known failure names the builds it concerns.
     - ``make test``, ``make coverage``, ``make mutants``
   * - VR-8
     - Few-shot fine-window frames with the centroid method at ``s_c = 0``. The limits of the
       outer weights at 16 times the far-side drop turned the last bit of a drop of a few LSBs
       into up to 16 LSBs of an outer weight, so more than 0.1% of centroid peaks lay beyond 1/64
       bin of the float64 estimator.
     - major
     - Every centroid echo shares its outer weights by the drops, the rule that channels with
       ``s_c > 0`` already had. Centroid points of earlier releases' settings change.
     - ``top_range_fine_few_shots``, ``range``, ``range_accuracy_model``
   * - VR-9
     - Frames of different profiles under INTERLEAVE. A frame inside the stated latency scope
       gave its last point 22,454 cycles after its last slot, because its readout waited for the
       previous one, which had itself waited.
     - medium
     - The interface specification states the scope over the chain of frames whose readouts
       wait on each other (Processing). The block is unchanged.
     - none, a change of the specification only; ``top_latency``, ``top_fine_latency``,
       ``top_spatial_latency`` and ``top_adapt_latency`` measure the bound inside the scope
   * - VR-10
     - A SAFETY_CAP write that lowers the cap three cycles before a slot at which the count
       reaches the new cap. The trigger fired, although the specification applied the new cap
       from the third cycle after the write.
     - minor
     - The specification applies a new cap from the fourth cycle after the write, as every path
       of the block does. The block is unchanged.
     - ``shot_seed1`` to ``shot_seed3`` (the cap input's timing); the top-level checker does not
       judge slots near a cap write (README, Known issues)
   * - VR-11
     - A commit under COARSE with profile A's ZOOM and MANUAL bits set, or under INTERLEAVE with
       a profile's ZOOM bit clear and MANUAL set, each with a valid manual window past that
       profile's limit. The profile does not run zoom binning, so code 9 must not be reported.
       Every test of code 9 used a profile that runs zoom, so a test bug on a copy of the RTL
       that took profile A as running zoom binning in every INTERLEAVE commit and whenever its
       ZOOM bit was set passed the register unit's tests and the seven top-level cases that
       commit zoom or INTERLEAVE settings.
     - medium
     - No RTL change. The register unit's ``zoom_window`` test crosses MODE 0 to 3 with both
       profiles' ZOOM and MANUAL bits, a top-level case makes such commits at the ports, the
       model's self-test checks its rule on the same cross, and the test bug is mutant row 108.
       The specification states that MODE 3 is validated as COARSE.
     - ``regs_seed1`` to ``regs_seed4`` (``zoom_window``), ``top_commit_zoom_scope``,
       ``model_selftest``, row 108 of ``make mutants``
   * - VR-12
     - Plain ``make pnr`` after ``make synth`` laid out the whole block of 568,753 cells, far past
       the 40,000 up to which a block is laid out whole. Global route stopped on congestion, so
       the target failed, and no unit was laid out by it.
     - major
     - ``make pnr`` lays out every unit alone, three at a time, and synthesizes the two reduced
       units first. It fails if any unit misses a gate or leaves no status, or if the block
       netlist is older than the RTL.
     - ``make pnr`` (Layout, Results)
   * - VR-13
     - The layout gates passed a net that kept its ROUTED keyword but was open, a net with
       ROUTED in its name and no wire, a port without a minimum or maximum delay, a corner report
       missing its TNS lines or with a line twice, and, at the earlier single-unit target, a flow
       folder left from an earlier passing run.
     - medium
     - The router's own checks count open wiring and ports or endpoints without a delay at the
       end of each layout, and the readers fail on any count above zero, on a missing, repeated or
       unreadable line, and take a wire only from the ROUTED keyword. Each unit's flow folder is
       emptied before its layout.
     - deliberate test bugs on copies of a finished layout's reports, run by hand and not kept
       in the repository (Layout, Constraints and sign-off)
   * - VR-14
     - The new block netlist of ``lrp_shot``, laid out with the committed pairs 27 um apart, left
       one short on M5 at the pin edge of its first MY macro, which followed an even strap, so
       extraction stopped and the layout had no timing after route. More passes of detailed route
       gave the same fault, and with the block moved by one strap the short moved to the second
       MY edge.
     - major
     - The register files of ``lrp_shot`` stand 32.4 um apart with every MY pin edge after an odd
       strap, as in the other register-file units, at 40% utilization so that both pairs fit one
       row.
     - ``make pnr`` of ``lrp_shot``
   * - VR-15
     - Recovery and removal at the reset pins were never timed at sign-off. The floorplan and
       placement steps turn them off until the reset net is buffered, and the SDC that each step
       writes kept them off through the final report. With them on, ``lrp_shot`` had -97.4 ps of
       removal slack at WC and -19.6 ps at BC, from ``rst_ni`` through its input buffer.
     - major
     - The clock tree step turns the checks on again, so its hold repair and every later step
       time the reset pins. The corner report states whether they are timed at sign-off, and the
       reader fails the layout unless they are.
     - ``make pnr`` of every unit on a clean clone with the final corner report (Layout, Results)
   * - VR-16
     - A CI run on a disk that filled up failed with scattered testbench build errors, result
       files of NUL bytes and two tracebacks of the report scripts, and named no cause. The
       report also took an empty or cut list of steps as a passing run of no steps.
     - major
     - ``.ci/run`` stops at once when less than 8 GB is free. The CI report, the test runner and
       the coverage scripts name an empty, cut, NUL-filled or unreadable status file, manifest,
       list or result file and fail the step.
     - ``.ci/run`` with 2.3 GB free (a stand-in ``df``), and planted files on copies
   * - VR-17
     - The mutant runner counted any nonzero exit of the test runner as a kill, so a runner that
       could not read its lists or write its files killed every row it ran.
     - major
     - A row is killed only by the runner's failure line for the test, and anything else is
       reported as a run that did not happen. A simulator build error after the elaboration check
       still counts as a kill (README, Known issues).
     - ``make mutants`` on row 9 (killed) and on a copy whose runner stops with a full-disk error
       (could not run)
   * - VR-18
     - Layout gates that a wrong report could pass: a slack written as -0.0, negative total slack
       beside a positive worst slack, a DRC metric of true or false, a ROUTED keyword in a DEF
       comment, a unit status with extra words, and a log whose readers failed behind a status
       of 0. The gate-level check of outputs passed a run that judged no cycle after the reset.
     - minor
     - Each of these now fails with a named reason, and the gate-level target needs at least one
       judged cycle per case.
     - The readers and the ``make pnr`` summary on planted copies of finished reports, and the
       output check on ``coarse_basic`` in RTL
