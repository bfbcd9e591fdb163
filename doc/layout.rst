Layout
======

The block has 568,753 cells after synthesis (``make synth``), far past the 40,000 up to which it
would be laid out whole, so we lay it out unit by unit on the stock OpenROAD flow for ASAP7. Plain
``make pnr``, after ``make synth``, lays out each of the twelve units alone, from one configuration
(``syn/config.mk``) and one SDC (``syn/lrp_top.sdc``). Ten units are taken from the block's
netlist. The histogram unit and the spatial filter are laid out at reduced sizes, from netlists of
their own that ``make pnr`` synthesizes first (Reduced sizes). Three layouts run at a time
(``PNR_JOBS``), each on three threads (``PNR_CORES``), the three longest first. Each unit leaves
its log, its status and its flow folder in ``build/pnr``, and the target prints each unit's
figures and fails if any unit misses a gate.

``make pnr PNR_UNITS="lrp_zoom lrp_peak"`` lays out some of the units, and ``make pnr-one
PNR_TOP=<unit>`` one unit, with ``PNR_NETLIST`` for a netlist other than the block's. The 27 cells
of ``lrp_top`` itself, the two flops of the reset synchronizer, 21 buffers between units and four
small gates, are in no layout.

``make pnr`` does not run the equivalence proofs. A routed netlist is proved equal to its RTL by
``make equiv`` with ``EQUIV_TOPS`` and ``EQUIV_NETLIST`` set to the unit and its ``6_final.v``. A
reduced unit also needs its parameter in ``EQUIV_PARAMETERS`` (``ChannelCount=8`` or
``ColsLimit=2``).

Constraints and sign-off
------------------------

Every unit is laid out from ``syn/lrp_top.sdc``. It has one clock of 3,000 ps with 100 ps of
setup uncertainty and 20 ps of hold uncertainty. Every data port has a maximum delay of 900 ps
and a minimum delay that keeps its value for 100 ps after the edge, which is an input delay of
100 ps and an output delay of -100 ps. A unit's output feeds another unit's input, so both ends
of a wire between units are checked for hold against the same 100 ps, and so are the pins to the
SPAD die, the laser driver and the bus peers.

The targets are gates that fail:

- ``make synth`` fails on any endpoint under the 150 ps margin at the slow corner, by ideal
  clocks or by the layout estimate. Synthesis buffers every net of more than 16 readers itself,
  so that the timing by ideal clocks sees buffer trees like those that layout builds.
- ``make pnr`` fails a unit on negative setup or hold slack at WC or at BC, worst or total and
  written as -0.0 too, recovery and removal at the reset pins included, on a corner with no setup or hold path timed, on any
  router DRC fault left after detailed route, on any net of two or more pins without a wire
  (``syn/routed_nets.py`` on ``6_final.def``), on open wiring, dead ends, rings or joints, and on
  any input or output port without a minimum and a maximum delay, untimed endpoint or unclocked
  register. The wiring, port, endpoint and clock faults are counted by the router's own checks
  at the end of the flow (``6_checks.rpt``, see Tools).
- A report, section or line that the readers cannot find or parse fails the target too, and so
  does a missing block netlist or one older than a file of ``rtl/``, the SDC or the synthesis
  script. A unit passes only when its status holds exit 0 and a time, and its log holds the
  readers' pass line and no FAIL line. The freshness check sees changed and new files but not a
  deleted one, and a netlist given by ``PNR_NETLIST`` is not checked.

The reset reaches every register through one net that is buffered only at placement, so the
floorplan and placement steps time data pins alone (``syn/data_pins_only.tcl``). The SDC that
each step writes keeps that setting, so the clock tree step turns recovery and removal on again
(``syn/reset_pins_timed.tcl``), and its hold repair and every later step time the reset pins.
The first line of the corner report gives whether they are timed as the last step leaves them,
and the layout fails unless they are. ``syn/routed_nets.py`` takes a net as wired by its ROUTED
keyword, and an open that keeps the keyword is found by the router's wiring check.

The fast library gives XOR2x1, XOR2x2 and XNOR2x2 an unconditional non-unate arc from each
input besides the two conditional unate arcs that the slow library has. The timer links the cells
of the slow library, so it leaves the extra arc out with a warning and times each input
at BC by the two conditional arcs, which cover both senses.

Each unit is timed alone against the port budgets, so the paths between units are signed off
only through those budgets. A path that runs from an input port to an output port through logic
alone carries both port delays of 900 ps.

