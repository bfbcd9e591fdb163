lrp_divider
===========

``lrp_divider`` is an unsigned restoring divider that retires one quotient bit per cycle.
``lrp_range`` has two instances in ``lrp_range_divide``, and ``lrp_bgest`` has two.

.. list-table::
   :header-rows: 1

   * - instance
     - dividend, divisor
     - cycles per division
     - divisions per channel
   * - ``lrp_bgest_ambient``
     - 59, 31 bits
     - 60
     - one, the ambient level
   * - ``lrp_bgest_prewin``
     - 32, 10 bits
     - 33
     - two, ``Q_w`` of both windows of the next channel
   * - ``lrp_range_divide``, confidence
     - 51, 35 bits
     - 52
     - one per echo with sigma above 0
   * - ``lrp_range_divide``, intensity ratio
     - 48, 16 bits
     - 49
     - at most one, for the first echo of a new buffer and shift

Both ``lrp_bgest`` instances finish their work of a channel within the channel's 256 cycles, as
the schedule in the ``lrp_bgest`` note shows. The ``lrp_range`` note gives the cycles of its two.

The testbench (``divider``) checks two small widths exhaustively and 20,000 random divisions
each at 44 by 16 bits and at the ratio's 48 by 16 bits, with the latency and the hold of every
result, and a reset in the middle of a division.

.. list-table::
   :header-rows: 1

   * - port or parameter
     - meaning
   * - ``DividendWidth``, ``DivisorWidth``
     - operand widths, also the widths of ``quotient_o`` and ``remainder_o``
   * - ``start_i``
     - takes ``dividend_i`` and ``divisor_i``, only while ``busy_o`` is low
   * - ``busy_o``
     - high for ``DividendWidth`` cycles after the start cycle
   * - ``done_o``
     - one-cycle pulse, ``DividendWidth + 1`` cycles after the start cycle
   * - ``quotient_o``, ``remainder_o``
     - valid from ``done_o`` until the cycle after the next start

A new start may come in the cycle of ``done_o``. A start while busy is ignored, and an
assertion flags it. Each step compares the partial remainder with the divisor in one
``DivisorWidth + 2``-bit subtraction.

A zero divisor gives a quotient of all ones and a remainder equal to the dividend modulo
``2^DivisorWidth``. Callers that can see a zero divisor handle it themselves.
