Layout
======

We lay out the units one by one on the stock OpenROAD flow for ASAP7 (``make pnr``), each from
the block's netlist with one configuration (``syn/config.mk``) and one SDC. ``lrp_hist`` is laid
out at 8 channels, from its own netlist (``make synth SYNTH_TOP=lrp_hist
SYNTH_PARAMETERS=ChannelCount=8``). Every routed netlist is proved equal to its RTL by
``make equiv`` with ``EQUIV_TOPS`` and ``EQUIV_NETLIST`` set to the unit and its
``6_final.v``. The reduced histogram unit also needs ``EQUIV_PARAMETERS=ChannelCount=8`` and the
stages of its synthesis as hints (``EQUIV_STAGES=build/synth/lrp_hist.stages``). Without the
hints its routed netlist found no answer within the 3,000 s budget, with 11 compare points open,
and with them it was proved in 13 s.

Register files
--------------

``lrp_shot``, ``lrp_out`` and ``lrp_hist`` hold ``fakeregfile_128x64`` macros. The macro is
8.36 um by 33.6 um, and its 210 signal pins are squares of 0.024 um on M4 along its left edge, at
a pitch of 0.144 um. Its M4 power rails are 0.096 um wide, repeat every 0.384 um and start
0.048 um inside the pin edge, so a pin lies 0.024 um from the nearest rail.

The macros are placed by ``syn/macro_place.tcl`` (``MACRO_PLACEMENT_TCL``), not by the automatic
macro placer:

- Only R0 and MY are used, so the pins stay on M4 in its preferred direction.
- The pin edge lies on an M5 track and the pin centres on M4 tracks. A V4 via on an M5 track
  that runs through the pin centre comes within 0.013 um of a rail. On the pin edge the via's M4
  end stays 0.025 um off the rail.
- Macros stand back to back in pairs, with a channel of ``MACRO_ROWS_HALO_X`` (4 um) beside
  every pin edge. tapcell cuts the rows there, and a soft blockage keeps global placement out.
- Pairs are placed on whole pitches of the M5 straps (5.4 um), with a strap pair in the middle of
  each channel between pairs, so no strap comes within 1 um of a pin edge. No routing blockage
  is added.
- Rows of pairs alternate between the top and the bottom of the core, ``MACRO_ROWS_HALO_Y``
  (2 um) apart.

Before detailed route, ``syn/macro_pin_access.tcl`` (``PRE_DETAIL_ROUTE_TCL``) finds the access
points of every wired macro pin and writes them to ``5_macro_pin_access.rpt``. A pin without one
stops the run.
``syn/read_reports.py pnr`` counts the DRC faults left after route by type and layer and lists
the first of them.

What the placement changed
--------------------------

Each line is one ``make pnr`` run, with the setting named changed on the command line or in a
copy of the placement script. The ``lrp_out`` lines are from its RTL before the timing changes to
the DMA modifier sums and the packer. The DRC count is that of ``5_route_drc.rpt`` after the 20
passes of one call of detailed route, except in the last line.

.. list-table::
   :header-rows: 1
   :widths: 14 50 12 24

   * - unit
     - macro placement
     - DRC faults
     - timing after route
   * - ``lrp_shot``
     - automatic placer, R0 and MY off the track grid, 2 um halo on the pin side
     - 18
     - yes
   * - ``lrp_shot``
     - script, pin edges on M5 tracks, 4 um channels
     - 0
     - yes
   * - ``lrp_shot``
     - script, pin edges on M5 tracks, 2 um channels
     - 0
     - yes
   * - ``lrp_shot``
     - script, pin centres on M5 tracks, 4 um channels
     - 1,595
     - no, extraction stops on shorts
   * - ``lrp_out``
     - automatic placer, R0, R180 and MX off the track grid
     - 389
     - yes
   * - ``lrp_out``
     - script, pin edges on M5 tracks, 4 um channels
     - 0
     - yes
   * - ``lrp_hist`` (8 channels)
     - script, three rows stacked from the top, 30% utilization
     - 24
     - yes
   * - ``lrp_hist`` (8 channels)
     - script, rows at the top and the bottom, 25% utilization
     - 77
     - no, extraction stops on shorts
   * - ``lrp_hist`` (8 channels)
     - the same, with two further calls of detailed route (``syn/route_again.tcl``)
     - 50
     - no, extraction stops on shorts

The automatic placer's faults all lie on M4 at macro pins. In ``lrp_shot`` they are at the one
macro whose M5 track ran through its pins (Tools, Router faults at the register-file pins). In
``lrp_out`` the placer also turned macros to R180 and MX, off both track grids, and we did not
trace each fault. With the pin edges on M5 tracks the router drops a V4 via on every
pin edge, which the checker accepts. The faults left in ``lrp_hist`` lie within 0.2 um of a pin
edge, on V4 and M5, where the router reports more nets than tracks. Most are on the write data
pins, where each data bit of a bank drives four pins of a macro 2.3 um apart (one per lane of the
64-bit word), which the router has to join close to the pin edge. We take this to be the cause,
but did not test it by a change. The further calls of detailed
route took under a minute each in trials, against some 35 minutes for the first call on a loaded
machine.

Closing the M4 strip inside the macro outline between pins with routing obstructions left the
faults of the passes in ``lrp_shot`` near 400, against near 500 without, and is not used.
