# Dalim-LRP

Dalim-LRP is the receiver die of a long-range automotive lidar: a 64-channel direct time-of-flight
histogramming and ranging processor. It takes four TDC events per cycle at 333 MHz, accumulates
1,024 bins of 16 bits per channel in ping-pong SRAM, finds up to four echoes per channel with
sub-bin range, intensity and confidence, and streams point records and histogram dumps over AXI.
Firmware drives it through APB4 registers. This is release 1.0 with fine-window pile-up
correction, spatial filtering, per-channel adaptive shot counts, packed histogram dumps and
ECC on the histogram SRAM added, and the ID register reads version 1.5.

```
          APB4 ──► lrp_regs ◄──────────── counters, status, frame done ─────────────┐
                   │ shadow ─commit─► committed ─boundary─► snapshot[0..1]           │
                   ▼                                                                 │
laser_trig_o ◄─ lrp_shot ── shot contexts, closes ──► lrp_ingress ◄── TDC markers     │
spad_gate_o  ◄─    │ (limiter, slot selection)             │     ◄── 4 event lanes    │
frame_sync_o ◄─    ▲ buffer states            4 tagged updates per cycle             │
                   └──────────── lrp_hist (2 buffers x 16 banks, SEC-DED row RMW)    │
                                          │ readout, 4 bins per cycle, clear on read │
                       ┌──────────────────┴─────────────────────┐                    │
                       ▼                                        ▼                    │
   lrp_bgest ─► lrp_spatial ─► lrp_mf ─► lrp_peak ─► lrp_range ─► lrp_out ─► AXI4-Stream points
   (Coates,     (3 x 3 over     (16 taps) (threshold, (interpolation, │  ─► AXI4 128-bit DMA
    ambient)     neighbours)              NMS, top 4)  offsets,       │ accepted points
                                                       scaling)       ▼
                                  windows, shifts ◄── lrp_zoom, lrp_adapt ◄── boundary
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
- Shot sequencer with LFSR dither and an eye-safety limiter over a sliding window of 333,500
  cycles (1 ms at the fastest specified clock, 333.5 MHz) that survives reset. The trigger,
  frame sync and SPAD gate pins and the APB response come from flops.
- Pre-window counts per buffer, channel and zoom window, and with FINE_PILEUP a second pass of
  dead-time correction over the fine windows that adds each window's pre-window share, with a
  dead-time corrected ambient rate for windowed channels.
- Dead-time Coates pile-up correction with a UQ5.20 logarithm of counts carried with 8 fraction
  bits, so a fine window's pre-window share keeps its fraction, corrected and filtered values
  with 8 fraction bits, an ambient level and threshold with 16 fraction bits, a 16-tap matched
  filter, non-maximum suppression, the four strongest echoes, parabolic or centroid
  interpolation to 1/64 bin, zero offsets, intensity and confidence.
- With SPATIAL, each enabled coarse channel's corrected histogram is replaced by a 3 x 3
  weighted sum over a grid of 1, 2, 4 or 8 columns, with absent neighbours' weights moved to
  the centre, a per-bin gate against bright neighbours, and a matched variance level for the
  threshold and the confidence. The ingress aligns each channel's bins by the whole-tick part
  of its zero offset, so neighbours are summed on one time base.
- Closed-loop zoom tracks in raw tick time that place later frames' windows and fall back to
  coarse binning.
- With ADAPT, each channel takes only every 2^s-th shot slot, with its own shift of 0 to 7 from
  the SHOTS table (MANUAL) or from a closed loop on its own strongest echo (AUTO). The SPAD gates
  and the ingress follow the slot selection, pile-up correction and the ambient rate use each
  channel's own shot count, and intensity is scaled to the frame's full shot count. Zoom track
  and AUTO updates of a frame are applied at the boundary two frames later.
- AXI4-Stream point records with a trailer per frame, and an AXI4 DMA with multi-dimensional
  stream tables, static modifiers, beats assembled across row edges and SLVERR and DECERR
  recovery.
- With FORMAT PACKED in the histogram stream's table, each dump frame is written as a lossless
  bit string: per group of 16 bins a 5-bit width and the counts at that width, one block per
  channel padded to a beat, four header beats with the frame's ID, mode, shot counts and shifts,
  and a trailer with the frame's length. A frame is 197 to 8,389 beats against 8,192 raw. The
  format is bound at the pass start, which is the packer's input, and a last-dump register set
  and `sw/lrp_dump.c`, firmware's decoder, go with it.
- Every histogram bank row (four counts of one channel) is stored under a (72,64) Hsiao SEC-DED
  code over its data and its address, in a ninth check macro per bank. Single-bit errors are
  corrected and scrubbed by the next access and counted, double-bit errors and one- or two-bit
  address faults are counted and flag the channel, which then reports no echoes (with SPATIAL
  its neighbours of nonzero weight too) and leaves its zoom tracks and AUTO entry unchanged.
  Per-frame counts and masks, saturating counters, sticky status with interrupts, a first-UE
  capture and a one-shot ECC_INJECT for self-test go with it.

The block is specified in [doc/interface.rst](doc/interface.rst), the units' boundaries in
[doc/microarchitecture.rst](doc/microarchitecture.rst), verification in
[doc/verification.rst](doc/verification.rst), the layout in [doc/layout.rst](doc/layout.rst) and
the design review in [doc/design_review.rst](doc/design_review.rst). Firmware uses [sw/lrp_regs.h](sw/lrp_regs.h)
and decodes packed dumps with [sw/lrp_dump.c](sw/lrp_dump.c).
The tools that run each step, and their versions, are listed in
[tools/README.rst](tools/README.rst).

## Building and testing

```
make lint             # Verilator -Wall and slang on the simulation and synthesis builds
make elab             # synthesis front end: no latch, loop, undriven or multiply driven net,
                      # and no read past an array end
