Layout
======

We lay out the units one by one on the stock OpenROAD flow for ASAP7 (``make pnr``), each from
the block's netlist with one configuration (``syn/config.mk``) and one SDC. ``lrp_hist`` is laid
out at 8 channels, from its own netlist (``make synth SYNTH_TOP=lrp_hist
SYNTH_PARAMETERS=ChannelCount=8``). Every routed netlist is proved equal to its RTL by
``make equiv`` with ``EQUIV_TOPS`` and ``EQUIV_NETLIST`` set to the unit and its
``6_final.v``. The reduced histogram unit also needs ``EQUIV_PARAMETERS=ChannelCount=8``. Its
routed netlist of version 1.5 is proved without hints. That of version 1.3 found no answer within
the 3,000 s budget without the stages of its synthesis as hints
(``EQUIV_STAGES=build/synth/lrp_hist.stages``), with 11 compare points open, and with them it was
proved in 13 s.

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
- ``make pnr`` fails on negative setup or hold slack at WC or at BC, on any router DRC fault
  left after detailed route, and on any net of two or more pins without a wire
  (``syn/routed_nets.py`` on ``6_final.def``).
- A report, section or line that the readers cannot find or parse fails the target too.

The fast library gives XOR2x1, XOR2x2 and XNOR2x2 an unconditional non-unate arc from each
input besides the two conditional unate arcs that the slow library has. The timer links the cells
of the slow library, so it leaves the extra arc out with a warning and times each input
at BC by the two conditional arcs, which cover both senses.

``lrp_shot``, ``lrp_out`` and ``lrp_bgest`` are signed off under these constraints and gates,
from the block's netlist of commit 56f8ec6 (``make synth``). ``lrp_adapt``, ``lrp_zoom``,
``lrp_ingress``, ``lrp_regs``, ``lrp_mf`` and ``lrp_peak`` are signed off under them from the
block's netlist of commit 6703b21 (``make synth``), whose RTL differs from that of 56f8ec6 only
in where a package constant is declared. ``lrp_range`` is signed off under them from the block's
netlist of commit 4a85452 (``make synth``), whose RTL differs from that of 6703b21 only in
``lrp_range``, where every centroid echo takes the shared outer weights. ``lrp_hist`` is laid
out under them at 8 channels, from its own netlist of commit 6703b21, and meets the layout gates,
but that netlist misses the synthesis margin on one path (Register files).

``lrp_spatial`` is signed off under them at its reduced size, from its own netlist of commit
6703b21, laid out on 2026-12-23 with up to 64 passes in the one call of detailed route (Spatial
filter).

Units without macros
--------------------

``lrp_adapt``, ``lrp_zoom``, ``lrp_ingress``, ``lrp_regs``, ``lrp_mf`` and ``lrp_peak`` were
laid out on 2026-12-23 under the constraints above, one at a time, from the block's netlist of
commit 6703b21, and ``lrp_range`` from that of commit 4a85452 (``make pnr PNR_TOP=<unit>
PNR_CORES=2`` with ``PNR_NETLIST`` set to it), with the committed settings. ``lrp_adapt``
holds the AUTO shift tables in under 1,000 um2 of cells behind 8,464 port bits, so it is set at
4% utilization to give its edge room for the pins. Each unit meets setup and hold at WC and at
BC, and the one call of detailed route left no fault. ``syn/routed_nets.py`` reads
``6_final.def`` and found no net with two or more pins left without a wire in any of them. Each
routed netlist was proved equal to the RTL by ``make equiv`` as described above, without hints.
The times are the wall time of the ``make`` call on a machine shared with other runs.

``lrp_bgest`` was laid out on 2026-12-23 under the constraints above (``make pnr
PNR_TOP=lrp_bgest PNR_CORES=3``). Its RTL carries 8 fraction bits of the pre-window share into
the logarithm and sizes the ambient exposure for gates up to 2^15 ticks. The unit meets setup and
hold at WC and at BC, the one call of detailed route left no fault, and no net with two or more
pins is left without a wire. Its routed netlist was proved equal to the RTL with the stages of
the same synthesis as hints (``EQUIV_STAGES=build/synth/lrp_top.stages``) in the time of the table,
and without hints in 698 s.

