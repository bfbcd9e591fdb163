Histogram unit
==============

``lrp_hist`` keeps the two histogram buffers. Each buffer is 16 banks, and each bank is one
``lrp_hist_ram`` of 1,024 rows of 72 bits, 32 RAMs in all. Because each buffer has its own RAMs,
a bank RAM is used either by the update pipeline of an accumulating or draining buffer or by the
readout of the processing buffer, and never by both. No port arbitration is needed, and
accumulation never waits for the readout.

Rows
----

A (channel, bin) pair lives in bank ``bank_of(channel, bin)`` at bank address ``a = {channel,
bin[9:4]}``. Four bank addresses that differ only in their two low bits form a row, so row ``r =
a >> 2 = {channel, bin[9:6]}`` holds bins b, b + 16, b + 32 and b + 48 of one channel, lane
``k = bin[5:4]`` in data bits ``16k + 15`` to ``16k``. A channel therefore has 16 rows in every
bank. Every access, update or readout, reads or writes the whole row.

The stored word is the row's 64 data bits and, in bits 71:64, its check byte over the data and
the row's address ``{buffer, r}`` (``ecc_check`` of ``lrp_pkg``). The zero code word of a row has
zero data and the check byte of its address alone, so it differs between rows and between the
two buffers. The decoder ``lrp_ecc_dec`` corrects one flipped bit and classifies the read as
clean, corrected (CE) or uncorrectable (UE). A UE's data is used as read.

Row RAM
-------

``lrp_hist_ram`` is one bank of one buffer. Its read data is registered, and a read and a write
of one row in one cycle return the old word. Every write is a whole row.

.. list-table::
   :header-rows: 1

   * - port
     - width
     - meaning
   * - ``read_enable_i``, ``read_row_i``
     - 1, ``RowBits``
     - read of a row, data on ``read_data_o`` in the next cycle
   * - ``read_data_o``
     - 72
     - stored word, held until the next read
   * - ``write_enable_i``, ``write_row_i``, ``write_data_i``
     - 1, ``RowBits``, 72
     - write of a whole row

The rows sit in data RAMs of 128 x 64 bits and one check RAM of 128 x 64 bits. Row r is in data
RAM ``r >> 7`` at row ``r & 127``, and its check byte is byte ``r >> 7`` of the check RAM's row
``r & 127``. A write updates one data RAM and one byte of the check RAM, with the byte mask of
``lrp_ram_1r1w_bytes``. A bank of 1,024 rows takes 8 data RAMs and a bank of 128 rows one, and
the check RAM then keeps one byte per data RAM.

- With ``LRP_ASAP7_MACROS`` each 128 x 64 RAM is one ``fakeregfile_128x64`` macro, the data RAMs
  through ``lrp_ram_1r1w`` and the check RAM through ``lrp_ram_1r1w_bytes``, whose byte mask
  drives the macro's bit mask. The histogram takes 32 x 9 = 288 macros at 64 channels. This is
  the count of the mapping. Synthesis was not run to confirm it.
- The simulation build keeps the same mapping in behavioural arrays, eight data arrays and a
  check array written by byte mask, so the tests run the wrapper's mapping and a flipped check
  bit lands where the macros would hold it.
- Arrays that are too small for a macro (4,096 bits or less) stay in flops in the macro build,
  as for every other RAM of the block.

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
- Each bank runs a row read-modify-write pipeline (``lrp_hist_bank``) that takes the queue head
  every cycle. Its stages are pick, issue (RAM read), decode (correct and classify), add (lane
  increments with saturation, then encode) and write. Entries carry per-lane increments.
- The counts, saturation flags, UE flags and buffer states are kept in ``lrp_hist`` and
  ``lrp_hist_ctrl``.

The bank pipeline never stalls. An entry that meets its row one stage ahead merges into it lane
by lane and disappears. An entry that meets its row further ahead goes on, but takes the row
written by the older entry as its base instead of its own RAM read, which returns the old word. With
both rules any row sequence, the same row in every cycle included, runs at one update per cycle,
and an update rewrites (scrubs) a corrected row.

The sum of each lane is saturated at 0xFFFF. The amount above it is reported in the buffer's
``saturation_lost``, and the channel's saturation flag for that buffer is set. A UE in an
update's read sets the channel's UE flag for that buffer.

``lrp_hist`` selects each RAM's write among the init sweep, the readout's clear and the bank's
write, applies an armed injection to one write, and sums the used reads of each cycle into
``ecc_events_o``. The readout's row reports (``ecc_read_o``) count with the banks' reports.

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
     - the init sweep wrote its last row
   * - FREE
     - ACCUMULATING
     - ``boundary_i`` for the buffer, visible the next cycle
   * - ACCUMULATING
     - DRAINING
     - the buffer's close, visible four cycles after ``close_valid_i``
   * - DRAINING
     - PROCESSING
     - the buffer is drained, the readout has issued every beat of the other buffer, and the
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
has issued its last beat, and its beats follow the first buffer's beats in order.

After reset the init sweep writes the zero code word of its buffer to one row of all 32 RAMs
per cycle, 1,024 cycles in all. ``init_done_o`` rises in the cycle both buffers become FREE.

