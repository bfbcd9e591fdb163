# Dalim-LRP

Dalim-LRP is the receiver die of a long-range automotive lidar: a 64-channel direct time-of-flight
histogramming and ranging processor. It takes four TDC events per cycle at 333 MHz, accumulates
1,024 bins of 16 bits per channel in ping-pong SRAM, finds up to four echoes per channel with
sub-bin range, intensity and confidence, and streams point records and histogram dumps over AXI.
Firmware drives it through APB4 registers. This is release 1.0, and the ID register reads
version 1.0.

```
          APB4 ──► lrp_regs ◄──────────── counters, status, frame done ─────────────┐
                   │ shadow ─commit─► committed ─boundary─► snapshot[0..1]           │
                   ▼                                                                 │
laser_trig_o ◄─ lrp_shot ── shot contexts, closes ──► lrp_ingress ◄── TDC markers     │
spad_gate_o  ◄─    │ (eye-safety limiter)                  │     ◄── 4 event lanes    │
frame_sync_o ◄─    ▲ buffer states            4 tagged updates per cycle             │
                   └──────────── lrp_hist (2 buffers x 16 banks, combining RMW)      │
                                          │ readout, 4 bins per cycle, clear on read │
                       ┌──────────────────┴─────────────────────┐                    │
                       ▼                                        ▼                    │
   lrp_bgest ─► lrp_mf ─► lrp_peak ─► lrp_range ─────────► lrp_out ─► AXI4-Stream points
   (Coates,     (16 taps)  (threshold, (interpolation,        │      ─► AXI4 128-bit DMA
    ambient)               NMS, top 4)  offsets)              │
                                            └─► lrp_zoom ◄────┘ frame done
```

## Features

- Four event lanes per cycle, never back-pressured, with start-marker matching, signed start
  subtraction, event gate, coarse binning by shift and zoom binning into two 512-bin windows per
  channel.
- Ping-pong histogram of 2 x 16 banks of 4,096 x 16 behind a bank hash that spreads any single
  bin across the channels, a read-modify-write pipeline per bank with in-flight combining, and
  saturation with exact accounting.
- Shadow, committed and per-buffer snapshot configuration, so a frame always runs on the
  settings its data was taken with. Commits are validated and refused with a reason code.
- Shot sequencer with LFSR dither and an eye-safety limiter over a sliding 1 ms window that
  survives reset. The trigger, frame sync and SPAD gate pins and the APB response come from
  flops.
- Dead-time Coates pile-up correction with a UQ4.20 logarithm, corrected and filtered values
  with 8 fraction bits, an ambient level and threshold with 16 fraction bits, a 16-tap matched
  filter, non-maximum suppression, the four strongest echoes, parabolic or centroid
  interpolation to 1/64 bin, zero offsets, intensity and confidence.
- Closed-loop zoom tracks in raw tick time that place later frames' windows and fall back to
  coarse binning.
- AXI4-Stream point records with a trailer per frame, and an AXI4 DMA with multi-dimensional
  stream tables, static modifiers, beats assembled across row edges and SLVERR and DECERR
  recovery.

The block is specified in [doc/interface.rst](doc/interface.rst), the units' boundaries in
[doc/microarchitecture.rst](doc/microarchitecture.rst), verification in
[doc/verification.rst](doc/verification.rst) and the design review in
[doc/design_review.rst](doc/design_review.rst). Firmware uses [sw/lrp_regs.h](sw/lrp_regs.h).
The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Building and testing

```
make lint             # Verilator -Wall and slang on the simulation and synthesis builds
make elab             # synthesis front end: no latch, loop, undriven or multiply driven net,
                      # and no read past an array end
make test             # unit and top-level tests on fixed seeds, with assertions on
make test-four-state  # every top-level case again, started unreset from the unknown state
make mutants          # the 30 planted one-line faults, each against its unit's tests
make mutants-equiv    # proofs that the surviving mutants equal the product
make formal           # SymbiYosys proofs
make coverage         # line, branch and cover-point coverage with Verilator
make synth            # synthesis of the whole block or of one unit (SYNTH_TOP)
make pnr              # layout of the units on the stock OpenROAD flow for ASAP7
make equiv            # equivalence of the synthesized netlists to the RTL
make gls              # two top-level cases on the synthesized netlist, from unknown state
```