.. list-table::
   :header-rows: 1

   * - unit
     - utilization, set and final
     - cells
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC faults
     - layout (s)
     - equivalence (s)
   * - ``lrp_adapt``
     - 4%, 5.1%
     - 12,918
     - +293.0
     - +20.2
     - 0
     - 77
     - 7
   * - ``lrp_ingress``
     - 30%, 34.2%
     - 71,294
     - +403.2
     - +17.6
     - 0
     - 302
     - 137
   * - ``lrp_mf``
     - 45%, 47.5%
     - 59,667
     - +1,131.0
     - +18.9
     - 0
     - 322
     - 492
   * - ``lrp_range``
     - 16%, 19.8%
     - 35,010
     - +598.9
     - +18.0
     - 0
     - 73
     - 32
   * - ``lrp_peak``
     - 18%, 19.8%
     - 22,399
     - +685.2
     - +20.5
     - 0
     - 82
     - 70
   * - ``lrp_zoom``
     - 25%, 28.2%
     - 39,143
     - +114.5
     - +18.8
     - 0
     - 173
     - 25
   * - ``lrp_regs``
     - 28%, 36.8%
     - 141,609
     - +516.8
     - +19.6
     - 0
     - 477
     - 67
   * - ``lrp_bgest``
     - 50%, 54.6%
     - 87,150
     - +954.7
     - +17.6
     - 0
     - 163
     - 863

The block's netlist of commit 4a85452 was made by ``make synth`` on 2026-12-23 with three
threads (``SYNTH_THREADS=3``) in 71 s and keeps every endpoint above the 150 ps margin, with
+221 ps by ideal clocks and +407 ps by the layout estimate. The share of ``lrp_range`` is given
below. In the whole-block run of commit 51ab8cf, before the change, the unit had 25,186 cells and
4,501 registers. Its worst path now runs from the limit stage to the partial stage. The
synthesized ``lrp_range`` was proved equal to the RTL without hints in 33 s (``make equiv
EQUIV_TOPS=lrp_range``).

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - area (um2)
     - registers
     - worst slack, ideal clocks
   * - ``lrp_range``
     - 23,422
     - 3,392
     - 4,298
     - +253 ps

The worst setup paths of ``lrp_adapt`` and ``lrp_zoom`` run from ``boundary_buffer_i`` to
``auto_shifts_o`` and ``auto_windows_o`` through logic alone, so both port delays of 900 ps fall
on them. In ``lrp_regs`` the hold repair after clock tree synthesis found 5,851 endpoints
short of the margin, the worst of them (-250 ps) registers that take an input port straight, such
as the ECC capture, and inserted 21,657 buffers. The repair after global route inserted 8,246
more. The routed netlist meets hold at both corners (+19.6 ps at BC, +64.4 ps at WC).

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
  same macro or of another, is given a buffer of its own, marked dont_touch. ``lrp_hist`` and
  ``lrp_spatial`` name ``wdata_in``. The script then counts the macro pins that still share a
  net with another.

Before detailed route, ``syn/macro_pin_access.tcl`` (``PRE_DETAIL_ROUTE_TCL``) finds the access
points of every wired macro pin and writes them to ``5_macro_pin_access.rpt``. A pin without one
stops the run.
``syn/read_reports.py pnr`` counts the DRC faults left after route by type and layer and lists
the first of them. The reports that detailed route writes every five iterations still hold some
3,000 spacing faults at the macro pin edges. The last pass of the call clears all but a few of
them, so only the report at the end of the call counts (Tools, Router faults at the register-file
pins).

``lrp_shot`` and ``lrp_out`` were laid out on 2026-12-23 under the constraints above by ``make
pnr PNR_TOP=<unit> PNR_CORES=3`` with the committed settings. ``lrp_shot`` has the safety window
of 333,500 cycles, and ``lrp_out`` checks frame done per buffer. ``lrp_out`` places its pairs
32.4 um apart with every MY pin edge after an odd strap, as ``lrp_hist`` does, because at the
default pitch of 27 um the one call of detailed route left 36 faults at the pin edges (What the
placement changed). Every macro pin had an access point, the one call of detailed route left no
fault, and no net with two or more pins is left without a wire. Both units meet setup and hold
at WC and at BC. Their routed netlists were proved equal to the RTL without hints. Times are the
wall time of the ``make`` call on a machine shared with other runs.