Readout
-------

The readout engine (``lrp_hist_readout``) delivers the PROCESSING buffer channel by channel,
bins ascending, four bins per cycle. It reads each row once, at its first lane, and holds the
other three lanes until their turn.

The 16 groups of a block of 64 bins of one channel share one row in each of the 16 banks. The
first four groups of the block (lane 0) read the 16 rows, four banks per group, and every later
group takes its counts from the held lanes:

.. list-table::
   :header-rows: 1

   * - groups of the block
     - lane
     - counts from
   * - 0 to 3
     - 0
     - the rows read in that cycle, after decoding
   * - 4 to 7
     - 1
     - lane 1 held from group g - 4
   * - 8 to 11
     - 2
     - lane 2 held from group g - 8
   * - 12 to 15
     - 3
     - lane 3 held from group g - 12

The bank of a bin depends only on its channel and its four low bits, so group g and groups g + 4,
g + 8 and g + 12 use the same four banks in the same order. The held lanes are 4 sets of 4 rows
of 48 bits. A read drives ``bank_enable_o`` for its four banks, and the same cycle writes
``clear_word_o``, the zero code word of ``row_o`` in ``buffer_o``, to those rows. The RAM returns
the old word, so the buffer is clear when the readout has passed.

.. list-table:: Readout pipeline
   :header-rows: 1

   * - stage
     - work
   * - issue
     - beat position, RAM read and clear of lane 0 groups, channel flags sampled
   * - RAM
     - each decoder's row selected from the 32 RAM outputs and registered
   * - decode
     - rows decoded by four ``lrp_ecc_dec`` at ``{buffer, row}``, lanes 1 to 3 held, beat built
       from decoded or held lanes and written to the skid buffer
   * - skid
     - four beats, head on ``readout_o``, and ``ecc_read_o`` valid for the rows decoded in the
       cycle before

The row select and the decoder sit in separate stages. With both in the RAM stage, synthesis of
``lrp_hist_readout`` alone at the slow corner (``make synth SYNTH_TOP=lrp_hist_readout``) left
137 ps of the 3,000 ps clock by the layout estimate, below the 150 ps that every stage must
keep. With the stages split it left 1,089 ps. That run sees ``read_data_i`` as ports of the
unit, not as the macros' outputs, and the whole histogram unit was not synthesized.

A beat is issued only while the four-entry skid buffer has room for it, counting the beats still
in the RAM and decode stages. A beat can leave three cycles after its issue, so at full rate
three entries are reserved, one is spare, and a buffer's readout takes 16,384 cycles when both
consumers take a beat every cycle. Two buffers back to back took 32,774 cycles from the first
start to the last beat (``make test-unit TESTS=hist_readout_seed1``).

The skid buffer's head is ``readout_o`` for both consumers. ``readout_valid_o`` and
``dump_valid_o`` are each high while the beat is present and that side has not taken it. The
beat leaves when both sides have taken it, so the dump gets the same counts as the processing
side. ``saturated`` carries the channel's flag, and ``last_in_channel`` and ``last_in_frame``
mark the last group of a channel and of the buffer.

Corrected data is used for a CE, and the data as read for a UE. ``ue`` is set on every beat of a
channel whose UE flag ``ue_i`` was set by an update, and otherwise from the beat that carries the
first lane of the channel's first UE row to the channel's last beat. A UE row's first lane
comes in the first four groups of its block, so a UE is flagged no later than the first beat
that carries one of its counts.

``ecc_read_o`` has one entry per decoder, registered. It is valid in the cycle after the decode
for every row read, with the buffer, bank, row, class and syndrome. ``lrp_hist`` counts it for
the frame being processed and sets the channel's UE flag from it.

Testbench backdoor
------------------

The simulation build of ``lrp_hist_ram`` has testbench-only functions and tasks (left out under
``SYNTHESIS`` and in the macro build). The top-level testbench reaches them through
``tb_lrp_hist_backdoor``, which it instantiates with its clock. The RAM of bank b and buffer f is
``tb_lrp_top.u_dut.u_hist.gen_bank[b].gen_ram[f].u_ram``. A unit testbench can set another root
with the define ``LRP_HIST_ROOT``.

.. list-table:: Tasks of ``tb_lrp_hist_backdoor``
   :header-rows: 1

   * - task
     - effect
   * - ``flip(buffer, bank, row, bit_index)``
     - inverts one stored bit: data bit ``bit_index`` for 0 to 63, check bit j for 64 + j. An
       index of 72 or more changes nothing.
   * - ``peek(buffer, bank, row, word)``
     - returns the stored 72-bit word in ``word`` (check byte in bits 71:64, lane k of the data
       in bits ``16k + 15`` to ``16k``)
   * - ``poke(buffer, bank, row, word)``
     - replaces the stored word
   * - ``read_fault(buffer, bank, row, buffer_xor, row_xor)``
     - the next read of the row returns the word that row ``row ^ row_xor`` of buffer ``buffer ^
       buffer_xor`` in the same bank holds at the call. The stored word is not changed.