CI runs `.ci/run`, which installs the Python packages and calls `make lint`, `make elab`,
`make test`, `make test-four-state`, `make mutants`, `make mutants-equiv`, `make formal` and
`make coverage`. One run of `.ci/run` took 27 minutes on 8 cores. `make synth` (about 2 minutes),
`make pnr`, `make equiv` and `make gls` run outside CI.

## Measured results

Every figure below was measured on this repository's own runs, and each names the make target
that produced it. The range and detection targets are judged per mode against a float64 NumPy
estimator on the same histogram, each mode over at least 2,000 matched peaks.

| item | target | measured | by |
|---|---|---|---|
| dropped events, four per cycle, 100,000 events, uniform bins | 0 | 0 | `make test` (top_zero_drop_random, hist_seed1 to hist_seed3) |
| dropped events, every event on one bin | 0 | 0 | `make test` (top_zero_drop_one_bin, hist_seed1 to hist_seed3) |
| dropped events, all 64 channels on one bin | 0 | 0 | `make test` (top_zero_drop_wall) |
| range error, 99.9th percentile, plain parabolic | 1/64 bin (0.0156) | 0.0076 bin over 3,327 peaks | `make test` (top_range_plain) |
| range error, 99.9th percentile, plain centroid | 1/64 bin | 0.0078 bin over 3,072 peaks | `make test` (top_range_plain) |
| range error, 99.9th percentile, pile-up parabolic | 1/64 bin | 0.0079 bin over 3,327 peaks | `make test` (top_range_pileup) |
| range error, 99.9th percentile, pile-up centroid | 1/64 bin | 0.0079 bin over 3,072 peaks | `make test` (top_range_pileup) |
| range error, 99.9th percentile, coarse frames | 1/64 bin | 0.0078 bin (plain) and 0.0079 bin (pile-up), 6,399 peaks each | `make test` (top_range_plain, top_range_pileup) |
| range error, 99.9th percentile, zoom frames | 1/64 bin | 0.0078 bin over 6,400 peaks | `make test` (top_range_zoom) |
| range error, 99.9th percentile, ambient 0.001 / 0.01 / 0.07 counts per bin | 1/64 bin | 0.0075 / 0.0075 / 0.0075 bin, over 6,902 / 6,968 / 5,514 peaks, coarse and zoom each within 0.0076 | `make test` (top_range_night_0p001, top_range_night_0p01, top_range_night_0p07) |
| range error, 99.9th percentile, normal and high ambient | 1/64 bin | 0.0078 bin (0.1 counts per bin), 0.0077 bin (1.0 counts per coarse bin) | `make test` (top_range_plain, top_range_ambient_high) |
| detection agreement, every mode above | 99% | 99.94% or more in every mode (pile-up parabolic 99.94%, pile-up coarse 99.97%, every other mode 100%) | same tests |
| last shot to last point | 20,000 cycles | 17,155 cycles | `make test` (top_latency, top_coarse_basic) |
| random commits under traffic | no wrong ID, no lost frame | 1,000 commits, 0 wrong IDs, 0 lost frames | `make test` (top_commit_storm) |
| address generation efficiency | 1.0 | 1.0 (`AGE_HIGHER` stays zero, including two inner dimensions wrapping on every iteration) | `make test` (out_age, out_random_seed1 to out_random_seed4) |
| proofs | pass at stated depths | histogram conservation on `lrp_hist` (unbounded), one configuration per frame on `lrp_regs` (unbounded), eye safety (unbounded at a window of 6), DMA bursts (bounded, depth 14) all pass | `make formal` |
| line and branch coverage of the RTL | 90% | 99.8% of lines (1,251 of 1,253), 99.9% of branches (1,495 of 1,496), 55 of 55 cover points hit | `make coverage` |
| mutants | 30, killed or proved equivalent, at most two waived | 28 killed, 2 proved equivalent (20 and 24), none waived | `make mutants`, `make mutants-equiv` |
| clock at the ASAP7 slow corner, synthesis | 333.33 MHz with 5% margin (150 ps) on every path | +366 ps by the layout estimate; +109 ps by ideal clocks and fan-out wires, with 5 endpoints in the DMA modifier sums under 150 ps (missed) | `make synth` |
| clock after layout, units without macros | setup met at WC, hold met at BC, zero DRC | met for `lrp_range`, `lrp_peak`, `lrp_mf`, `lrp_regs`, `lrp_bgest`, `lrp_zoom` and `lrp_ingress`; worst setup slack +128 ps (`lrp_zoom`), worst hold slack +17 ps (`lrp_bgest`) | `make pnr` |
| clock after layout, units with register-file macros | the same | missed: `lrp_shot`, `lrp_out` and `lrp_hist` at 8 channels route with 263, 249 and 2,993 DRC faults at the macro pins; setup and hold were met after global route | `make pnr` |
| netlist equivalence | synthesized and routed netlists equal to the RTL | all ten units' synthesized netlists proved equal; routed netlists of `lrp_range`, `lrp_peak`, `lrp_mf` and `lrp_regs` proved equal | `make equiv` |
| gate-level simulation | both cases pass, no output unknown after reset | top_coarse_basic and top_dma_slverr pass the testbench and the checker on the synthesized netlist from the unknown state, with no unknown output after reset | `make gls` |
| area, whole block | | 373,983 cells (75,403 registers) and 266 register-file macros, 129,489 um2 | `make synth` |