.. list-table::
   :header-rows: 1

   * - unit
     - utilization, set and final
     - cells
     - macros
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC faults
     - layout (s)
     - equivalence (s)
   * - ``lrp_shot``
     - 45%, 53.1%
     - 10,066
     - 4
     - +688.7
     - +19.7
     - 0
     - 134
     - 3
   * - ``lrp_out``
     - 35%, 39.0%
     - 89,382
     - 6
     - +742.7
     - +16.5
     - 0
     - 197
     - 17

``lrp_hist`` was laid out on 2026-12-23 under the constraints above, at 8 channels from its own
netlist of the RTL of commit 6703b21 (``make synth SYNTH_TOP=lrp_hist
SYNTH_PARAMETERS=ChannelCount=8``, then ``make pnr PNR_TOP=lrp_hist
PNR_NETLIST=build/synth/lrp_hist.v PNR_CORES=2``). At 8 channels a bank has 128 rows, and its
check bytes make an array of 1,024 bits. That is under the 4,096 bits up to which the RAM wrapper
keeps an array in flops, so the 32 banks hold their check bytes in 32,768 flops and the unit has
the 32 data macros alone. At 64 channels the check bytes of a bank fill a macro of their own, and
the block's netlist of the same commit has 288 macros in ``lrp_hist``, nine a bank. The reduced
layout thus does not show how the check macros route.

.. list-table::
   :header-rows: 1

   * - size
     - cells
     - registers
     - macros
     - area (um2)
     - worst slack, ideal clocks
     - worst slack, estimate
     - run time
   * - 8 channels
     - 198,399
     - 44,519
     - 32
     - 36,500
     - +346 ps
     - +3 ps
     - 33 s

``make synth`` fails on this netlist, because by the estimate the path from ``ecc_inject_i`` to
``ecc_inject_fired_o`` keeps 3 ps, under the 150 ps margin. The path runs through logic alone
from an input to an output, so both port delays of 900 ps fall on it. It is also the worst path
by ideal clocks. In the block it runs from the injection register of ``lrp_regs`` back to that
unit's registers, and the block's netlist meets the margin.

The placement of version 1.3 was kept, pairs 32.4 um apart with every MY pin edge after an odd
strap, in two rows of eight. The utilization was raised to 45%, since at the 19% set for version
1.3 the larger netlist would have given a core 438 um wide, with thirteen pairs in its first row.
The placement script found no write data pin to buffer, because each write data bit reaches one
macro pin. Every macro pin had an access point. The one call of detailed route ended with no fault
after its seventh iteration, and of 225,547 nets with two or more pins none is left without a wire
(``syn/routed_nets.py``). Hold repair after clock tree synthesis inserted 13,690 buffers. The worst
setup path after route is the injection path above, with +352.8 ps at WC. The layout time is the
wall time of the ``make`` call, on a machine with a load of 5 to 18 on 8 cores. The routed netlist
was proved equal to the RTL by ``make equiv EQUIV_TOPS=lrp_hist`` with
``EQUIV_PARAMETERS=ChannelCount=8`` and no hints in the time of the table, and with the stages as
hints in 176 s, the two proofs running side by side. The synthesized netlist was proved with the
stages as hints in 301 s.

.. list-table::
   :header-rows: 1

   * - ``lrp_hist`` run
     - utilization, set and final
     - cells
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC faults
     - unrouted nets
     - layout (s)
     - equivalence (s)
   * - 8 channels, version 1.5
     - 45%, 48.1%
     - 229,165
     - +352.8
     - +14.2
     - 0
     - 0
     - 1,144
     - 107

``lrp_hist`` was laid out four times on 2026-12-21 from its 8-channel netlist of the version 1.3
RTL, the first two times from a netlist of 32,777 cells after synthesis. The first run used the
settings then committed, and the second added a buffer in front of every write data pin of the
macros (``MACRO_PIN_BUFFERS_lrp_hist``). Version 1.5 drops that setting, because each of its
write data bits reaches one macro pin, so the setting gave no pin a buffer. Every macro pin had
an access point in both runs. Neither of the two layouts meets the targets, because router faults are left
after the three calls of detailed route. In the first, extraction stops on the shorts of 4 nets,
so it has no timing after route. The second has no short and meets setup at WC and hold at BC.
In it no net with two or more pins is left without a wire (``syn/routed_nets.py``), and its
routed netlist was proved equal to the version 1.3 RTL with the stages of its synthesis as
hints. It was not tried without them. The first call of detailed route took 43 minutes of CPU
time in 39 minutes in the first run and 29 in 15 in the second, so the layout times do not
compare the settings.

