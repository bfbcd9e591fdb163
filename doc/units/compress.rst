lrp_out_compress
================

``lrp_out_compress`` turns the dump frames of the histogram readout into the elements of the
histogram stream. A raw frame passes word by word. A packed frame leaves as four header beats,
one block per channel and a trailer beat, in the packed format of the interface
specification. ``lrp_out`` places the unit between its dump input and the
histogram stream's element path.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - meaning
   * - ``in_valid_i``, ``in_ready_o``, ``in_i``
     - readout words; the unit uses ``counts``, ``buffer``, ``last_in_channel`` and
       ``last_in_frame``
   * - ``in_first_i``
     - ``in_i`` is its frame's first word; the parent raises ``in_valid_i`` with it only
       while ``idle_o`` is high
   * - ``format_i``, ``info_i``
     - the frame's format and header fields, taken with an accepted first word
   * - ``idle_o``
     - no element of an earlier frame is left inside
   * - ``out_valid_o``, ``out_ready_i``, ``out_o``
     - elements: a raw word (``wide`` low, counts in ``data[63:0]``) or a packed beat
       (``wide`` high)

``out_o.last`` marks the last word of a raw frame and the trailer of a packed frame, and no
other element. ``out_o.buffer`` is the word's buffer in a raw frame and the first word's buffer
in a packed one. Reset clears every register.

Pipeline
--------

A packed group is known only after its fourth word, because its width is the bit length of the
OR of its 16 counts. The first words of a group wait in slots. The group's last word moves the
whole group and its OR into a hold register, which sends one word per cycle down the pipeline
while the next group collects.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - input
     - the accepted word, with its word index in the group
   * - collect
     - slots for the first three words, the running OR, the hold register
   * - level 0
     - one word out of the hold register, the group's width by a priority encoder
   * - level 1
     - two pairs of counts joined at the width (shift by ``w``), the chunk length
       ``4w`` or ``4w + 5``
   * - level 2
     - the pairs joined (shift by ``2w``), so the word's counts lie back to back from bit 0
   * - offset
     - the width field put in front of a group's first word, the bit offset in the open beat
       (one 8-bit add), whether the chunk completes the beat and whether a channel end leaves
       a partial beat
   * - coarse shift
     - the chunk (up to 69 bits) shifted by the offset's upper three bits into a 196-bit
       window
   * - fine shift
     - the window shifted by the offset's lower four bits
   * - merge
     - the window ORed into the open beat, a full beat pushed into the queue
   * - queue
     - four entries of ``dump_element_t`` (``lrp_out_fifo``)

Every count has zeros above the width, so each join is an OR of shifted parts. The open beat
sends a full beat in the cycle of the chunk that completes it. A chunk is at most 69 bits, so
it completes one beat at most. The padded rest of a channel goes one cycle after the channel's
last chunk, and the next channel's first chunk lands in an empty beat in that cycle and can't
complete one. The header beats go in the four cycles after the first word, long before the first
chunk reaches the merge stage. The trailer follows the frame's last beat, and its length is a
counter that starts at 5 with the first word and counts the block beats.

Rates and backpressure
----------------------

The whole pipeline moves together and stops only in the cycles after the queue became full.
``in_ready_o`` is the inverse of that stop register, so it falls only while the queue is full.
With ``out_ready_i`` high in every cycle the queue holds at most one element, and the readout
never waits in a raw or a packed frame. A group's worst case of 261 bits in four cycles is about
half a beat per cycle. While ``out_ready_i`` is low, the pipeline holds every element in place,
and nothing is lost or reordered.

.. list-table::
   :header-rows: 1

   * - timing, in cycles
     - value
   * - first word accepted to the first header beat at the output
     - 2
   * - frame's last word accepted to its trailer at the output, ``out_ready_i`` high
     - 14 in the frames of zeros and of saturated bins, one less where the last block
       ends on a full beat
   * - trailer accepted to ``idle_o`` high
     - 1

``idle_o`` is a function of registers only, so a dump frame's first word can be accepted in
the cycle after the previous trailer leaves.

Reduced sizes
-------------