Results
-------

Plain ``make synth`` and then plain ``make pnr`` ran on 2027-01-03 on a clean clone of commit
56aa51c, on 8 cores otherwise idle. ``make synth`` took 92 s and ``make pnr`` 927 s. Every unit
meets setup and hold at WC and at BC, the one call of detailed route left no fault, no net with
two or more pins is left without a wire, and the router's checks found no open wiring, no port
without both delays and no untimed endpoint. Each routed netlist was proved equal
to its RTL without hints by ``make equiv``, run from the same clone. The layout time is the wall
time of the unit's layout within ``make pnr``, three units sharing the machine, and for the two
reduced units it includes their synthesis. The proofs ran two at a time, partly beside a CI run.

In that run the corner report turned the reset pin checks on itself. The report now gives the
setting that the last step leaves in force. On 2027-01-04 both targets ran again on a clean
clone of 074a520, whose flow differs from that of 56aa51c only in the corner report, on six
cores shared with the equivalence proofs and other runs. ``make synth`` took 186 s and
``make pnr`` 2,217 s. Every unit passed, every routed netlist came out byte for byte equal to
the one of 56aa51c, so the table holds for both runs, and every corner report gave the reset
pin checks on as the last step leaves them. The readers of the later commits that also judge
total slack pass on these reports too. Each routed netlist of that run was proved equal to its
RTL without hints, in 3 to 1,927 s (``lrp_bgest`` the longest).

.. list-table::
   :header-rows: 1

   * - unit
     - utilization, set and final
     - cells
     - macros
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - layout (s)
     - equivalence (s)
   * - ``lrp_shot``
     - 40%, 46.6%
     - 9,451
     - 4
     - +717.8
     - +20.3
     - 116
     - 2
   * - ``lrp_zoom``
     - 25%, 27.9%
     - 38,663
     - 0
     - +56.4
     - +20.2
     - 143
     - 9
   * - ``lrp_range``
     - 16%, 19.8%
     - 35,024
     - 0
     - +598.6
     - +18.0
     - 91
     - 67
   * - ``lrp_peak``
     - 18%, 19.7%
     - 22,454
     - 0
     - +674.9
     - +19.7
     - 89
     - 36
   * - ``lrp_ingress``
     - 30%, 34.2%
     - 71,952
     - 0
     - +417.9
     - +18.8
     - 163
     - 65
   * - ``lrp_regs``
     - 28%, 37.3%
     - 143,029
     - 0
     - +459.9
     - +13.7
     - 270
     - 62
   * - ``lrp_bgest``
     - 50%, 54.4%
     - 87,622
     - 0
     - +1,019.3
     - +16.6
     - 173
     - 871
   * - ``lrp_spatial`` (7 slots)
     - 24%, 26.3%
     - 57,223
     - 28
     - +398.5
     - +17.6
     - 622
     - 18
   * - ``lrp_hist`` (8 channels)
     - 45%, 48.1%
     - 228,964
     - 32
     - +342.2
     - +15.1
     - 597
     - 64
   * - ``lrp_out``
     - 35%, 38.9%
     - 88,107
     - 6
     - +691.1
     - +17.8
     - 210
     - 30
   * - ``lrp_mf``
     - 45%, 47.7%
     - 59,744
     - 0
     - +1,242.8
     - +19.3
     - 144
     - 332
   * - ``lrp_adapt``
     - 4%, 5.1%
     - 12,791
     - 0
     - +296.4
     - +27.2
     - 77
     - 4

``lrp_zoom`` meets setup at WC with +56.4 ps, which passes the layout gate but is under the
150 ps that synthesis keeps. Its worst setup path, like that of ``lrp_adapt``, runs from
``boundary_buffer_i`` to ``auto_shifts_o`` and ``auto_windows_o`` through logic alone, so both port
delays fall on it. ``lrp_adapt`` holds the AUTO shift tables in under 1,000 um2 of cells behind
8,464 port bits, so it is set at 4% utilization to give its edge room for the pins.

Hold repair meets hold in every unit. In ``lrp_regs``, whose registers take many input ports
straight, such as the ECC capture, and in ``lrp_shot`` it stops at the flow's limit on inserted
buffers after clock tree synthesis (22,286 and 1,438 buffers) and finishes only after global route
(9,282 and 809 more).

Reduced sizes
-------------