.. list-table::
   :header-rows: 1

   * - ``lrp_hist`` run
     - utilization, set and final
     - cells after global route
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC faults
     - layout (s)
     - equivalence (s)
   * - settings before the pin buffers
     - 25%, 26.5% at global route
     - 44,972
     - not measured
     - not measured
     - 36
     - 2,554
     - not run
   * - with a buffer for each write data pin
     - 25%, 26.8%
     - 46,765
     - +1,336.8
     - +14.9
     - 14
     - 1,096
     - 22
   * - every macro at R0 in a slot of its own
     - 19%, 20.5%
     - 48,593
     - +1,305.6
     - +17.1
     - 0
     - 4,031
     - 124
   * - pairs 32.4 um apart, every MY pin edge after an odd strap
     - 19%, 20.4%
     - 48,369
     - +1,206.6
     - +15.5
     - 0
     - 3,524
     - 49

Since the faults of both runs lay at MY macros, a third run on 2026-12-21 placed no macro MY. Each
macro stands at R0 in a slot of its own, 16.2 um wide, with its 4 um channel against the back of
its left neighbour and a strap pair in the channel (``MACRO_SLOT_PAIRS=0``). The two rows of
sixteen slots need a wider core, so the unit was set at 19% utilization. The write data pins keep
their buffers. Its netlist was synthesized again from the version 1.3 RTL (32,771 cells), and the
fourth run used the same netlist. The first call of detailed route left 4 faults, all cut spacing
on V5 within 0.05 um of the pin edges of the four ``gen_ram[1]`` macros of banks 11, 12, 14 and
15 in the top row, 26.0 um above their origin. The second call left none. While it ran, the
faults it reported lay on M4 at the write mask pins 16 to 30 of three of those macros, on nets
that each reach several mask pins of one macro, as the write data nets did before their buffers.
Every macro pin had an access point, no net with two or more pins is left without a wire, and
the layout meets setup at WC and hold at BC. Its routed netlist was proved equal to the version
1.3 RTL with the stages of its synthesis as hints, and was not tried without them. The first
call of detailed route took 61 minutes of CPU time in 61 on a machine with a load of 25 to 35 on
8 cores, so the layout time does not compare with the runs above.

The fourth run kept the pairs and moved the MY macros instead. In the first two runs, and in the
first call of the third layout of ``lrp_spatial``, nearly all faults lay at the MY pin edges at
x = 57.852, 111.852, 165.852 and 219.852 um. With pairs 27 um apart, five strap pitches, every
MY pin edge lies 1.4 um past a strap, and these are the ones past an even strap, counted from the
first. The M5 tracks stand half a track differently against an even strap and an odd one. The
fourth run set the pairs 32.4 um apart (``MACRO_SLOT_PITCH``), six strap pitches, and moved the
block by one strap so that every MY pin edge follows an odd strap (``MACRO_MY_STRAP_PARITY``), as
the clean MY edges did, at 19% utilization as in the third run. The first call of detailed route
left no fault, so no further call ran. Every macro pin had an access point, no net with two or
more pins is left without a wire, and the layout meets setup at WC and hold at BC. Its routed
netlist was proved equal to the version 1.3 RTL with the stages of its synthesis as hints. These
settings are now committed (``MACRO_SLOT_PITCH_lrp_hist`` and ``MACRO_MY_STRAP_PARITY_lrp_hist``),
because this layout closed in the first call and the third needed a second. Each setting was run
once, so we cannot tell how much of the difference is the strap parity and how much the new
start. The first call of detailed route took 58 minutes of CPU time in 47, on the same loaded
machine.

Repair scripts outside the flow
-------------------------------

Two scripts in ``syn/`` served the repair of earlier layouts and are not run by ``make pnr``.
Both run at commit 222251b, where ``route_again.tcl`` is still the flow's post-route hook.

- ``syn/route_again.tcl`` calls detailed route again from the wires already laid while faults
  remain, three calls at most in all. The layout of ``lrp_spatial`` from the version 1.3 RTL
  closed only in its third call. Of version 1.5 it closes in the one call of the flow, given up
  to 64 passes.
