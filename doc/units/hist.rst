Histogram unit
==============

``lrp_hist`` keeps the two histogram buffers. Each buffer is 16 banks of 4,096 x 16 bits, one
``lrp_ram_1r1w`` per bank and buffer, 32 RAMs in all. Because each buffer has its own RAMs, a
bank RAM is used either by the update pipeline of an accumulating or draining buffer or by the
readout of the processing buffer, and never by both. No port arbitration is needed, and
accumulation never waits for the readout.

A (channel, bin) pair lives in bank ``bank_of(channel, bin)`` at address ``addr_of(channel,
bin)`` from ``lrp_pkg``. The four bins of an aligned group of one channel sit in four banks at
one address, so the readout takes a group in one cycle.

Update path
-----------

Updates pass through four blocks.

- The lane combiner (``lrp_hist_combine``) merges the lanes of one cycle that carry the same
  buffer, channel and bin into the first such lane, with an increment of 1 to 4. It registers
  the bank and address of every lane.
- The crossbar (``lrp_hist_xbar``) pushes each lane into the queue of its bank. Every bank queue
  (``lrp_hist_queue``) takes up to four pushes a cycle and holds 16 entries. The entries carry
  their buffer, so one queue serves both buffers. Lanes that find too few free entries are
  dropped, and their increments are reported as dropped events of their buffer.
- Each bank runs a read-modify-write pipeline (``lrp_hist_bank``) that takes the queue head
  every cycle. Its stages are pick, issue (RAM read), read (add) and write (saturate and write).
- The counts, saturation flags and buffer states are kept in ``lrp_hist`` and
  ``lrp_hist_ctrl``.

The bank pipeline never stalls. An entry in pick whose buffer and address match the entry in
issue adds its increment to that entry and disappears. An entry in pick that matches the entry
in read goes on, but takes the word written in the following cycle as its base instead of its
own RAM read, which returns the old word. With both rules any address sequence, the same
address in every cycle included, runs at one update per cycle. A merged increment is at most 8.

The sum is saturated at 0xFFFF. The amount above it is reported in the buffer's
``saturation_lost``, and the channel's saturation flag for that buffer is set.

.. list-table:: Update path latency
   :header-rows: 1

   * - step
     - cycle
   * - update on ``updates_i``
     - t
   * - combined lane pushed into its queue
     - t+1
   * - RAM read of an empty queue's first entry
     - t+4
   * - RAM write
     - t+6
   * - drop on ``counts_o``
     - t+2
   * - saturation loss on ``counts_o``
     - write + 2

Buffer states
-------------

``lrp_hist_ctrl`` keeps the state of each buffer and a per-bank, per-buffer count of entries
between the queue push and the RAM write. A buffer is drained when every bank reports its count
at zero.

.. list-table::
   :header-rows: 1

   * - from
     - to
     - when
   * - (reset)
     - PROCESSING
     - reset, for the whole init sweep
   * - PROCESSING
     - FREE
     - the init sweep wrote its last address
   * - FREE
     - ACCUMULATING
     - ``boundary_i`` for the buffer, visible the next cycle
   * - ACCUMULATING
     - DRAINING
     - the buffer's close, visible four cycles after ``close_valid_i``
   * - DRAINING
     - PROCESSING
     - the buffer is drained, the readout has issued every read of the other buffer, and the
       buffer is next in frame order
   * - PROCESSING
     - FREE
     - ``frame_done_i.valid`` for the buffer, visible the next cycle

The close is held for three cycles so that the drain flags already include the pushes of the
frame's last updates when the buffer enters DRAINING. ``frame_shots_o[b]`` takes the close's
``frame_shots_t`` (the eight counts per shift and the eight complete bits) in the cycle the
buffer enters DRAINING. It is a register per buffer and holds until the buffer's next close, so
it is stable for the whole processing of the frame. The close pipeline carries the whole
``frame_close_t`` without a reset, 137 bits per stage.

Both buffers can be PROCESSING at once. The second one starts its readout as soon as the first
has issued its last read, and its beats follow the first buffer's beats in order.

After reset the init sweep writes zero to one address of all 32 RAMs per cycle, 4,096 cycles in
all. ``init_done_o`` rises in the cycle both buffers become FREE.