``lrp_hist`` has 91,688 cells and 288 register-file macros in the block, and ``lrp_spatial``
49,724 cells and 76 macros, so both are laid out at reduced sizes, each from its own netlist.
``make pnr`` synthesizes them first into ``build/pnr/reduced``, with the parameters of
``PNR_PARAMETERS_<unit>`` in the Makefile, and prints their synthesis reports. The layout is held
to the layout gates alone, since the synthesis margin is signed off on the full block by
``make synth``.

- ``lrp_hist`` is laid out at 8 channels (``ChannelCount=8``). A bank then has 128 rows, and its
  check bytes make an array of 1,024 bits. That is under the 4,096 bits up to which the RAM
  wrapper keeps an array in flops, so the 32 banks hold their check bytes in 32,768 flops and the
  unit has the 32 data macros alone. At 64 channels the check bytes of a bank fill a macro of
  their own, nine macros a bank, so the layout does not show how the check macros route.
- ``lrp_spatial`` is laid out with ``ColsLimit=2``. Its ring then has 7 slots and 28 macros
  instead of 19 slots and 76, and takes grids of one and two columns. Each slot RAM of
  256 x 104 bits is two macros deep and two wide, and the top 24 data pins of the second column
  are tied off. Every slot is written from the input beat, so each write data bit drives the same
  pin of all 14 macros of its column.

The 8-channel netlist of ``lrp_hist`` misses the synthesis margin, which ``make pnr`` prints
without failing. By the layout estimate the path from ``ecc_inject_i`` to ``ecc_inject_fired_o``
keeps 3 ps, under the 150 ps margin, because it runs through logic alone from an input to an
output. In the block it runs from the injection register of ``lrp_regs`` back to that unit's
registers, and the block's netlist meets the margin. After layout the worst setup slack of the
unit is +342.2 ps at WC. The table gives the reduced netlists' synthesis reports as ``make pnr``
printed them in the run of Results.

.. list-table::
   :header-rows: 1

   * - reduced netlist
     - cells
     - registers
     - macros
     - area (um2)
     - worst slack, ideal clocks
     - worst slack, estimate
   * - ``lrp_hist``, ``ChannelCount=8``
     - 198,399
     - 44,519
     - 32
     - 36,500
     - +346 ps
     - +3 ps
   * - ``lrp_spatial``, ``ColsLimit=2``
     - 38,575
     - 7,085
     - 28
     - 13,213
     - +416 ps
     - +514 ps

Register files
--------------

``lrp_shot``, ``lrp_out``, ``lrp_hist`` and ``lrp_spatial`` hold ``fakeregfile_128x64`` macros.
The macro is 8.36 um by 33.6 um, and its 210 signal pins are squares of 0.024 um on M4 along its
left edge, at a pitch of 0.144 um. Its M4 power rails are 0.096 um wide, repeat every 0.384 um
and start 0.048 um inside the pin edge, so a pin lies 0.024 um from the nearest rail.

The macros are placed by ``syn/macro_place.tcl`` (``MACRO_PLACEMENT_TCL``), not by the automatic
macro placer:

- Only R0 and MY are used, so the pins stay on M4 in its preferred direction.
- The pin edge lies on an M5 track and the pin centres on M4 tracks. A V4 via on an M5 track
  that runs through the pin centre comes within 0.013 um of a rail. On the pin edge the via's M4
  end stays 0.025 um off the rail.
- Macros stand in slots, with a channel of ``MACRO_ROWS_HALO_X`` (4 um) beside every pin edge.
  tapcell cuts the rows there, and a soft blockage keeps global placement out. A slot holds a
  back-to-back pair, R0 on the left and MY on the right, or with ``MACRO_SLOT_PAIRS=0`` one
  macro at R0, whose channel lies against the back of its left neighbour.
- Slots are placed on whole pitches of the M5 straps (5.4 um), with a strap pair in each channel
  between slots, so no strap comes within 1 um of a pin edge. No routing blockage is added. A
  slot is as narrow as the macros, channels and a back gap of 1 um allow (27 um for a pair,
  16.2 um for one macro), unless ``MACRO_SLOT_PITCH`` asks for more.
- ``MACRO_MY_STRAP_PARITY`` moves the block of slots by one strap, so that the first MY pin edge
  follows a strap of the parity given, counted from the first strap of the core. With a slot
  pitch that is a multiple of 10.8 um, where the M5 tracks come back to the same place against
  the straps, every MY pin edge does.
- Rows of slots alternate between the top and the bottom of the core, ``MACRO_ROWS_HALO_Y``
  (2 um) apart.