- ``syn/fault_places.py`` places each fault of a DRC report against the macro pin edges that the
  placement script logged (``2_2_floorplan_macro.log``), with the nearest pin, and is run by hand.

What the placement changed
--------------------------

Each line is one ``make pnr`` run, with the setting named changed on the command line or in a
copy of the placement script. The first two ``lrp_out`` lines are from its RTL before the timing
changes to the DMA modifier sums and the packer, and the last three from version 1.5 on
2026-12-23. The DRC count is that of ``5_route_drc.rpt`` after the 20 passes of one call of
detailed route, or up to 64 where the line says so. The line on further calls of version 1.1, and
the second figure of the version 1.3 lines, give it after the two further calls of
``syn/route_again.tcl``. The version 1.3 lines
are from 2026-12-21, and the ``lrp_hist`` and ``lrp_spatial`` lines of version 1.5 from
2026-12-23.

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
   * - ``lrp_hist`` (8 channels, version 1.1)
     - script, three rows stacked from the top, 30% utilization
     - 24
     - yes
   * - ``lrp_hist`` (8 channels, version 1.1)
     - script, rows at the top and the bottom, 25% utilization
     - 77
     - no, extraction stops on shorts
   * - ``lrp_hist`` (8 channels, version 1.1)
     - the same, with two further calls of detailed route (``syn/route_again.tcl``)
     - 50
     - no, extraction stops on shorts
   * - ``lrp_hist`` (8 channels, version 1.3)
     - script, rows at the top and the bottom, 25% utilization
     - 52, then 36
     - no, extraction stops on shorts of 4 nets
   * - ``lrp_hist`` (8 channels, version 1.3)
     - the same, with a buffer for each write data pin
     - 46, then 14
     - yes
   * - ``lrp_hist`` (8 channels, version 1.3)
     - every macro at R0 in a slot of its own (16.2 um), 19% utilization, a buffer for each write
       data pin
     - 4, then 0
     - yes
   * - ``lrp_hist`` (8 channels, version 1.3)
     - pairs 32.4 um apart, every MY pin edge after an odd strap, 19% utilization, a buffer for
       each write data pin
     - 0
     - yes
   * - ``lrp_hist`` (8 channels, version 1.5)
     - pairs 32.4 um apart, every MY pin edge after an odd strap, 45% utilization, no write data
       pin shared
     - 0
     - yes
   * - ``lrp_spatial`` (7 slots, version 1.3)
     - script, pairs, 30% utilization, a buffer for each write data pin
     - 29, then 0
     - yes
   * - ``lrp_spatial`` (7 slots, version 1.5)
     - pairs 32.4 um apart, every MY pin edge after an odd strap, 24% utilization, a buffer for
       each write data pin
     - 14
     - yes
   * - ``lrp_spatial`` (7 slots, version 1.5)
     - the same, with a placement density of 0.40
     - 26
     - no, the flow stops on an unrouted net
   * - ``lrp_spatial`` (7 slots, version 1.5)
     - pairs 32.4 um apart, every MY pin edge after an odd strap, 24% utilization, a buffer for
       each write data pin, up to 64 passes of detailed route
     - 0
     - yes
   * - ``lrp_out`` (netlist of commit 222251b)
     - script, pairs 27 um apart, 35% utilization
     - 0
     - yes
   * - ``lrp_out`` (netlist of commit 56f8ec6, with the fan-out limit)
     - the same
     - 36
     - no, extraction stops on shorts of 10 nets
   * - ``lrp_out`` (netlist of commit 56f8ec6, with the fan-out limit)
     - pairs 32.4 um apart, every MY pin edge after an odd strap, 35% utilization
     - 0
     - yes

The automatic placer's faults all lie on M4 at macro pins. In ``lrp_shot`` they are at the one
macro whose M5 track ran through its pins (Tools, Router faults at the register-file pins). In
``lrp_out`` the placer also turned macros to R180 and MX, off both track grids, and we did not
trace each fault. With the pin edges on M5 tracks the router drops a V4 via on every
pin edge, which the checker accepts.