The arguments are ``buffer_t``, ``bank_t``, ``hist_row_t``, an unsigned bit index and
``ecc_word_t`` from ``lrp_pkg``. These rules apply to every call.

- Calls must come while the clock is low, for example after a falling edge. A call with the
  clock high stops the run.
- A call takes effect at once. The next rising edge reads the changed word, and a write at that
  edge replaces it.
- A read fault is spent by the next read of the row from any path: an update's read (even one
  whose data is then replaced by a row still in flight), the readout's read or a RAM read of any
  other kind. A second fault on the same row before that read replaces the first. The RAM ignores
  the fault's word for everything but that one read.
- Each call is a handshake of a few evaluation rounds within its time step. Verilator stops the
  run when a time step needs more than 10,000 rounds, so a testbench spreads thousands of calls
  over several falling edges. 32,768 calls in one time step exceeded it.
- On the synthesized netlist a stand-in with the same tasks fails the run at the first call.

A unit testbench can call the RAM's own functions directly: ``backdoor_peek(row)`` returns the
word, and ``backdoor_poke(row, word)``, ``backdoor_flip(row, bit_index)`` and
``backdoor_read_override(row, word)`` act as above.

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
- The saturation and UE flags of a buffer clear at its boundary.
- The readout raises ``ue`` on the beat that carries the first lane of a UE row, the latest beat
  the specification allows, and not earlier in the channel.

Limits
------

A bank serves one new row per cycle. Four updates per cycle are sustained for uniform random
bins, for every event on one bin, for all four events of a cycle on one bin that moves over the
four lanes of a row, and for all channels on one bin when the four lanes of a cycle carry random
channels. Lanes that carry four different rows of one bank in every cycle, such as channels c,
c+16, c+32 and c+48 on one bin, exceed the bank's rate and fill its queue after about five
cycles. The updates that do not fit are dropped and counted.

The readout needs at least four banks and a block of at least four lanes in one channel, so
``BinCount`` must be at least ``4 * BankCount``. The check RAM holds one byte per data RAM, so a
bank has at most 1,024 rows.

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
     - readout beats in the skid buffer, counting the beats in the RAM and decode stages

Verification
------------

The unit testbench drives the unit as the sequencer, the ingress and both readout consumers do,
and compares every readout beat with a reference histogram kept in the testbench. Both consumers
stall at random, with long stalls now and then. The RAMs start from random contents, so the init
sweep must clear them. Every frame close carries eight different counts and complete bits
derived from one stimulus word, and the testbench compares ``frame_shots_o`` of the buffer with
them when the buffer enters DRAINING and in every cycle it is PROCESSING.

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
     - reset in the middle of traffic, then a full frame, with an injection armed during the
       init sweep that must wait for a later write
   * - ``four_lanes``
     - 100,000 events at four per cycle on one bin that moves cycle by cycle over the four lanes
       of one row
   * - ``hot_flips``
     - the one-bin and four-lane patterns over 100,000 events each with planted flips and an
       injection armed on the hot row, then 100,000 events on uniform random bins with flips
   * - ``flips``
     - random flips under overlapping frames and random traffic
   * - ``double``
     - double flips at quiet times (data used as read, the channel flagged), a readout cycle
       with two UEs, and address faults through the read override
   * - ``inject``
     - single, double and any-row injections between bursts, and one on a readout clear

The sub-tests from ``four_lanes`` on form the group ``ecc`` (``hist_ecc_seed4`` and
``hist_ecc_seed5`` run it). A scoreboard follows every planted flip from the RAM ports and the
buffer states only, and checks ``ecc_events_o``, the capture and all 128 UE flags in every cycle.
The random, one-bin, wall, four-lane and hot-flip sub-tests print the measured drop count
against the target of zero.

Two more testbenches check the row RAM and the readout on their own.

.. list-table::
   :header-rows: 1

   * - test
     - checks
   * - ``hist_ram_seed1``, ``hist_ram_seed2``
     - RAMs of 1,024, 256 and 128 rows under 40,000 cycles of random reads and writes, biased
       to one row so that reads meet writes of it, against a reference array, with random
       peeks, pokes, flips and read overrides. At the end every row of the 1,024-row RAM must
       sit in its data array and check byte.
   * - ``hist_ram_asap7``
     - the same in the macro build on the behavioural macro model, with the placement read
       from the macros
   * - ``hist_readout_seed1``, ``hist_readout_seed2``
     - three rounds of both buffers read back to back, the first at full rate and the others
       under random stalls, with random, sparse and near-saturated counts. Each buffer gets 40
       single flips, 6 double flips and 6 read faults of one or two address bits (buffer bit
       included) through ``tb_lrp_hist_backdoor``. Every beat on both sides, every row report
       with its class and syndrome, the CE and UE totals, the ``ue`` flag of every beat and the
       zero code word in every row after the readout are checked.

The readout testbench decodes with its own model of the code, written from the description in
the interface specification, and uses ``ecc_check`` of ``lrp_pkg`` only for the check byte.

The conservation proof and its simulation are described in the verification notes, section
Proofs.
