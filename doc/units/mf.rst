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
     - 64 products of a signed 8-bit tap and a 26-bit value, each taken as two 13-bit halves
   * - 3 to 6
     - four adder trees of 16 products, one level per stage, 39 bits at the root
   * - 7
     - sign extension to 40 bits

A segment starts at group 0, and at group 128 when the beat's ``windowed`` flag is set. The
window then holds zeros before the group, which gives the zero history of ``lfilter``.

The sum of sixteen 8-bit taps on 26-bit values lies within -2^37 and 2^37, so it never reaches
the 40-bit saturation of the interface specification. Stage 7 only sign-extends the 39-bit sum,
and an elaboration check fails if a change of widths ever makes the sum wider than the output.

Flow control
------------

Every stage advances together while the two-entry output FIFO is not full. The infos pass
through a two-entry FIFO of their own. An info leaves only after the last filtered beat of its
channel has been accepted at ``out_o``, which keeps the order that ``lrp_peak`` expects.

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