In ``lrp_hist`` of version 1.3 each write data bit of a bank drove four pins of a macro 2.3 um apart
(one per lane of the 64-bit word). On version 1.1 the faults left lay within 0.2 um of a pin edge,
on V4 and M5, where the router reports more nets than tracks, and most were on the write data pins.
On version 1.3 every fault left lies within 0.05 um of a pin edge, on the M5 track of the edge or on
V4, and every one is at a macro placed MY. All but two of the 50 in the two runs are at the four MY
macros whose pin edges lie at x = 57.852, 111.852, 165.852 and 219.852 um. The faults left after the
further calls were counted with the DRC reader of ``syn/read_reports.py``, which in the first run
stops at the missing corner report before it counts them, so it was called on the DRC report alone
there. Their nets were looked up in the database after global route:

- Settings before the pin buffers: 27 of the 36 faults, both shorts among them, are on write
  data nets, 8 lie between ``rdata_out[42]`` and ``rdata_out[43]`` of the four macros in the top
  row, and one lies between two write address pins.
- With a buffer for each write data pin: 6 faults are left between ``wdata_in[13]`` and
  ``wdata_in[14]`` of three of those macros, each now a net of two pins, and the 8 on the read
  data pins are unchanged. They lie at 6.21 um and 11.58 um above the macro origin, where the
  first run left faults too.

The buffers thus removed 21 of the 27 faults on write data nets, and the shorts, but after the
first call of detailed route they left 46 faults against 52. The third run, with no macro placed
MY, and the fourth, with every MY pin edge after an odd strap, are described above. The third
left 4 faults after the first call, at R0 pin edges, and none after the second. The fourth left
none after the first call. The further calls of detailed route took up to two minutes each,
against 15 to 61 minutes for the first call.

Closing the M4 strip inside the macro outline between pins with routing obstructions left the
faults of the passes in ``lrp_shot`` near 400, against near 500 without, and is not used.

Spatial filter
--------------

``lrp_spatial`` is laid out at a reduced size, with ``ColsLimit=2``. Its ring then has 7 slots
and 28 macros instead of 19 slots and 76, and takes grids of one and two columns. Each slot RAM of
256 x 104 bits is two macros deep and two wide, and the top 24 data pins of the second column are
tied off. Every slot is written from the input beat, so each write data bit drives the same pin
of all 14 macros of its column. The full size was synthesized and proved but not laid out,
because a layout of 32 macros had taken 41 minutes on the loaded machine. The first two rows of
the table below were taken on 2026-12-21. The third is the netlist of the RTL of commit 6703b21,
synthesized on 2026-12-23 with two threads (``SYNTH_THREADS=2``).

The reduced netlist is made by ``make synth SYNTH_TOP=lrp_spatial SYNTH_PARAMETERS=ColsLimit=2``
and the full one without the parameter. Slack is at the slow corner, by ideal clocks and by the
estimate of the layout.

.. list-table::
   :header-rows: 1

   * - size
     - cells
     - registers
     - macros
     - area (um2)
     - worst slack, ideal clocks
     - worst slack, estimate
     - run time
   * - full (``ColsLimit=8``)
     - 47,476
     - 7,946
     - 76
     - 27,704
     - +318 ps
     - +324 ps
     - 18 s
   * - reduced (``ColsLimit=2``)
     - 36,919
     - 7,076
     - 28
     - 13,085
     - +366 ps
     - +283 ps
     - 13 s
   * - reduced, commit 6703b21
     - 38,575
     - 7,085
     - 28
     - 13,213
     - +416 ps
     - +514 ps
     - 8 s

Every netlist of the table keeps the 150 ps margin on every path. In each, the worst path by ideal
clocks ends in a product of the level unit, and by the estimate it runs from the FIFO count to
``in_ready_o``.

The reduced netlist was laid out three times by ``make pnr PNR_TOP=lrp_spatial`` with
``PNR_NETLIST`` set to it, with the macros placed by ``syn/macro_place.tcl`` in two rows of seven
pairs. Every macro pin had an access point in every run. The DRC count is that of
``5_route_drc.rpt`` after the first call of detailed route and after the two further calls of
``syn/route_again.tcl``.

.. list-table::
   :header-rows: 1

   * - macro placement
     - DRC faults
     - timing after route
     - run time
   * - pin edges on M5 tracks, 4 um channels, 30% utilization
     - 24, then 20
     - no, extraction stops on shorts of 7 nets
     - 21 minutes
   * - the same with 6 um channels and 24% utilization
     - 158, then 110
     - no, extraction stops on shorts of 12 nets
     - 12 minutes
   * - the first setting, with a buffer for each write data pin
     - 29, then 0 (21 after the second call)
     - yes
     - 32 minutes