Layout runs unit by unit from one configuration and one SDC (`syn/config.mk`,
`syn/lrp_top.sdc`), because the whole block is far past 40,000 cells. `lrp_hist` was laid out only
at 8 channels (32 macros), and the whole block was not laid out. The layout and equivalence
figures were taken on the RTL before the last timing fixes and the idle-payload gate of the
output unit, and the macro units' layouts on the RTL before the registered pins. The gate-level
run is of the final RTL. Each layout took
2 to 10 minutes per unit, each unit's equivalence proof 4 s to 15 minutes, and each gate-level
case about 16 minutes, on a loaded machine.

### Synthesis by unit

Measured by `make synth` on the whole block, with the units kept as modules. Slack is by ideal
clocks and fan-out wires at the slow corner.

| unit | cells | area (um2) | registers | macros | worst slack (ps) |
|---|---|---|---|---|---|
| lrp_regs | 70,541 | 11,884 | 18,708 | 0 | 336 |
| lrp_shot | 2,542 | 1,500 | 520 | 4 | 358 |
| lrp_ingress | 25,586 | 3,862 | 3,989 | 0 | 874 |
| lrp_hist | 49,566 | 77,218 | 7,176 | 256 | 722 |
| lrp_bgest | 55,412 | 7,647 | 9,795 | 0 | 208 |
| lrp_mf | 51,637 | 7,232 | 7,673 | 0 | 759 |
| lrp_peak | 16,772 | 2,747 | 3,540 | 0 | 256 |
| lrp_range | 18,222 | 2,539 | 3,387 | 0 | 179 |
| lrp_zoom | 30,685 | 4,776 | 6,786 | 0 | 719 |
| lrp_out | 53,014 | 10,083 | 13,827 | 6 | 109 |
| whole block | 373,983 | 129,489 | 75,403 | 266 | 109 |

### Output pins

