lrp_mf
======

``lrp_mf`` filters each value beat into one filtered beat of four outputs and forwards the
channel infos in order. It takes one beat per cycle. A beat is valid at the output 8 cycles
after the cycle in which it was accepted when nothing stalls.

Datapath
--------

The kernel comes from ``snapshots_i[buffer]`` of each beat. Taps at or above
``kernel_meta.length`` are forced to zero, so stale calibration entries never leak into a short
kernel.

.. list-table::
   :header-rows: 1

   * - stage
     - work
   * - 1
     - window of the group and the 15 bins before it, masked taps
   * - 2
     - 128 products of a signed 8-bit tap and a 13-bit half of a value, 21 bits each
   * - 3 to 6
     - eight adder trees of 16 products, one for each lane and half, one level per stage, 25
       bits at the root
   * - 7
     - the high half's sum shifted left by 13 and added to the low half's, 39 bits, sign
       extension to 40 bits

A segment starts at group 0, and at group 128 when the beat's ``windowed`` flag is set. The
window then holds zeros before the group, which gives the zero history of ``lfilter``.

The two halves of a value stay apart until stage 7, so that no stage adds more than 26 bits.
The low half's sum passes below bit 13 unchanged, and the carry chain of stage 7 spans the 26
bits above it. The sum of sixteen 8-bit taps on 26-bit values lies within -2^37 and 2^37, so it
never reaches the 40-bit saturation of the interface specification. Stage 7 only sign-extends
the 39-bit sum, and an elaboration check fails if a change of widths ever makes the sum wider
than the output.

Timing
------

The unit alone was synthesized for the ASAP7 slow corner at 3.0 ns with the block's constraints
(``make synth SYNTH_TOP=lrp_mf``). The unbuffered figure is the worst slack with ideal clocks
and fan-out wires, and the estimate adds wires, clock tree and port buffers.

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - registers
     - worst slack, unbuffered
     - worst slack, estimate
   * - halves joined in each product of stage 2
     - 49,008
     - 6,637
     - +86 ps
     - +201 ps
   * - halves apart up to stage 7
     - 52,994
     - 7,673
     - +885 ps
     - +746 ps

The joined products missed the clock by up to 21 ps, unbuffered, in the synthesis of the whole
block (``make synth``). With the halves apart no path of the unit is among the 20 worst of the
whole block, which end at +230 ps.

Flow control
------------

Every stage advances together while the two-entry output FIFO is not full. The infos pass
through a two-entry FIFO of their own. An info leaves only after the last filtered beat of its
channel has been accepted at ``out_o``, which keeps the order that ``lrp_peak`` expects. The
FIFO holds the whole ``channel_info_t``, so the variance level ``ambient_var`` travels with the
ambient level unchanged.

Assertions
----------

The unit asserts that its outputs hold while stalled, that neither FIFO overflows, that an info
never leaves ahead of its channel, that the kernel length is 1 to 16 and that the groups of a
channel arrive in order.

Tests
-----

``dv/unit/mf/model.py`` filters each segment with an exact integer convolution and checks it
against ``scipy.signal.lfilter``. The frames cover kernels of 1 to 16 taps, random, all-127 and
all-minus-128 taps, steps at the segment edge and the channel ends, and full-scale values. The
full-scale frames must reach both ends of the sum, 16 x 127 x (2^26 - 1) and
-16 x 128 x (2^26 - 1), which checks the width of every adder level. The testbench drives beats,
infos and the output ready at random rates.

The unit carries each info whole, ``ue`` included. With ``+ue_pct`` (``mf_ue_bp2``) the testbench
sets ``ue`` on that share of the infos it drives and expects it on the same infos at the output.

The model writes the infos it drives (``infos.txt``) and the infos the unit must forward
(``infos_expected.txt``) as two files. The expected infos take buffer, channel, segmenting and
frame end from the model's own list of filtered channels, so a wrong value in the stimulus fails
the test. The testbench also checks every forwarded info against the last filtered beat of its
channel. The variance levels are drawn apart from the ambient levels and written one a line in
``variances.txt`` and ``variances_expected.txt``, which the testbench merges into the two lists,
so a unit that dropped ``ambient_var`` or forwarded the ambient level in its place would fail.