The machine was less loaded during the second run. The first setting was kept for the third run.
Neither of the first two runs meets the layout targets, and setup at WC and hold at BC were not
measured after route. Before detailed route, the global route report of the first run gave a worst
setup slack of +521 ps at WC.

The faults left lie at the pin edges of the macros, on the M5 track of the edge, and at every place
that the router lists it reports more nets than tracks. Those of the first run and all but 4 of the
second are within 0.03 um of an edge, and all but 7 are on V4, M5 and V5. In the first run all 20
are at pin edges of second-column macros, on the nets of tied-off data pins and of two shared write
data bits. The flow's tie repair gives every constant pin its own tie cell, 336 tie-low cells for
the unused data pins and 1,923 tie-high cells, most of them for the write masks. In the second run
the faults moved mostly to the first-column macros, on shared write data, tied mask pins and read
data pins. We took the nets that reach many macro pins, shared or tied, to be the cause, as in
``lrp_hist``. The wider channels made it worse.

The third run, on 2026-12-21, tested that. Its netlist was synthesized again from the version 1.3
RTL (``make synth SYNTH_TOP=lrp_spatial SYNTH_PARAMETERS=ColsLimit=2``), with 36,901 cells and a
worst slack of +398 ps by ideal clocks. By the estimate of the layout the path from the FIFO count
to ``in_ready_o`` now has +75 ps, under the 150 ps margin, where the netlist above had +283 ps.
The placement script gave each of the 1,456 write data pins of the macros a buffer of its own
(``MACRO_PIN_BUFFERS_lrp_spatial``, now committed). Tied pins needed no change, since the tie
repair had already given each its own tie cell. After the buffers 504 macro pins, 18 of each
macro, still shared a net with another, and in the routed netlist the pins that do are address
and enable pins alone.

.. list-table::
   :header-rows: 1

   * - ``lrp_spatial`` run
     - utilization, set and final
     - cells
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC faults
     - layout (s)
     - equivalence (s)
   * - reduced size, a buffer for each write data pin
     - 30%, 32.9%
     - 55,286
     - +508.3
     - +17.2
     - 0
     - 1,920
     - 271

The first call of detailed route still left 29 faults, 12 of them M5 end-of-line keep-out, and
the router listed the MY pin edges at x = 57.852, 111.852 and 165.852 um as its worst places, the
same edges as in ``lrp_hist``. The second call left 21 and the third none. So the buffers did not
clear the first call, and from one run we cannot tell whether they, or the new start, let the
further calls close. No net with two or more pins is left without a wire
(``syn/routed_nets.py``). The first call of detailed route took 34 minutes of CPU time in 25 on a
machine with a load of about 20 on 8 cores.

The reduced netlist of version 1.5 (commit 6703b21) was laid out three times on 2026-12-23 under
the constraints and gates above, by ``make pnr PNR_TOP=lrp_spatial
PNR_NETLIST=build/synth/lrp_spatial.v``, with the flow's one call of detailed route. The first two
ran on 2 cores with 20 passes and do not meet the targets. The third ran on 3 cores with up to 64
passes and meets them, so ``lrp_spatial`` is signed off from it.

The first run took the placement of the fourth ``lrp_hist`` layout. The pairs stand 32.4 um apart
(``MACRO_SLOT_PITCH_lrp_spatial``) and every MY pin edge follows an odd strap
(``MACRO_MY_STRAP_PARITY_lrp_spatial``). Two rows of seven such pairs, with room to move them by
one strap, need a core about 233 um wide, so the unit was set at 24% utilization. The write data
pins keep their buffers. These settings are now committed. Every macro pin had an access point,
and 504 macro pins, 18 of each macro, still share a net with another. The call left 14 faults.
The layout meets setup at WC and hold at BC, and no net with two or more pins is left without a
wire (``syn/routed_nets.py``). Its routed netlist was proved equal to the RTL without hints.

The faults no longer lie at MY pin edges alone. They are at 9 places, each
within 0.5 um of a pin edge, at R0 and at MY edges of both rows (``syn/fault_places.py``):