- Every pin of a bus named in ``MACRO_PIN_BUFFERS`` whose net reaches another macro pin, of the
  same macro or of another, is given a buffer of its own, marked dont_touch. ``lrp_spatial``
  names ``wdata_in``. The script then counts the macro pins that still share a net with another.

Before detailed route, ``syn/macro_pin_access.tcl`` (``PRE_DETAIL_ROUTE_TCL``) finds the access
points of every wired macro pin and writes them to ``5_macro_pin_access.rpt``. A pin without one
stops the run. ``syn/read_reports.py pnr`` counts the DRC faults left after route by type and
layer and lists the first of them. The reports that detailed route writes every five iterations
still hold some 3,000 spacing faults at the macro pin edges. The last pass of the call clears all
but a few of them, so only the report at the end of the call counts (Tools, Router faults at the
register-file pins).

The settings per unit are these:

.. list-table::
   :header-rows: 1

   * - unit
     - macros
     - placement
   * - ``lrp_shot``
     - 4
     - pairs 32.4 um apart, every MY pin edge after an odd strap, one row of two pairs at 40%
       utilization
   * - ``lrp_out``
     - 6
     - pairs 32.4 um apart, every MY pin edge after an odd strap
   * - ``lrp_hist`` (8 channels)
     - 32
     - pairs 32.4 um apart, every MY pin edge after an odd strap, two rows of eight pairs at 45%
       utilization
   * - ``lrp_spatial`` (7 slots)
     - 28
     - pairs 32.4 um apart, every MY pin edge after an odd strap, two rows of seven pairs at 24%
       utilization, a buffer for each write data pin, up to 64 passes of detailed route

How the settings were found
---------------------------

Each setting came from layouts of earlier netlists, and each was tried once, so part of a
difference between two runs may be the new start rather than the setting.

- The automatic macro placer left router faults on M4 at the macro pins, 18 in ``lrp_shot``,
  where an M5 track ran through the pins of a macro off the grid, and 389 in ``lrp_out``, which it
  had also turned to R180 and MX. With the pin edges on M5 tracks both closed. Pin centres on M5
  tracks gave 1,595 faults in ``lrp_shot``.
- In pairs 27 um apart, five strap pitches, every MY pin edge lies 1.4 um past a strap, and
  nearly all faults left in ``lrp_hist`` and ``lrp_spatial`` lay at the MY edges past an even
  strap, counted from the first. The M5 tracks stand half a track differently against an even
  strap and an odd one. With pairs 32.4 um apart and every MY edge after an odd strap
  ``lrp_hist`` closed in the first call of detailed route, and so did ``lrp_out``, which at 27 um
  had kept 36 faults at one macro's read pins. In ``lrp_shot`` at 27 um the router left one
  short on M5 at the first MY edge, which followed an even strap, and more passes of detailed
  route did not clear it. With the block moved by one strap the first edge followed an odd strap and the
  second an even one, and the short moved to the second edge. At 32.4 um and 45% utilization its
  two pairs need two rows, which the core cannot hold. At 35% hold repair ran out of buffers and
  left negative hold at WC and at BC. At 40% and 42%, and at 45% with a core wider than high,
  the layout met every gate. The committed setting is 40%.
- Nets that reach many macro pins were the most common place of faults. In ``lrp_hist`` of
  version 1.3 each write data bit reached four pins of a macro, and a buffer for each write data
  pin removed 21 of the 27 faults on those nets and every short. ``lrp_spatial`` keeps that
  buffer, because each of its write data bits reaches 14 macros. In ``lrp_hist`` of version 1.5
  each write data bit reaches one macro pin, so it needs none.
- In ``lrp_spatial`` the count of faults stops falling after about seven passes, between 3,100
  and 3,620, and the exact solver that the router runs on what is left took it to 14 after 20
  passes. With up to 64 passes the router goes on past the solver and closed the route. A
  placement density of 0.40 instead of 0.60 gave 26 faults and an open net.
- Closing the M4 strip inside the macro outline between pins with routing obstructions left the
  faults of the passes in ``lrp_shot`` near 400, against near 500 without, and is not used.

Two scripts in ``syn/`` served the repair of earlier layouts and are not run by ``make pnr``.
``syn/route_again.tcl`` calls detailed route again from the wires already laid while faults
remain, three calls at most in all. ``syn/fault_places.py`` places each fault of a DRC report
against the macro pin edges that the placement script logged (``2_2_floorplan_macro.log``), with
the nearest pin, and is run by hand.