The same synthesis run reports every path to an output port. Of the 360 output bits, 135 come
from a register through one inverter (the library's flops have an inverted output) and 13 are
constants. The remaining 212 bits are the AXI-Stream valid, data and last and the AXI write
valid, data, strobes and last, which pass through the output queues' read multiplexers and the
idle-payload gate. The interface specification (Top-level ports) lists them with the reason.

## Release 1.0

Release 1.0 contains every unit of the block in RTL with the features listed above, the
interface specification, the firmware register header, the unit and top-level testbenches with
the reference model, the four proofs, the mutant table, coverage, and the synthesis, layout,
equivalence and gate-level targets. The targets of the requirements that the suite measures are
met, apart from the synthesis margin in one group of DMA paths, and no test shows data
corruption or a hang. The known issues below list the one failing test, whose fault is in the
reference model, and what the layout and the proofs do not yet reach.

Release 1.0 does not contain the later work of the requirements: a second pass of pile-up
correction over the fine windows, spatial filtering across neighbouring channels, per-channel
adaptive shot counts, compressed histogram dumps, ECC on the histogram SRAM and coded shot
sequences.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a weakness found by
review or a probe, with its reason.

- `top_dma_load_running` fails. The reference model makes a descriptor load active from the next
  frame boundary, while the interface specification (DMA, Loading) makes it active at the next
  pass start. The RTL follows the specification, so the model is at fault.
- The reference model rejects a DMA stream that is enabled before any load, which the
  specification says writes each frame contiguously from its base. The top-level cases load
  tables before they enable a stream.
- A point-stream modifier that targets a dimension at or above the stream's dimension count is
  not specified. The model refuses such a load with reason 4.
- Timing: five endpoints of the histogram DMA's modifier sums (`lrp_out_modseq`) have +109 to
  +141 ps by ideal clocks, under the 150 ps margin, although the layout estimate gives +366 ps
  for the whole block. Two rounds of RTL fixes closed every other path.
- Layout: routing leaves spacing faults at the M4 pins of the register-file macros, so
  `lrp_shot`, `lrp_out` and `lrp_hist` miss zero DRC and have no timing after route. Neither the
  whole block nor `lrp_hist` at full size was laid out.
- Equivalence: the whole-block run found no answer within its budget, so the units are proved
  one by one. The top level's own logic (reset synchronizer and wiring) is not proved, nor are the
  routed netlists of `lrp_bgest`, `lrp_zoom` and `lrp_ingress`. The layout and equivalence
  figures predate the last timing fixes.
- Formal: the configuration proof covers `lrp_regs` alone. The proof over `lrp_regs`, `lrp_shot`
  and `lrp_ingress` together is not built.
- Formal: the histogram proof runs at 4 banks, because the unit does not build at 2. No cover
  reaches saturation with 16-bit counts; the induction step and `hist_formal_sim` cover it.
- Formal: the DMA burst proof is bounded at 14 steps with two bursts outstanding. The limit of
  eight outstanding bursts and a second whole pass after an error are checked only in
  simulation.
- The two configuration snapshots (6,750 bits) are held in flops outside the RAM wrapper, because
  acquisition and processing read every field of them in every cycle.
- The AXI-Stream and AXI write-data outputs pass through the output queues' read multiplexers
  and the idle-payload gate rather than coming straight from flops.
- An APB transfer whose setup phase falls into the internal reset completes with one wait state,
  because its response must come from a flop that is still in reset at the release edge.
- Coverage: three saturation arms are never reached, the out-of-window counter of `lrp_ingress`
  (2^24 events of one channel in one frame) and the two background clamps of
  `lrp_peak_threshold` (an ambient level far above any bin count).
- The matched filter unit test reads its channel information file both as input and as expected
  output, so a wrong value in that file cannot fail the test.
- The centroid weight limits keep the window in place on a two-bin tie only while the far-side
  drops exceed 1/16 of the outer weights. A probe with a second seed (2,048 channels) found 1 of
  7,807 pile-up centroid echoes at 0.184 bin, above 1/64.
- Several single stages in ranging and threshold add or compare 41 to 49 bits, against the rule
  of one 32-bit add per stage. They meet timing with at least +179 ps.
- The frame number's incrementer relies on a keep attribute in synthesis, without which the
  boundary is folded into the carry chain.
- The histogram load check refuses every row below 8 elements, although rows of 4 to 7 that each
  lie in one line would keep pace. Rows that do not meet in consecutive lines keep pace only
  while write responses return within about 2n cycles for rows of n elements.
- The elaboration check finds reads past an array end by scanning the synthesis front end's
  warnings, because no option turns them into errors.
- The night case at 0.001 counts per bin runs a threshold factor of 15.94. The high-ambient case
  reaches 0.25 counts per zoom bin, because more events per shot do not fit the four TDC lanes.
  Zoom range figures come from MANUAL windows, and AUTO windows are checked against the model
  only.
- A descriptor load that lands exactly at a pass start is covered only by the output unit test
  (`out_load_race`), not at the top level.
- The checker judges interrupt bits only where the event is clearly before or after the read,
  and allows counters 8 cycles of latency.