- 10 are on the nets of tie cells that hold write mask pins high. Five of them lie at one place on
  V6 and M7, 0.34 um outside the R0 pin edge of a top-row macro, against a read data net. The
  other five are cut spacing on V3 and V4, four of them at three macros of ring slot 6.
- 2 are at write data pins, between the nets of two pin buffers.
- 2 are M5 end-of-line keep-out between two read data nets, near the top of an R0 pin edge.

The flow's tie repair gives each constant pin its own tie cell (1,819 tie-high and 336 tie-low
cells). Of these, 1,785, and 1,416 of the 1,456 write data buffers, stand within 10 um of the inner
side of a macro row, at the ends of the channels, where global route also found its tightest area.
The second run kept the settings of the first and lowered the placement density from 0.60 to 0.40
(``PLACE_DENSITY``) to spread those cells. Its call left 26 faults, 22 of them cut spacing on V4 to
V6, with a corner spacing fault on M5, a short on M6, one on M7 and an open net on M1. The flow
stopped on the unrouted net after detailed route, so there is no timing after route. The density is
left at the default.

The third run kept the settings of the first and let the call take up to 64 passes
(``DETAILED_ROUTE_END_ITERATION_lrp_spatial``, now committed). Every other unit keeps 20. In the
first run the count had nearly stopped falling. From the seventh pass on it lay between 3,100 and
3,620, and the exact solver that the router runs on the faults left after its passes took it to
14, with no pass left to go on. The third run gave the same counts in passes 0 to 20, after which
the solver left 9. The router then ran two short passes, which left 5 and then 3. The solver
cleared those, and then the 8 that a reroute of five nets at their slew or load limit made. We
did not find why the solver left 9 here and 14 in the first run. No fault is left, every macro pin
had an access point, the layout meets setup at WC and hold at BC, and no net with two or more pins
is left without a wire (``syn/routed_nets.py``). Its routed netlist was proved equal to the RTL
without hints.

The first call of detailed route took 19 minutes of CPU time in 15 in the first run and 18 in 11 in
the second, on a machine with a load of about 19 on 8 cores when it was read. In the third it took
18 minutes of CPU time in 8, with a load of 7 to 10. Times in the table are the wall time of the
``make`` call.

.. list-table::
   :header-rows: 1

   * - ``lrp_spatial`` run, version 1.5
     - utilization, set and final
     - cells
     - setup WNS at WC (ps)
     - hold WNS at BC (ps)
     - DRC faults
     - unrouted nets
     - layout (s)
     - equivalence (s)
   * - pairs 32.4 um apart, every MY pin edge after an odd strap
     - 24%, 26.3%
     - 57,256
     - +393.1
     - +18.2
     - 14
     - 0
     - 1,169
     - 23, without hints
   * - the same, with a placement density of 0.40
     - 24%, not measured
     - not measured
     - not measured
     - not measured
     - 26
     - 1 open
     - 753
     - not run
   * - the first setting, with up to 64 passes of detailed route
     - 24%, 26.3%
     - 57,256
     - +393.1
     - +18.3
     - 0
     - 0
     - 598
     - 15, without hints

Equivalence was proved by ``make equiv EQUIV_TOPS=lrp_spatial`` with ``EQUIV_NETLIST`` set to
the netlist, ``EQUIV_PARAMETERS=ColsLimit=2`` for the reduced size and, where stated, the stages
of the same synthesis as hints (``EQUIV_STAGES``).

.. list-table::
   :header-rows: 1

   * - netlist
     - hints
     - result
     - run time
   * - synthesized, full size
     - stages
     - equal
     - 62 s
   * - synthesized, reduced size
     - stages
     - equal
     - 114 s
   * - routed, first layout (``6_final.v``)
     - stages
     - equal
     - 102 s
   * - routed, first layout (``6_final.v``)
     - none
     - equal
     - 47 s
   * - routed, third layout (``6_final.v``)
     - none
     - equal
     - 271 s
   * - routed, third layout (``6_final.v``)
     - stages
     - equal
     - 142 s
   * - routed, first layout of version 1.5 (``6_final.v``)
     - none
     - equal
     - 23 s
   * - routed, third layout of version 1.5 (``6_final.v``)
     - none
     - equal
     - 15 s

The routed netlist of the second layout was not proved, nor that of the second layout of version
1.5, which has no ``6_final.v``. The proofs of the third layout ran on the loaded machine.
