# Dalim-LRP

Dalim-LRP is the receiver die of a long-range automotive lidar: a 64-channel direct time-of-flight
histogramming and ranging processor. It takes four TDC events per cycle at 333 MHz, accumulates
1,024 bins of 16 bits per channel in ping-pong SRAM, finds up to four echoes per channel with
sub-bin range, intensity and confidence, and streams point records and histogram dumps over AXI.
Firmware drives it through APB4 registers.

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
  survives reset.
- Dead-time Coates pile-up correction, ambient estimation, a 16-tap matched filter, a threshold
  of background plus k sigma, non-maximum suppression, the four strongest echoes, parabolic or
  centroid interpolation to 1/64 bin, zero offsets, intensity and confidence.
- Closed-loop zoom tracks that place later frames' windows and fall back to coarse binning.
- AXI4-Stream point records with a trailer per frame, and an AXI4 DMA with multi-dimensional
  stream tables, static modifiers and SLVERR recovery.

The block is specified in [doc/interface.rst](doc/interface.rst), the units' boundaries in
[doc/microarchitecture.rst](doc/microarchitecture.rst), and the design review in
[doc/design_review.rst](doc/design_review.rst). Firmware uses [sw/lrp_regs.h](sw/lrp_regs.h).
The tools that run each step are listed in [tools/README.rst](tools/README.rst).

## Building and testing

```
make lint      # Verilator -Wall and slang on the simulation and synthesis builds
make elab      # synthesis front end: no latch, loop, undriven or multiply driven net
make test      # unit and top-level tests on fixed seeds
make mutants   # planted one-line faults of the units in CI, each against its test
make formal    # SymbiYosys proofs
make coverage  # line and branch coverage with Verilator
make synth     # synthesis of the whole block or of one unit (SYNTH_TOP)
```

CI runs `.ci/run`, which installs the Python packages and calls `make lint`, `make elab`,
`make test`, `make mutants` and `make formal`. `make synth` and `make coverage` run outside CI.
There is no layout target yet.

## Measured results

Figures below were measured on this repository's own runs; each names the make target that
produced it. Synthesis figures are estimates before layout.

| item | target | measured | by |
|---|---|---|---|
| dropped events, four per cycle, 100,000 events, uniform bins | 0 | 0 | `make test` (top_zero_drop_random, hist_seed1) |
| dropped events, every event on one bin | 0 | 0 | `make test` (top_zero_drop_one_bin, hist_seed1) |
| dropped events, all 64 channels on one bin | 0 | 0 | `make test` (top_zero_drop_wall, hist_seed1) |
| range error against the float64 estimator, 99.9th percentile | 1/64 bin | 0.0076 bin parabolic without pile-up correction, 0.53 bin for centroid with pile-up correction (missed) | `make test` (top_range_accuracy) |
| detection agreement with the float64 estimator | 99% | 99.07% | `make test` (top_range_accuracy) |
| last shot to last point | 20,000 cycles | 17,076 cycles | `make test` (top_latency, top_coarse_basic) |
| random commits under traffic | no wrong ID, no lost frame | 1,000 commits (849 accepted), 0 wrong IDs, 0 lost frames | `make test` (top_commit_storm) |
| clock at the ASAP7 slow corner | 333.33 MHz (3.0 ns) | met by the synthesis estimate with 10 ps of slack; the unbuffered report misses by 314 ps on high-fanout nets | `make synth` |
| cells, whole block | | 328,733 cells (68,063 registers) and 266 register-file macros, 123,698 um2, before the fanout copies in the filter and pile-up stages (about 340,000 cells after) | `make synth` |
| line and branch coverage of the RTL | 90% | 94.1% of lines, 94.9% of branches (the target still fails, see known issues) | `make coverage` |
| mutants | 30 faults caught or proved equivalent, at most two waived | 26 killed, 2 proved equivalent, 2 waived | `make mutants`, `make mutants-equiv` |
| proofs | pass at stated depths | eye safety (unbounded at a small window), histogram conservation (depth 12), DMA bursts (depth 16), one configuration per frame (k-induction) all pass | `make formal` |

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a weakness found by
review, with its reason.

- `top_range_accuracy` fails: the 99.9th-percentile range error is 0.53 bin against 1/64 bin for
  centroid interpolation with pile-up correction. The centroid window is anchored on the peak
  bin, so when the float64 values tie two bins exactly, fixed-point rounding can pick the other
  bin and the window moves by one bin. Parabolic interpolation stays within 0.0076 bin.
  A probe of the model with pile-up correction and parabolic interpolation gave 0.01565 bin,
  just above 1/64, and is not yet a test of the suite.
- `out_throughput_short_rows` fails: a histogram dump whose rows start or end inside a 16-byte
  line needs two beats per eight bins and takes about 53,000 cycles. The load check refuses
  non-unit strides and short rows but not misaligned ones.
- Timing: the synthesis estimate meets 3.0 ns, but the unbuffered report of the whole block
  misses by 235 ps in the histogram DMA's address loop (`lrp_out_agu`). Layout (there is no layout target yet),
  equivalence of the netlists and a gate-level simulation have not been run.
- Formal: the histogram conservation proof is bounded (depth 12, per-cycle balance at depth 9),
  the DMA burst proof is bounded at depth 16 with OKAY responses only, and the eye-safety proof
  is unbounded but at a window of 6 cycles and a ring of 4. The configuration proof covers
  `lrp_regs` only.
- `laser_trig_o`, `frame_sync_o` and the first-cycle SPAD gates are a small AND of registers
  rather than flops, so that a held frame can start in the first cycle its buffer is free.
- The APB read path is combinational from the address to `prdata_o`, because transfers have no
  wait states. It is the first path to fail when the clock is tightened.
- Several single pipeline stages in the threshold and ranging add or compare more than 32 bits.
  They meet timing by the estimate.
- At very low ambient (about 0.07 counts per bin per frame) the model shows detection agreement
  of 0.951, because the ambient level and sigma round down. In zoom bins an ambient below 1/16
  count per bin rounds to zero, so any single count passes the threshold.
- The top-level cases cannot produce a missed start marker, which only the ingress unit test
  covers. The checker judges interrupt bits only where the event is clearly before or after
  the read, and allows counters 8 cycles of latency.
- `make coverage` fails although lines and branches exceed 90%: the test plan's cover points
  are not yet defined, and the two failing tests above contribute no data. Coverage is
  therefore not yet part of CI. The log2 table's odd entries 145 to 253, two saturation arms
  and one back-pressure arm of the DMA beat packer are never reached.
- Mutants 20 and 24 are waived. Mutant 20 changes the reset value of a register that every
  command writes before any read. Mutant 24 changes a comparison whose two arms give the same
  value at the boundary, but its equivalence run did not finish within 15 minutes.