make test             # unit and top-level tests on fixed seeds, with assertions on
make test-four-state  # the cases of dv/four_state_tests.txt again, unreset from the unknown state
make test-four-state-full  # every top-level case that way, before a release
make mutants          # the planted one-line faults of dv/mutants/mutants.csv, each against its unit's tests
make mutants-equiv    # proofs that the surviving mutants equal the product
make formal           # SymbiYosys proofs
make formal-bugs      # deliberate test bugs against the proofs and their testbenches
make regs-bugs        # deliberate test bugs against the register file's unit testbench
make coverage         # line, branch and cover-point coverage with Verilator, listed tests
make coverage-select  # every test in Verilator, then the list of tests that reach the same points
make synth            # synthesis of the whole block or of one unit (SYNTH_TOP)
make pnr              # layout of every unit on the stock OpenROAD flow for ASAP7, after make synth
make equiv            # equivalence of synthesized or routed netlists to the RTL
make gls              # four top-level cases on the synthesized netlist, from unknown state
make -j8 ci           # every CI step side by side on 8 job slots, logs in build/ci
```

CI runs `.ci/run`, which stops at once when less than 8 GB of disk is free, because a full run
leaves about 6 GB of builds and a full disk shows up only as scattered build and read errors. It
then installs the Python packages and runs `make ci` with one job slot per core. `make ci`
starts `make coverage`, `make test`, `make test-four-state`, `make mutants`,
`make formal`, `make mutants-equiv`, `make lint` and `make elab` at once, and every runner
takes a slot for each of its jobs, longest first. `dv/scripts/ci_report.py` then prints each
step's log, a table of step times with the CPU time of each step, a `FAILED step` line for each
failed step and the summed line `N passed, N failed`, and the run fails if any step failed. How
CI runs, what runs more than once and what leaves CI is described in the
[verification note](doc/verification.rst), section Continuous integration. Coverage runs
the tests of `dv/coverage_tests.txt` that `make coverage-select` (outside CI) marked `run`, and
every test that the list does not name. The four-state run in CI takes the 14 cases of
`dv/four_state_tests.txt`, and `make test-four-state-full` runs every top-level case that way
before a release. Its last run, on 2027-01-04 on commit 074a520, gave 120 passed, 0 failed, in
2,372 s with three jobs on a shared machine and 7,945 s of CPU. `make synth` (about 1.5 minutes), `make pnr`
(about 16 minutes on 8 cores), `make equiv` and `make gls` run outside CI.

| run | cores | wall time | CPU time | result |
|---|---|---|---|---|
| `.ci/run`, clean clone of efae812 (version 1.3), empty HOME | 8, idle | 2,657 s | not recorded | 441 passed, 0 failed |
| `.ci/run`, clean clone of 9de2876 (efae812 with the CPU record), empty HOME | 2 (`taskset -c 0,1`) | stopped after 31 minutes with 30 of 211 tests of `make test` done and no coverage build | | |
| `.ci/run`, clean clone of 4731c96 (version 1.4), empty HOME, on 2026-12-21 | 8, idle | 2,565 s | 19,753 s: `make test` 8,449 s, coverage 6,692 s, proofs 2,099 s, mutants 1,503 s, four-state 880 s, mutant proofs 97 s, lint 30 s | 454 passed, 1 failed (`out_load_race` in Verilator, since fixed) |
| the same tree on 2 cores, by its CPU time | 2 | at least 9,877 s (165 minutes) | 19,753 s | not run |
| `.ci/run` of c151225 (version 1.4 with the CI cuts) by the landing's CI, on 2026-12-21 | 8 | 1,222 s | not recorded | passed |
| `.ci/run`, clean clone of d0f9e31 (version 1.5), empty HOME, on 2026-12-22 | 6 | 1,975 s | 11,758 s: `make test` 4,620 s, coverage 4,855 s, proofs 1,053 s, mutants 781 s, four-state 376 s, mutant proofs 50 s, lint and elab 22 s | 549 passed, 2 failed, both listed known issues (mutant 99 and `out_random_seed1` in the coverage build), exit 0 |
| `.ci/run`, clean clone of a8860c2 (version 1.5 with the review's fixes), empty HOME, on 2026-12-23 | 8, shared with layout runs | 2,952 s | 15,993 s: coverage 7,001 s, `make test` 6,009 s, proofs 1,370 s, mutants 978 s, four-state 566 s, mutant proofs 43 s, lint and elab 25 s | 571 passed, 2 failed, both listed known issues (mutant 99 and `out_random_seed1` in the coverage build), exit 0 |
| `.ci/run`, clean clone of 7abf163 (version 1.5 with the review's fixes, the coverage list of version 1.5), empty HOME, on 2026-12-23 | 8, idle but for the run | 2,647 s | 14,537 s: `make test` 6,313 s, coverage 4,915 s, proofs 1,607 s, mutants 1,043 s, four-state 593 s, mutant proofs 40 s, lint and elab 26 s | 564 passed, 1 failed, the listed known issue mutant 99, exit 0 |
| `.ci/run`, clean clone of 5083dbe (version 1.5 with the shared centroid weights for every echo), empty HOME, on 2026-12-23 | 8, shared with two gate-level cases for its first 12 minutes | 1,553 s | 11,411 s: `make test` 4,646 s, coverage 4,689 s, proofs 940 s, mutants 699 s, four-state 389 s, mutant proofs 30 s, lint 16 s | 568 passed, 1 failed (mutant 99, listed) |
| `.ci/run`, clean clone of df8cc7f (version 1.5 with the tests of the zoom window refusal's scope), empty HOME, on 2026-12-24 | 8, idle but for the run | 1,758 s | 13,948 s: `make test` 6,000 s, coverage 5,465 s, proofs 1,093 s, mutants 844 s, four-state 486 s, mutant proofs 39 s, lint and elab 21 s | 571 passed, 1 failed (mutant 99, listed), exit 0 |
| `.ci/run`, clean clone of 56aa51c (the layout of every unit in `make pnr`), empty HOME, on 2027-01-03 | 8, shared with two equivalence proofs at a time | 2,221 s | 17,210 s: `make test` 7,628 s, coverage 5,865 s, proofs 1,764 s, mutants 1,227 s, four-state 638 s, mutant proofs 61 s, lint and elab 27 s | 571 passed, 1 failed (mutant 99, listed), exit 0 |
| `.ci/run`, clean clone of 074a520, empty HOME, on 2027-01-04 | 2 (`taskset -c 0,1`), beside layout, proofs and four-state and gate-level runs on the other six | stopped after 99 minutes with 43 of the 278 tests of `make test` and 18 coverage runs ended, none failed, and no other step started | | |
| `.ci/run`, clean clone of ae297fe (the CI disk check and the named file faults), empty HOME, on 2027-01-04 | 8, shared with two gate-level runs | 3,164 s | 19,868 s: `make test` 8,747 s, coverage 6,734 s, proofs 2,044 s, mutants 1,448 s, four-state 788 s, mutant proofs 69 s, lint and elab 37 s | 571 passed, 1 failed (mutant 99, listed), coverage 1,818 of 1,822 lines and 2,139 of 2,142 branches, exit 0 |

The targets are about 30 minutes on 8 idle cores and under 90 minutes on 2 cores. Version 1.4
met both (73 minutes on 2 cores for f1d4854, in the verification note, and 20 minutes on 8 cores
for c151225). The last run of version 1.5 on 8 idle cores (df8cc7f) took 29 minutes, but its
13,948 s of CPU cannot fit in 90 minutes on 2 cores, so the 2-core target is missed (Known
issues).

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
| range error, 99.9th percentile, plain centroid | 1/64 bin | 0.0078 bin over 3,072 peaks on 2026-12-23 | `make test` (top_range_plain) |
| range error, 99.9th percentile, pile-up parabolic | 1/64 bin | 0.0079 bin over 3,328 peaks on 2026-12-23 | `make test` (top_range_pileup) |
| range error, 99.9th percentile, pile-up centroid | 1/64 bin | 0.0079 bin over 3,072 peaks on 2026-12-23 | `make test` (top_range_pileup) |
| range error, 99.9th percentile, coarse frames | 1/64 bin | 0.0078 bin (plain) and 0.0079 bin (pile-up), over 6,399 and 6,400 peaks on 2026-12-23 | `make test` (top_range_plain, top_range_pileup) |
| range error, 99.9th percentile, zoom frames | 1/64 bin | 0.0078 bin over 6,400 peaks on 2026-12-23 | `make test` (top_range_zoom) |
| range error, 99.9th percentile, ambient 0.001 / 0.01 / 0.07 counts per bin | 1/64 bin | 0.0076 / 0.0075 / 0.0075 bin, over 6,249 / 6,968 / 5,514 peaks, coarse and zoom each within 0.0076 | `make test` (top_range_night_0p001, top_range_night_0p01, top_range_night_0p07) |
| range error, 99.9th percentile, normal and high ambient | 1/64 bin | 0.0078 bin (0.1 counts per bin), 0.0077 bin (1.0 counts per coarse bin), on 2026-12-23 | `make test` (top_range_plain, top_range_ambient_high) |
| detection agreement, every mode above | 99% | 100% in every mode on 2026-12-23 | same tests |
| range error, 99.9th percentile, zoom frames with fine-window correction, 0.1 / 1 / 4 counts per fine bin | 1/64 bin | 0.0079 / 0.0078 / 0.0078 bin, 2,816 peaks each, on 2026-12-23 | `make test` (top_range_fine_0p1, top_range_fine_1, top_range_fine_4) |
| detection agreement, same fine-window modes | 99% | 100% in each | same tests |
| range error, 99.9th percentile, fine windows at 25 to 40 shots with returns in the first fine dead time of each window, 5-tap / 1-tap kernel, parabolic and centroid | 1/64 bin, at most 0.1% of peaks beyond | 5-tap 0.0090 (parabolic) and 0.0086 (centroid) bin over 4,354 and 3,904 peaks, 1-tap 0.0080 and 0.0082 bin over 4,940 and 4,365 peaks, 0 peaks beyond 1/64 bin in each, on 2026-12-23 | `make test` (top_range_fine_share_k5, top_range_fine_share_k1) |
| detection agreement, same cases | 99% | 100% and 99.90% (5-tap), 99.88% and 99.86% (1-tap) | same tests |
| range error, 99.9th percentile, few-shot fine windows at `s_c = 0` (32 to 40 shots, FINE_DEAD_TIME drawn from 20 to 60, K 4.0), 5-tap / 1-tap kernel, parabolic and centroid on the same shots | 1/64 bin, at most 0.1% of peaks beyond | 5-tap 0.0080 (parabolic) and 0.0088 (centroid) bin over 7,538 and 5,016 peaks, 1-tap 0.0079 and 0.0081 bin over 7,676 and 5,118 peaks, 0 peaks beyond 1/64 bin in each, on 2026-12-23 | `make test` (top_range_fine_few_shots) |
| detection agreement, same case | 99% | 99.91% and 99.94% (5-tap), 99.90% and 99.92% (1-tap) | same test |
| false echoes per channel and frame, same fine-window modes | reported | 0 in 704 channel frames each, with and without the pass | same tests |
| false echoes in AUTO windows overlapping by 312 bins, pass on | 0 | 0 in 576 channel frames | `make test` (top_fine_overlap) |
| fine range bias of a strong return, 1 count per fine bin, model | smaller with the pass | -4.94 ticks without the pass, +0.06 ticks with it, over 128 returns | `make test` (model_selftest) |
| range error, 99.9th percentile, SPATIAL at COLS 8 with Gaussian weights, pile-up off / on | 1/64 bin | 0.0078 / 0.0078 bin over 3,328 / 3,072 peaks on 2026-12-23 | `make test` (top_spatial_range_gauss) |
| range error, 99.9th percentile, SPATIAL at COLS 8 with the plain sum, pile-up off / on | 1/64 bin | 0.0078 / 0.0078 bin over 3,328 / 3,072 peaks on 2026-12-23 | `make test` (top_spatial_range_sum) |
| range error, 99.9th percentile, SPATIAL at COLS 1, pile-up off / on | 1/64 bin | 0.0078 / 0.0079 bin over 3,328 / 3,072 peaks on 2026-12-23 | `make test` (top_spatial_range_cols1) |
| detection agreement, same SPATIAL modes | 99% | 100% in each | same tests |
| false echoes per channel and frame, same SPATIAL modes | reported | 0 in 832 and 768 channel frames of each kernel | same tests |
| true echoes on a weak wall, model, 256 channel frames | more with the filter | 132 without the filter, 234 with it | `make test` (model_selftest) |
| echoes at a bright sign's range in its 8 neighbours, 2,000 counts beside sky at 0.5 counts per bin | 0 with the gate | 56 in 7 frames with the gate off, 0 in 6 frames with it on | `make test` (top_spatial_gate) |
| distance error of a wall with zero offsets 24 ticks apart between neighbours, SPATIAL | reported | mean 0.68 ticks, worst 2.73 ticks over 1,152 echoes | `make test` (top_spatial_align) |
| range error, 99.9th percentile, ADAPT MANUAL with shifts 0 to 2, pile-up off / on | 1/64 bin | 0.0078 / 0.0078 bin over 5,376 peaks each on 2026-12-23 | `make test` (top_adapt_range_plain, top_adapt_range_pileup) |
| range error, 99.9th percentile, ADAPT MANUAL with shifts 0 to 3, zoom frames with FINE_PILEUP, 400 / 128 shots | 1/64 bin | 0.0087 bin over 3,328 peaks at 400 shots and 0.0096 bin over 3,320 peaks at 128 shots (16 selected at shift 3), on 2026-12-23 | `make test` (top_adapt_range_fine, top_adapt_range_fine_fewest) |
| detection agreement, same ADAPT modes | 99% | 100% in each, 99.82% at 128 shots | same tests |
| AUTO on saturating, steady and dark channels, model, 24 frames of 512 shots | fewer saturated channels and gate-on shot-channels | saturated channels per frame 8.00 without AUTO, 1.33 with it (0 in the last 12 frames); SPAD gate-on shot-channels per frame 32,768 without, 24,416 with (23,168 in the last 12); no channel moved both up and down, dark channels stayed at 0 | `make test` (model_selftest) |
| AUTO state against the model, frame by frame | equal, no oscillation | every ADAPT_STATE read and every point equal to the model; saturating channels 0 to 3, weak channels 3 to 0, no channel rose and fell in turn, stray counts at zero ambient never raised a shift | `make test` (top_adapt_auto_steady) |
| fewest shots accepted with ADAPT at SHIFT_MAX 7 | 16 selected slots | 1,921 shots accepted and run, 1,920 refused with reason 14 | `make test` (top_adapt_fewest_shots) |
| last slot to last point, within the scope that the interface specification gives (Processing) | 20,000 cycles | on version 1.5, one cycle more than version 1.4 each from the readout's decode stage: 17,175 cycles (top_latency, top_coarse_basic), 17,212 cycles with 64 windowed channels and the pass (top_fine_latency), 19,901 cycles with SPATIAL at COLS 8 and the long-range setting (top_spatial_latency, and top_ecc_spatial_latency with planted flips), 17,630 cycles with ADAPT at the long-range setting (top_adapt_latency) | `make test` (top_latency, top_coarse_basic, top_fine_latency, top_spatial_latency, top_ecc_spatial_latency, top_adapt_latency) |
| held boundaries, shortest accepted frames | 0 | 0 in 10 frames of 17,000 cycles with 64 windowed channels and the pass; 0 at 19,304-cycle SPATIAL frames at COLS 8 and in INTERLEAVE with one profile filtered | `make test` (top_fine_short_frame, top_spatial_short_frame) |
| held boundaries after a commit that clears SPATIAL, shortest frames | 1, last point within 20,000 cycles | 1 (1,431 cycles), last point at 19,445 cycles | `make test` (top_spatial_commit_off) |
| shots in any 1 ms window at the fastest specified clock (333.5 MHz) | at most the cap | a cap of 1 and slots 333 cycles apart: the slot 333,333 cycles after a fire is refused and the one 333,666 cycles after it fires, and no trigger comes before 333,500 cycles after the reset release | `make test` (top_safety_window, shot_seed1 to shot_seed3) |
| random commits under traffic | no wrong ID, no lost frame | 1,000 commits, 0 wrong IDs, 0 lost frames; 1,002 commits of SPATIAL, COLS, weights and gate, 0 wrong IDs, 0 lost frames; 1,002 commits of ADAPT, SHIFT_MAX, the marks and the SHOTS table (855 accepted), 0 wrong IDs, 0 lost frames | `make test` (top_commit_storm, top_spatial_storm, top_adapt_storm) |
| packed dump frame of zeros, and with every group at width 16 and saturated bins | 197 and 8,389 beats | 197 and 8,389 beats, each decoded back to the model's bins | `make test` (top_packed_zeros, top_packed_worst) |
| dump frames with a load result in every cycle from 20 before to 20 after the frame's first word | every frame in the format and layout of the table active at its pass start | all 41 offsets, RAW and PACKED tables in turn, each frame's LD_INFO and memory image as the table active at its pass start | `make test` (top_packed_load_sweep, out_packed_load_sweep) |
| random commits and descriptor loads under traffic, dumps every frame or two | no wrong ID, no lost frame | 936 commits (803 accepted) and 257 loads (200 accepted, RAW and PACKED in turn, 57 refused) over 350 frames, with 61 load results from 15 cycles before to 59 after a frame's close; 0 wrong IDs, 0 lost frames, each of the 296 dumps (148 raw, 148 packed, 65 cut) in the format, layout and base of the one table active at its pass start, decided from the LD_INFO reads; 359 s of simulator CPU in four parts | `make test` (top_packed_storm_part1 to top_packed_storm_part4) |
| histogram drops at four events a cycle with ECC, version 1.5 | 0 over 100,000 events for uniform bins, one bin and one bin moving over the four lanes of a row, with and without planted flips | 0 dropped in each of the six patterns (uniform, one bin and four lanes, each without flips and with a single-bit flip planted in 5% of cycles, half of them in the hot row, the one-bin and four-lane runs with flips also with an injection armed on the hot row) in each of five seeds | `make test` (hist_seed1 to hist_seed3, hist_ecc_seed4, hist_ecc_seed5) |
| last shot to last point in a packed dump frame, long range, SPATIAL at COLS 8 | 20,000 cycles, no readout stall | 19,864 cycles on version 1.5, 0 stall cycles counted from the ports | `make test` (top_packed_latency) |
| firmware decoder against the model's images | every bin and field equal, every malformed image refused | 16 images decoded equal, 28 malformed images refused with their codes | `make test` (sw_decoder) |
| address generation efficiency | 1.0 | 1.0 (`AGE_HIGHER` stays zero, including two inner dimensions wrapping on every iteration) | `make test` (out_age, out_random_seed1 to out_random_seed4) |
| proofs | pass at stated depths | histogram conservation on `lrp_hist` (unbounded), one configuration per frame on `lrp_regs` (unbounded) and across `lrp_regs`, `lrp_shot` and `lrp_ingress` (unbounded, at a 4-cycle frame limit and an 8-cycle safety window), eye safety (unbounded at a window of 6), DMA bursts (bounded, depth 14), the DMA pass binding of table, format and base at reduced sizes (bounded, depth 20), order, slot tags and slot reuse of `lrp_spatial` at 16 channels with rings of 7 and 11 slots (unbounded), the AUTO tables of `lrp_adapt` at 2 and at 64 channels (unbounded), the dump packer at reduced sizes with a decoder in the harness (bounded, depths 21 and 22), and the histogram row code at full size (every data, address and one or two stored-bit flips or address-bit differences, depth 1 of a harness without state) all pass; the histogram proof runs on the version 1.5 unit at 2 channels, 16 bins and 4 banks of 2 rows with an adversary that flips one stored bit of a quiet row per cycle, with the RAM read data and the row decoders cut and the decoders replaced by the contract that the row code proof shows; the proof across units also shows that each frame's gates, slot selection and shot counts follow its own snapshot's shifts | `make formal` |
| deliberate test bugs against the proofs across units, of the spatial ring, of the AUTO tables, of the dump packer, of the DMA pass binding, of the row code and of the histogram | each caught | 7 of 7 caught by the proof across units and by its testbench, 4 of 4 by the spatial proof and its testbench, 5 of 5 by the AUTO table proof and its testbench (6 of 6 with the flagged-channel bug of version 1.5), 9 of 9 by the packer proof and its testbench, 7 of 7 by the DMA binding proof and its testbench, 4 of 4 by the row code proof and its testbench, 5 of 5 by the histogram proof and its testbench; the last two and the flagged-channel bug were run on 2026-12-21 on version 1.5, script by script, and the whole `make formal-bugs` was not run again | `make formal-bugs` |
| deliberate test bugs against the register file's unit testbench | each caught | 68 of 68 on version 1.5 (17 of them in the ECC registers), and 68 of 68 again on 2026-12-24 with the zoom window test in the testbench and on 2027-01-04 (commit 074a520) | `make regs-bugs` |
| line and branch coverage of the RTL | 90% | version 1.5 with the review's fixes: 99.8% of lines (1,819 of 1,823), 99.9% of branches (2,149 of 2,152), 134 of 134 cover points hit, from the coverage list of version 1.5 and every test that it does not name, in the clean-clone CI run of 7abf163 on 2026-12-23; with the shared centroid weights, whose change removed lines, 1,818 of 1,822 lines, 2,139 of 2,142 branches and 134 of 134 cover points in the clean-clone CI runs of 5083dbe and df8cc7f; the full run of all 265 tests of commit 6703b21 in Verilator (`make coverage-select`) gave the same figures, and its list keeps 165 tests, 15 of the 115 top-level cases, in 2,832 of 16,876 s of test CPU | `make coverage`, `make coverage-select` |
| mutants | 30, killed or proved equivalent, at most two waived; later draws add rows over new lines | 94 rows: 86 killed, 5 proved equivalent (20, 41, 68, 73 and 88), 2 waived (43 and 45, both in the pre-window rate unit), 1 open (99, see Known issues); row 24 left the table when the fine-window share's fraction removed its line, and row 105, drawn in its place, is killed; rows 106 and 107, drawn over the shared centroid weights for every channel, are killed, and the ten ranging rows were run again on that RTL; row 108, not drawn, takes profile A as running zoom binning in every INTERLEAVE commit and whenever its ZOOM bit is set, and the register unit's `zoom_window` test kills it; the rows of the changed sequencer, output and background units were run again on the fixed RTL by `make mutants MUTANT_ARGS="--ids ..."` on 2026-12-23, and every row by the CI run | `make mutants`, `make mutants-equiv` |
| clock at the ASAP7 slow corner, synthesis | 333.33 MHz with 5% margin (150 ps) on every path | +221 ps by ideal clocks and fan-out wires and +407 ps by the layout estimate on the fixed version 1.5 RTL with the shared outer centroid weights for every echo (commit 4a85452) on 2026-12-23, and the same figures on a clean clone of 56aa51c on 2027-01-03, every endpoint above 150 ps by both, as the target requires. The worst path by ideal clocks lies in a product of the background unit's correction, and by the estimate inside the register file, into its snapshots. Synthesis builds buffer trees on nets of more than 16 readers. Without that limit the RTL of commit 51ab8cf left 33 endpoints under 150 ps by ideal clocks | `make synth` |
| clock after layout, every unit | setup and hold met at WC and BC, zero DRC, every net routed | plain `make synth` and `make pnr` on a clean clone of 56aa51c on 2027-01-03: every unit with 0 DRC, no open wiring, no net without a wire and no port without both delays, recovery and removal at the reset pins timed; setup at WC and hold at BC: `lrp_mf` +1,242.8 ps and +19.3 ps, `lrp_bgest` +1,019.3 and +16.6, `lrp_shot` +717.8 and +20.3, `lrp_out` +691.1 and +17.8, `lrp_peak` +674.9 and +19.7, `lrp_range` +598.6 and +18.0, `lrp_regs` +459.9 and +13.7, `lrp_ingress` +417.9 and +18.8, `lrp_adapt` +296.4 and +27.2, `lrp_zoom` +56.4 and +20.2 from the block netlist; `lrp_spatial` with a ring of 7 slots (28 macros) +398.5 and +17.6 and `lrp_hist` at 8 channels (32 macros) +342.2 and +15.1 from their own netlists, which `make pnr` synthesizes. Plain `make synth` and `make pnr` on a clean clone of 074a520 on 2027-01-04, with the corner report that gives the reset pin setting left by the last step, passed with byte-identical routed netlists and so the same figures | `make pnr` |
| netlist equivalence | synthesized and routed netlists equal to the RTL | the routed netlist of every unit of that `make pnr` run proved equal without hints on 2027-01-03, `lrp_hist` with `ChannelCount=8` and `lrp_spatial` with `ColsLimit=2`, in 2 to 871 s each, and those of the run of 074a520 on 2027-01-04 in 3 to 1,927 s each. The synthesized 8-channel `lrp_hist` proved with hints and the synthesized `lrp_range` of the block netlist of 4a85452 without, both on 2026-12-23. Synthesized netlists of all twelve units proved equal on version 1.3 RTL, and of `lrp_out_compress` and `lrp_regs` on version 1.4 | `make equiv` |
| gate-level simulation | every case passes, no output unknown after reset | on 2026-12-23 top_coarse_basic, top_dma_slverr, top_packed_zeros (packed dump frames of zeros) and top_ecc_inject (ECC flips planted through the ECC_INJECT register, corrected and uncorrectable, with the capture) pass the testbench and the checker on the synthesized netlist of the fixed version 1.5 RTL with the shared outer centroid weights for every echo and the fan-out limit (commit 4a85452), each from the unknown state, with no unknown output after reset. Every recorded output of top_coarse_basic and top_dma_slverr is equal cycle for cycle to its RTL run from the unknown state, by a comparison that `make gls` does not make and that was not made for the other two. The ECC cases that plant flips through the testbench backdoor cannot run on the netlist. On 2027-01-04 all four cases passed again on the block netlist of 074a520, from the unknown state and with no unknown output after reset, in 31 to 36 minutes each on a shared machine, and top_coarse_basic passed once more with the output check of later commits, which counts the cycles it judged: none of 437,791 had an unknown output | `make gls` |
| area, whole block | | 568,753 cells (105,078 registers) and 374 register-file macros, 186,138 um2, on the fixed version 1.5 RTL with the shared outer centroid weights for every echo (commit 4a85452) and the fan-out limit, which adds about 5% of cells and 1% of area. ECC added 34,346 cells, 5,883 registers, 32 check macros and 14,077 um2 against version 1.4, almost all in `lrp_hist` | `make synth` |

The block has 568,753 cells, far past 40,000, so it is laid out unit by unit from one
configuration and one SDC (`syn/config.mk`, `syn/lrp_top.sdc`). Plain `make pnr`, after
`make synth`, lays out all twelve units, three at a time. Ten come from the block's netlist.
`lrp_hist` is laid out at 8 channels (32 macros instead of 288) and `lrp_spatial` with a ring of
7 slots (28 macros instead of 76), from netlists of their own that the target synthesizes first.
The whole block is not laid out, and the 27 cells of `lrp_top` itself are in no layout. The
register-file macros are placed by a script on the track grid (`syn/macro_place.tcl`, described
in the layout note). The outputs have a minimum delay of -100 ps, so each output holds its value
for the 100 ps after the edge that every input assumes. `make pnr` fails a unit on negative
setup, hold, recovery or removal slack at either corner, on a corner report that does not show
the reset pins timed, on a router DRC fault, on a net without a wire, on open wiring and on a
port or endpoint without a delay. `make synth` fails on an endpoint under 150 ps. On 2027-01-03
plain `make synth` and then plain `make pnr` passed on a
clean clone of 56aa51c, in 92 s and 927 s on 8 cores. The unit layouts took 77 to 622 s each,
the two reduced ones with their synthesis, and every routed netlist was proved equal to its RTL
by `make equiv` without hints. On 2027-01-04 a clean clone of 074a520, with the corner report
that gives the reset pin setting left by the last step, passed both targets again and gave
byte-identical routed netlists, each again proved equal without hints. The detailed route of `lrp_spatial` may take up to 64 passes in
its one call, against 20 for the other units. The repair scripts `syn/route_again.tcl` and
`syn/fault_places.py` are not part of the flow.

The gate-level cases of `make gls` took 49 to 56 minutes each on the netlist of 6703b21, run side
by side on a machine with a load of 8 to 16 on 8 cores. On the netlist of 4a85452
top_coarse_basic and top_dma_slverr took 14 minutes each, run side by side with the simulator limited to two threads
each, and top_packed_zeros and top_ecc_inject 18 and 20 minutes, run side by side with a CI run.

### Synthesis by unit

Measured by `make synth` on the whole block of the fixed version 1.5 RTL with the shared outer
centroid weights for every echo (commit 4a85452) on 2026-12-23, with the units kept as modules and
nets of more than 16 readers buffered. The run took 71 s on 3 threads. Slack is by ideal clocks
and fan-out wires at the slow corner.

| unit | cells | area (um2) | registers | macros | worst slack (ps) |
|---|---|---|---|---|---|
| lrp_regs | 86,930 | 14,165 | 21,744 | 0 | 518 |
| lrp_shot | 5,417 | 1,887 | 946 | 4 | 519 |
| lrp_ingress | 55,445 | 8,273 | 9,013 | 0 | 861 |
| lrp_hist | 91,688 | 91,806 | 13,107 | 288 | 657 |
| lrp_bgest | 75,854 | 10,138 | 11,763 | 0 | 221 |
| lrp_spatial | 49,724 | 27,895 | 7,967 | 76 | 341 |
| lrp_mf | 53,880 | 7,398 | 7,743 | 0 | 764 |
| lrp_peak | 17,915 | 2,832 | 3,576 | 0 | 254 |
| lrp_range | 23,422 | 3,392 | 4,298 | 0 | 253 |
| lrp_zoom | 30,809 | 4,855 | 6,786 | 0 | 906 |
| lrp_adapt | 7,878 | 953 | 652 | 0 | 1,240 |
| lrp_out | 69,764 | 12,542 | 17,481 | 6 | 462 |
| whole block | 568,753 | 186,138 | 105,078 | 374 | 221 |

In the run of commit 51ab8cf, before every centroid echo took the shared outer weights,
`lrp_range` had 25,186 cells, 3,604 um2 and 4,501 registers, and the block 569,776 cells,
186,263 um2 and 105,281 registers.

ECC took `lrp_hist` from 50,202 to 86,691 cells, 7,776 to 13,107 registers and 256 to 288
macros between the version 1.4 and 1.5 runs, before the fan-out limit. The added registers are the bank pipelines' 72-bit decode,
add and write stages, the readout's held lanes (48 counts) and decode stage, and the summing of
the row reports. The 32 check macros hold one byte per data macro.

The pre-window counts double the ingress (4,096 more flops), and the fine-window pass adds about
12,000 cells to `lrp_bgest`. The spatial filter's ring holds 76 register-file macros, and its
alignment adds about 45 flops to each ingress lane. Adaptive shot counts add the AUTO tables of
`lrp_adapt`, the per-shift counts of the sequencer and the register file, and the ratio divider,
scaling products and shared centroid weights of `lrp_range` (about 9,400 cells).

### Output pins

The same synthesis run reports every path to an output port. Of the 360 output bits, 135 come
from a register through one inverter (the library's flops have an inverted output) and 13 are
constants. The remaining 212 bits are the AXI-Stream valid, data and last and the AXI write
valid, data, strobes and last, which pass through the output queues' read multiplexers and the
idle-payload gate. The interface specification (Top-level ports) lists them with the reason.

### Packed dump size

Measured by the model program `packed_figures` (`make test`) on Poisson histograms with two
returns of 50 to 2,000 counts per channel, six frames per point on fixed seeds. A raw dump frame
is 131,072 bytes.

| ambient counts per bin | coarse frame (bytes) | zoom frame (bytes) | against raw, coarse / zoom |
|---|---|---|---|
| 0.01 | 7,000 | 8,784 | 0.053 / 0.067 |
| 0.1 | 12,685 | 14,061 | 0.097 / 0.107 |
| 1 | 23,621 | 24,181 | 0.180 / 0.184 |
| 10 | 41,685 | 41,464 | 0.318 / 0.316 |
| 100 | 61,576 | 61,477 | 0.470 / 0.469 |
| every group at width 16 | 134,224 | 134,224 | 1.024, the stated bound of 8,389 beats |
| every bin zero | 3,152 | 3,152 | 197 beats |

## Release 1.0 and later work

Release 1.0 contains every unit of the block in RTL with the features listed above, the
interface specification, the firmware register header, the unit and top-level testbenches with
the reference model, the proofs, the mutant table, coverage, and the synthesis, layout,
equivalence and gate-level targets.

Fine-window pile-up correction (version 1.1), spatial filtering across neighbouring channels
(version 1.2), per-channel adaptive shot counts (version 1.3) and packed histogram dumps
(version 1.4) are the first four items of the later work of the requirements. Each is off at
reset (FINE_PILEUP and SPATIAL clear, ADAPT OFF, FORMAT RAW), so the register settings of each
earlier release give that release's points and memory images bit for bit, which every earlier
top-level case shows unchanged. Centroid points are one exception, because every centroid echo
shares its outer weights by the drops (interface specification, Interpolation). The other listed
exception is the zoom apply rule of version 1.3, which changes AUTO zoom windows after a frame
that completed before the next boundary (interface specification, Zoom tracks). Version 1.3
also answers the registers it adds where version 1.2 gave `pslverr`, and so does version 1.4. In version 1.4 a histogram
pass starts when the DMA takes a dump frame's first readout word, in front of the packer, so a
load result that arrives in the few cycles before the frame's first element now waits for the
next pass (interface specification, Packed dumps). Of the later work, only coded shot sequences
are not built.

## Known issues

Each line is a failing test, a missed target, a feature not yet built or a weakness found by
review or a probe, with its reason. A failing test, or a mutant that survives without a proof,
is listed in `dv/known_failures.txt` with the builds it fails in (`simulator`, `verilator` or
`mutants`), and is excused only in those builds.

- CI time: the clean-clone run of df8cc7f took 1,758 s (29 minutes) on 8 cores and 13,948 s of
  CPU. That meets the 8-core target of about 30 minutes, but even perfectly shared the CPU needs
  116 minutes on 2 cores, against the target of 90 minutes. The run of 5083dbe took 11,411 s of
  CPU, and the CPU time of the same steps varies by some thousands of seconds between runs on
  this machine. The run of 56aa51c, which shared the machine with equivalence proofs, took
  2,221 s and 17,210 s of CPU, and the run of ae297fe beside two gate-level runs took 3,164 s
  and 19,868 s, so both missed the 8-core target. The 2-core run of 074a520 was stopped after
  99 minutes with 43 of 278 tests of `make test` ended and no step but coverage started, so the
  2-core target is missed. CPU time is not free of the load either, because the same work of
  f1d4854 took 10,269 s of CPU on six cores against 8,639 s on two (verification note,
  Continuous integration). The longest steps are `make test` (6,000 s of CPU) and coverage
  (5,465 s), which also runs `top_range_fine_few_shots` and `top_commit_zoom_scope` because the
  generated coverage list predates them.
- Ambient: the out-of-window span U counts every tick of the gate, but timestamps have 14 bits,
  so no event's delay after its shot's start marker reaches 2^14 ticks less the marker's time.
  With a gate past that point the ambient level is lower than the true rate. The level is exact for the specified formula,
  which is what `top_ambient_wide_gate` and `top_ambient_wide_gate_long` check.
- Fine-window share: `bgest_log2_sweep` checks every input of the log2 below 2^16, and above it
  every 15-bit fraction below the leading one of every exponent, not every input. The bits below
  those 15 do not enter the result. The model's test of the corrected ambient level at S x U past
  2^31 computes its expected value with the same integer formula as the model.
- `lrp_bgest` forms `in_ready_o` from a copy of the pipeline's advance condition that a keep
  attribute holds apart, because behind the stages' enable tree its path had +48 ps by the layout
  estimate. The unit alone keeps only +156 ps by the estimate, at the output ports of its log2.
- `top_trailers_back_to_back` relies on each frame's processing ending within 17,000 cycles, with
  about 3,500 cycles of margin; its case file fails if the third boundary does not come then.
- The withheld-event figures of `top_adapt_safety_dither` in the verification note were taken at
  its earlier dither of 100 cycles and the earlier window. The case now runs a dither of 96
  cycles, which keeps its point at the window of 333,500 cycles, and those figures were not taken
  again.
- Layout: each unit is laid out alone against the port budgets of the SDC (900 ps of delay
  and 100 ps of hold at each port), and the whole block is not laid out, so the paths between
  units are signed off only through those budgets, and the 27 cells of `lrp_top` itself (the
  reset synchronizer's two flops, 21 buffers and four gates) are in no layout. `lrp_zoom` meets
  setup at WC with +56.4 ps, which passes the layout gate but is under the 150 ps that synthesis
  keeps. Its worst path runs from an input port to an output port through logic alone.
- Layout: `lrp_hist` is laid out at 8 channels, where each bank's check bytes (1,024 bits) stay
  in flops, so the layout has the 32 data macros alone and does not show how the 32 check macros
  of the full size route. Its 8-channel netlist misses the synthesis margin by the layout
  estimate: the path from `ecc_inject_i` to `ecc_inject_fired_o` runs through logic alone from an
  input to an output, so both port delays of 900 ps fall on it, and it keeps +3 ps, against
  150 ps. `make pnr` prints that report and does not fail on it, because the margin is signed off
  on the full block, where the path runs from the injection register of `lrp_regs` back to that
  unit and `make synth` meets it. The layout meets setup with +342.2 ps.
- Layout: in `lrp_regs` and `lrp_shot` hold repair stops at the flow's limit on inserted buffers
  after clock tree synthesis and closes only after global route, so a netlist that needs more
  hold buffers there could fail hold.
- Layout: the register-file units route cleanly only with their committed placements, and each
  setting was run once. `lrp_shot` left a short at an MY pin edge after an even strap with pairs
  27 um apart, `lrp_out` left 36 faults at one macro's read pins at that pitch, and
  `lrp_spatial` needs up to 64 passes of detailed route. A new netlist of these units can need
  another placement.
- Layout: `syn/routed_nets.py` takes a net as wired by its ROUTED keyword, so an open that keeps
  the keyword is counted only by the router's wiring check. The layout reports do not name their
  unit, so a report copied into another unit's folder would be read as that unit's.
- Synthesis: a change anywhere in the RTL redraws the whole netlist, and the worst slack of
  unchanged paths moved by up to about 360 ps between runs (`lrp_shot` from +485 to +124 ps by
  ideal clocks), so `make synth` can fail its margin after an unrelated change.
- ECC: mutant 99 survives unproved. It sets the reset value of the background unit's UE flag,
  which the first beat of a channel overwrites, and under the readout's order the first beat
  after reset starts a channel. The unit alone accepts any first beat, so the equivalence prover
  finds a difference, and no test can reach it without breaking the unit's input order. It is
  listed in `dv/known_failures.txt` for the mutant runner.
- ECC: the histogram proof runs at 2 channels, 16 bins and 4 banks of 2 rows, with the RAM read
  data and the row decoders cut and the decoders replaced by the contract that the row code
  proof shows. Its adversary flips at most one stored bit of a quiet row per cycle, and its
  injections are single-bit. It asserts conservation, no UE and valid code words, but not the CE
  counts, the first-UE capture, the UE flags or the injection's fire and refusal, which the unit
  and top-level tests check.
- Latency: the bound of 20,000 cycles from a frame's last slot to its last point holds only
  within the scope that the interface specification gives (Processing). The frame and every
  earlier frame back to the nearest one that closed after the previous frame's trailer (or to the
  first after reset) must have a shot window below 833 cycles and a first slot at least the
  shortest interval of its own profile after the previous frame's last slot. Outside it, for
  example a one-slot profile after a short-period profile in INTERLEAVE, or a shot window of
  thousands of cycles, a readout can wait for the previous one, that wait passes on to the frames
  behind it, and the bound is exceeded. No committed test measures those settings. The scope is
  conservative: at the shortest accepted frames with SPATIAL a frame can close before the previous
  frame's trailer, so after one frame outside the scope the stated bound covers no later frame of
  that run, although the wait drains.
- ECC: the last shot to last point at the long-range setting with SPATIAL at COLS 8 is 19,901
  cycles against the limit of 20,000, 99 cycles of margin, one cycle more than version 1.4 from
  the readout's decode stage.
- ECC: under sustained traffic on one row an armed injection on that row waits until the row is
  quiet, as the specification requires, so a self-test aimed at a hot row can wait indefinitely.
- ECC: the zero code word is all zeros for 32 of the 2,048 row addresses, so at those rows a word
  stuck at all zeros reads as a clean zero row.
- ECC: the deliberate test bugs of version 1.5 that the unit notes of the processing units list,
  and six against the histogram's unit testbench, were applied by scripts kept outside the
  repository, so they cannot be rerun from it. The planting scripts of the proofs and of the
  register file are committed.
- ECC: the simulator warns of a second writer on the behavioural row RAM's arrays, which the
  testbench backdoor writes from outside their always block.
- Adaptive shot counts: validation accepts INT_HIGH of 0 in AUTO, with which one stray count on a
  dark channel at zero ambient raises its shift. The interface specification leaves the mark to
  firmware.
- Adaptive shot counts: because a result counts only when its frame ran the current entry, an
  AUTO entry moves at most once in two frames of its profile, so a bright channel takes
  2 x SHIFT_MAX frames to reach SHIFT_MAX.
- Adaptive shot counts: an echo whose nonzero shift differs from that of the last scaled echo
  of its frame starts the intensity ratio divide in `lrp_range`. When that echo's sigma is 0 its
  point leaves up to 31 cycles later than without the divide. Nothing stalls at rated rates.
- Adaptive shot counts: the model's benefit run draws Poisson histograms over each channel's
  selected shots without dead time and without the per-shot ingress, whose selection is tested
  by the unit and top-level cases.
- Adaptive shot counts: the commit storm runs 1,002 commits over 16 frames, so only about 16 of
  its accepted settings run a frame. In the simulation of the proof across units, the adaptive
  profiles make frames longer, so only 2 and 6 boundaries per seed meet an accepted commit.
- Adaptive shot counts: at the fewest selected shots (16 at shift 3) the range target is met with
  the outer centroid weights shared by the drops, which every channel uses (interface
  specification, Interpolation). Eight further seeds of that case and of the 400-shot case were
  replayed on the model alone only while channels at shift 0 kept limits at 16 drops, and were not
  replayed on the current rule. They gave one centroid peak at 0.021 bin and one parabolic peak on
  a three-bin flat top at 0.031 bin. Both are single peaks, within the 0.1% that the target
  allows. The float estimator takes values within a relative 1e-12 of each other as equal,
  so that an exact tie goes to the lower bin. The range unit's own accuracy script still breaks
  such ties by float64 rounding.
- Adaptive shot counts: the TDC model withholds every event of a shot whose channel's gate stayed
  closed. The storm cases and `top_spatial_grid` present the events of disabled channels on
  purpose, as deliberate lines, so the block's gate is still tested. In those four cases the
  testbench's checks that apply only to scheduled events (a shot ending after its close, events
  running into the next trigger) and the withholding itself are not exercised, and
  `top_adapt_storm` also presents the events of unselected slots, which the block gates.
- Address generation efficiency: `dma_bind_formal_sim` reaches the `AGE_HIGHER` increment of
  `lrp_out_agu`, which the coverage exclusions had called unreachable. Its harness drives the
  histogram stream's table, sequencer and address generator alone, with passes of 2.6 iterations
  on average started back to back, and in seed 1 the generator waited for parameters in 114
  cycles, each within the first 8 cycles of a pass's run state, in raw and packed passes. The
  block's own tests keep `AGE_HIGHER` at zero (`out_age`, `out_random_seed1` to
  `out_random_seed4`), but we have not analysed whether a pass of the block can meet this wait,
  so the exclusion was removed rather than reworded.
- Packed dumps: the gate-level run cannot preload the histogram RAMs, because the netlist has no
  bank RAM wrappers to force. A stand-in testbench module fails any preload there, so
  `top_packed_worst`, the one case that preloads, does not run at gate level.
- Timing: the whole-block synthesis of version 1.4 keeps every endpoint above the 150 ps margin,
  but by the layout estimate its worst path, from the readout skid pointer of `lrp_hist` into the
  packer's frame information register in `lrp_out`, has only +156 ps. The path crosses two units
  and passes nets of 262 to 362 pins. The layout of `lrp_out` alone times only its own part of
  it, behind the input delay of 900 ps, and the two units were not laid out together.
- Packed dumps: the DMA pass binding proof is bounded at 20 steps, which reach the first
  iteration of a pass on a loaded table but not its second. Its loads use at most two dimensions
  and no modifiers, so modifier state and dimensions 2 and 3 lie outside it.
  `out_packed_load_sweep` and `top_packed_load_sweep` check the binding in simulation with a
  rotation table that has a modifier. The packer proof is bounded (depth 21 and 22) and reaches
  one packed frame after reset.
- Packed dumps: the sweep's first-word cycle (the frame's close plus 14) was found from a run,
  because the specification gives the readout's start only as a range, so it runs as seven parts
  and takes about five minutes.
- Packed dumps: no register tells firmware whether an accepted histogram load is still pending or
  which table a dump frame ran. `LD_INFO.FORMAT` tells two tables apart only when their formats
  differ, so firmware that reloads in the same format near a pass start cannot tell which table
  its next dump used. The storm therefore flips FORMAT on every accepted load, and it sets
  `DMA_HIST_BASE` only once, before its first dump.
- Packed dumps: the checker takes each dump frame's format from the `LD_INFO` reads made while
  that frame was the last dump. Where several orders of loads of one format and pass starts are
  left and explain the memory image equally well, it takes the cut flag and the last-dump set
  from the first. The checker does not judge `AGE_LOWER_HIST` reads, only that `AGE_HIGHER_HIST`
  stays zero.
- Packed dumps: `top_packed_latency` counts readout stalls from each channel's first point, and
  with SPATIAL at COLS 8 no point leaves before nine channels are read, so a stall within the
  first nine channels shows only as a wait for the first word. Its latency of 19,863 cycles
  leaves 137 cycles of margin, the same as without packing.
- Resets: the TDC model stops its lanes while `rst_ni` is low, so no case presents an event
  during the reset itself. The AUTO reset case presents events in the last cycle of the internal
  reset and in the first cycle after it.
- Zoom tracks: a frame's track updates now wait for the boundary two frames later. A frame that
  completes before the next boundary (a long frame) no longer reaches that next frame's windows,
  which changes AUTO zoom windows against version 1.2 in that case only. No earlier case runs
  such frames in AUTO zoom.

- Timing: synthesis trades spare slack for area, so the worst figures move from run to run by up
  to about 150 ps on unchanged paths. The frame boundary's path into the zoom tracks' auto windows
  of the new snapshot gave +301 ps in one run and +148 ps in the next by the layout estimate, and
  now has its own copy of the boundary register in `lrp_shot` (kept by an attribute). The
  pre-window rate job of `lrp_bgest` now reads its snapshot fields in its read step, which moved
  its paths from the input register from +104 ps to above +300 ps by the estimate. The shared
  centroid weights of `lrp_range` first missed the margin by ideal clocks (+132 ps) and were split
  into 16 x 8 halves. The final run keeps every endpoint above 150 ps by both measures.
- Equivalence: the whole-block run found no answer within its budget, so the units are proved
  one by one, and the top level's own logic (reset synchronizer and wiring) is not proved.
  `lrp_hist` and `lrp_spatial` are proved on version 1.5 RTL only at their reduced sizes
  (`ChannelCount=8`, `ColsLimit=2`), and their full-size netlists last on version 1.3 RTL. The
  synthesized `lrp_bgest` of version 1.3 was undecided within the 3,000 s budget in two runs,
  before and after its pre-window read step moved, and was proved only with the synthesis stages
  as hints.
- Formal: the proof across `lrp_regs`, `lrp_shot` and `lrp_ingress` runs with a 4-cycle frame
  length limit and an 8-cycle safety window and models the histogram by its buffer states. It
  checks an update's channel mask and slot selection but not its bin against the profile, and
  leaves out the pre-window counts. Its cover task needs 36 steps, took 63 minutes on a loaded
  machine with the shifts in the units, and runs outside `make formal`. It reaches no frame with
  a nonzero shift. The planted bugs fail its induction step, and a counterexample from reset is
  known only for the late snapshot.
- Formal: the histogram proof runs at 4 banks, because the unit does not build at 2. No cover
  reaches saturation with 16-bit counts; the induction step and `hist_formal_sim` cover it.
- Formal: the DMA burst proof is bounded at 14 steps with two bursts outstanding. The limit of
  eight outstanding bursts and a second whole pass after an error are checked only in
  simulation.
- Formal: the spatial proof runs at 16 channels and 4 groups per channel with rings of 7 and 11
  slots, so COLS 8 and the full ring of 19 slots are proved only in simulation. It cuts the
  unit's info path (gate levels, ambient and variance levels, flags) at its ports under a
  contract that `spatial_formal_sim` checks, follows data only up to the nine taps, and proves
  no liveness. A lost last beat would show only as a testbench watchdog.
- Spatial filter: the unit takes a channel info about every 28 cycles and stalls its input if a
  centre's info has not arrived when its output channel is due, which relies on `lrp_bgest`
  sending each info without waiting for later beats. For a frame without SPATIAL the value
  stream and its ready pass through the unit without a register, joining the pile-up unit's
  output queue to the matched filter's first stage.
- Spatial filter: the float estimator uses the same neighbour, presence and weight helpers as
  the bit-exact model, so a geometry error common to both would not show in the range targets.
  Only the model self-test's cross-check against SciPy's ndimage correlate (gate off) and the
  unit model's own check of that kind test the geometry independently. The alignment case
  judges distances against case limits (3.0 ticks worst, 1.5 ticks mean), not figures of the
  specification.
- Spatial filter: the commit storm with SPATIAL settings runs 1,002 commits over 16 frames, so
  only about 16 of its 854 accepted settings run a frame. The latency at the long-range setting
  with COLS 8 leaves 100 cycles of the 20,000-cycle limit.
- Mutants: a row is killed by the test runner's failure line for a test, and the runner fails a
  test on a nonzero exit or a missing PASS line. The copy's RTL must pass the elaboration check
  first, but a simulator build error after that check, a full disk among them, would still count
  as a kill. No recorded kill is known to be of that kind, and the kills were not read one by one.
- Mutants 49, 50 and 61 of `lrp_spatial` and 65 of `lrp_adapt` are killed only by assertions.
  Rows 50 and 61 lie in the order and frame-separation checks of the spatial unit, drawn before
  the draw learned to skip the assertion sections. Row 65 changes a judgement flag that no port
  is believed to show, which is not proved. The draw passes over continuation lines without an
  assignment, so the changed line of `lrp_peak` had no candidate, and it decides by pattern
  which signals only feed checks.
- The checker's count of false echoes per channel frame counts windowed channels only. The
  spatial cases count coarse channels in their own judge script (`dv/tests/cases/spatial_judge.py`).
- With FINE_PILEUP the threshold still assumes a Poisson spread, but corrected values spread
  wider. A model probe at a dead time of 40 fine bins, 400 shots, 2 photons per shot and 1 count
  per fine bin gave 17 noise echoes in 64 channel frames just behind strong returns, against 0
  without the pass. The overlap case runs at a threshold factor of 8 for this reason.
- With FINE_PILEUP the first windowed channel of each frame holds the readout for up to 38
  cycles while its rates are divided, because its counts are read only once its buffer is
  processed.
- Mutants 43 and 45 of the pre-window rate unit are waived. Neither changes a port in any input
  that the readout can send, and the equivalence proof cannot constrain the input to whole
  channels in order (reasons in `dv/mutants/waivers.txt`). Outside its read cycles `lrp_bgest`
  drives the count read address from registers without reset, which is unknown in a frame
  without windows, and nothing is taken from it then.
- About two thirds of the fine-window channels in the `lrp_bgest` unit vectors are pile-up
  clamped, because a pre-window count above the shot count is one of the corners they must reach.
- The checker judges each counter and status bit at the first read that the interface
  specification gives, but no top-level case reaches both sides of the SATURATION and QUEUE_DROP
  first reads, the end of the move to PROCESSING, a DMA_LOAD write while a load moves, a load
  waiting for a running pass, or a COUNTER_CLEAR meeting an event. AGE_LOWER is not judged at the
  top level.
- A DMA pass start is not visible at the ports, so a load or base write between a frame's close
  and its trailer is judged by trying each order against the memory image.
- The checker's memory image treats only histogram passes as cut short by a write error. A
  point-stream error is checked by the output unit tests (`out_decerr_points`, `out_decerr_overlap`,
  `out_error_stall`) only.
- `out_error_stall` catches an abort seen 1 cycle late only where the address channel frees
  between 3 cycles before and the cycle of the error response, and 3 cycles late up to 2 cycles
  after it. Which bursts wait in the output queues is not visible at the ports, and a burst dropped
  from the address skid before its data left would not be seen.
- The output unit testbench ends an aborted pass at the first burst that is not its next one.
  When the one burst that may still raise AWVALID after the error response has the address of the
  next pass's first burst, the testbench takes it as the aborted pass's. A wrong guess there shows
  as a failure one burst behind, never as a pass.
- The top-level checker does not judge slots within 2 cycles of a SAFETY_CAP write or of the end
  of the refusal after the reset release, so the exact release edge and the cycle from which a new
  cap applies are checked only by the shot unit tests typed from the specification. It also
  judges the slot 3 cycles after a write by the new cap, which the block applies only from the
  fourth cycle, so a lowering that would refuse exactly that slot gives a false failure (never a
  false pass). No committed case has such a slot.
- The two configuration snapshots (7,312 bits) are held in flops outside the RAM wrapper, because
  acquisition and processing read every field of them in every cycle.
- The AXI-Stream and AXI write-data outputs pass through the output queues' read multiplexers
  and the idle-payload gate rather than coming straight from flops.
- An APB transfer whose setup phase falls into the internal reset completes with one wait state,
  because its response must come from a flop that is still in reset at the release edge.
- Coverage: three saturation arms are never reached, the out-of-window counter of `lrp_ingress`
  (2^24 events of one channel in one frame) and the two background clamps of
  `lrp_peak_threshold` (an ambient level far above any bin count). The fine-window rate unit
  never waits for the count read port, because no test starts its read in the one cycle in which
  the ambient job holds the port.
- Several single stages in ranging and threshold add or compare 41 to 49 bits, against the rule
  of one 32-bit add per stage. They meet timing with at least +200 ps.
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
  only. The fine-window case at 4 counts per fine bin reaches that level with a narrowed event
  gate (ticks 300 to 3,200) for the same reason.
- A load whose first descriptor beat meets a pass start, and so cancels the table waiting for
  it, is aimed at that cycle only by the output unit test (`out_load_race`), not at the top level.