Readout
-------

The readout engine (``lrp_hist_readout``) reads the PROCESSING buffer channel by channel, groups
ascending, one group per cycle. It writes zero to the four words in the cycle it reads them,
which the RAM allows because a read returns the old word. A read is issued only while the
four-entry skid buffer has room for its beat, counting the reads still in the RAM, so a
buffer's readout takes 16,384 cycles when both consumers take a beat every cycle.

The skid buffer's head is ``readout_o`` for both consumers. ``readout_valid_o`` and
``dump_valid_o`` are each high while the beat is present and that side has not taken it. The
beat leaves when both sides have taken it. ``saturated`` carries the channel's flag, and
``last_in_channel`` and ``last_in_frame`` mark the last group of a channel and of the buffer.

Rules we chose
--------------

These cases are open in the interface specification, and we handle them as follows.

- While the init sweep runs, both buffers read PROCESSING, so neither is FREE before
  ``init_done_o``.
- A channel is flagged saturated only when one of its bins lost counts. A bin that reaches
  0xFFFF exactly is not flagged.
- A dropped update counts its whole combined increment, so the drop count is in events, like
  the accepted counter.
- An update for a buffer that is not ACCUMULATING is discarded and not counted. The ingress
  never sends one, and an assertion checks it.
- The saturation flags of a buffer clear at its boundary.

Limits
------

A bank serves one new address per cycle. Four updates per cycle are sustained for uniform
random bins, for every event on one bin, and for all channels on one bin when the four lanes of
a cycle carry random channels. Lanes that carry four different addresses of one bank in every
cycle, such as channels c, c+16, c+32 and c+48 on one bin, exceed the bank's rate and fill its
queue after about five cycles. The updates that do not fit are dropped and counted.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``ChannelCount``
     - 64
     - channels
   * - ``BinCount``
     - 1,024
     - bins per channel
   * - ``BankCount``
     - 16
     - banks per buffer, at least 4
   * - ``QueueDepth``
     - 16
     - entries per bank queue
   * - ``SkidDepth``
     - 4
     - readout beats in the skid buffer

The formal harness builds the whole unit through these parameters at 2 channels, 8 bins, 4 banks
and queues of 2 entries. Four banks is the smallest size, because the readout reads the four bins
of a group from four banks in one cycle.

Verification
------------

The unit testbench drives the unit as the sequencer, the ingress and both readout consumers do,
and compares every readout beat with a reference histogram kept in the testbench. Both consumers
stall at random, with long stalls now and then. The RAMs start from random contents, so the init
sweep must clear them. When a buffer enters PROCESSING, a concurrent assertion checks that its
accepted events equal the sum of its RAM words plus its saturation loss plus its drops, with the
RAM sum tracked through the write ports. Every frame close carries eight different counts and
complete bits derived from one stimulus word, and the testbench compares ``frame_shots_o`` of
the buffer with them when the buffer enters DRAINING and in every cycle it is PROCESSING.

.. list-table:: Sub-tests (``+test=NAME``, all by default)
   :header-rows: 1

   * - name
     - traffic
   * - ``random``
     - 100,000 events at four per cycle on uniformly random channels and bins
   * - ``one_bin``
     - 100,000 events at four per cycle on one bin, which saturates it
   * - ``wall``
     - 100,000 events at four per cycle on one bin of every channel, four channels per cycle
   * - ``run``
     - one update per cycle on one bin, then runs over four addresses of one bank
   * - ``same_bank``
     - four bins of one bank in one cycle, every eighth cycle
   * - ``saturation``
     - two bins of one bank far past 0xFFFF with merged increments
   * - ``overlap``
     - frames back to back, so each drain overlaps the next accumulation
   * - ``backpressure``
     - both consumers ready 30% of the time with frequent long stalls
   * - ``edges``
     - an empty frame, and frames whose only updates come in the cycle before the close
   * - ``overflow``
     - four new addresses of one bank in every cycle, which must drop and count
   * - ``reset``
     - reset in the middle of traffic, then a full frame

The first three print the measured drop count against the target of zero.

The conservation proof and its simulation are described in the verification notes, section
Proofs.
