Design review
=============

The plan was reviewed twice by engineers who had no part in it and saw only the requirements and
the plan. They worked concrete cases through it and reported the faults they could show. Every
finding below was fixed in the plan before the RTL was written, and each names the test or run
that covers it. Test names are the entries of ``dv/tests.txt``, run by ``make test`` unless
another target is named.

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