The parameters ``CountWidth``, ``GroupBins``, ``WordBins``, ``Channels``, ``GroupsPerChannel``
and ``BeatWidth`` exist for the reduced formal proof. The product takes the defaults (16, 16, 4,
64, 64, 128). The width field has ``$clog2(CountWidth + 1)`` bits. ``Channels`` and
``GroupsPerChannel`` only size the assertions, because channel and frame ends come from the
readout's flags.

A word becomes one token when its chunk with the width field is shorter than a beat. Otherwise
the unit cuts the word into two or more tokens and takes a word only every second (or more)
cycle. At the sizes of the proof (``CountWidth=4``, ``GroupBins=4``, ``WordBins=4``,
``Channels=2``, ``BeatWidth=16``) a chunk would be 19 bits, so a word goes as two tokens of
two counts, and the rule that the readout never waits holds only at the product sizes. With
``WordBins=2`` a word is one token of 11 bits.

A beat narrower than 128 bits carries the low ``BeatWidth`` bits of each header beat. A trailer
narrower than 64 bits carries only the frame's length, from bit 0.

Assertions
----------

The unit checks the parent's rules (a held word while ``in_ready_o`` is low, a first word only
while idle, a channel end at the end of a group and of ``GroupsPerChannel`` groups, a frame end
on the last channel) and its own: a held output while ``out_ready_i`` is low, one push per
cycle, no push into a full queue or while stopped, no full beat in the cycle of a padded rest,
one format inside at a time, ``last`` only on the trailer, a trailer length equal to the beats of
its frame, a frame within the packed bound, and known handshake outputs. Cover points reach the
stop, a trailer, a raw last word, groups of width 16 and 0, a full beat together with a padded
rest, and a padded rest before the trailer.

Testbench
---------

The testbench (``dv/unit/compress``) builds the expected elements from the format, bit by bit,
and compares every element, its ``wide``, ``last`` and buffer. Between frames it checks that
``idle_o`` is high exactly when no expected element is left. The driver raises a first word only
while ``idle_o`` is high and gives the later words of a frame a random ``format_i`` and
``info_i``, which the unit must ignore. Reserved header bits of ``info_i`` are random, and the
unit clears them.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``compress_raw``
     - three raw frames, 70% ready, input gaps
   * - ``compress_zeros``
     - a frame of zeros, 197 beats, ready always high, no readout stall
   * - ``compress_worst``
     - a frame of saturated bins, 8,389 beats, ready always high, no readout stall
   * - ``compress_widths``
     - widths 0 to 16 in turn, every width seen, no readout stall
   * - ``compress_rate``
     - four packed frames and a raw one back to back, ready always high, no readout stall
   * - ``compress_backpressure``
     - packed frames at 30%, 50% and 80% ready, input gaps
   * - ``compress_idle``
     - ``out_ready_i`` held low for 200 cycles after each frame's last word
   * - ``compress_reset``
     - resets at random words of raw and packed frames, each followed by a whole frame
   * - ``compress_random_seed1``, ``compress_random_seed2``
     - random formats, contents (3% saturated bins), ready, gaps and ready holds
   * - ``compress_small_seed1``, ``compress_small_seed2``
     - the reduced sizes with ``WordBins=4`` (top ``tb_lrp_out_compress_small``), 3,000 random
       frames with occasional resets
   * - ``compress_small_reset``
     - the reduced sizes, 300 resets at random words
   * - ``compress_small_pairs``
     - the reduced sizes with ``WordBins=2`` (top ``tb_lrp_out_compress_pairs``)

The stall count is the number of cycles with ``in_valid_i`` high and ``in_ready_o`` low in a
packed frame. It was zero in every test with ``out_ready_i`` always high (``make test-unit``).

Synthesis
---------

``make synth SYNTH_TOP=lrp_out_compress`` gives 9,104 cells, 2,373 registers and 1,514 um2 at
the product sizes, with a worst slack of +1,146 ps by ideal clocks and +804 ps by the layout
estimate, against the 150 ps margin. The worst path by ideal clocks runs from ``in_valid_i``
(900 ps input delay) to the frame's beat counter. The reduced sizes of the proof
(``SYNTH_PARAMETERS="CountWidth=4 GroupBins=4 Channels=2 GroupsPerChannel=2 BeatWidth=16"``)
give 2,208 cells and 578 registers. ``make equiv EQUIV_TOPS=lrp_out_compress``, with
``EQUIV_NETLIST`` set to the product netlist, proved it equal to the RTL.
