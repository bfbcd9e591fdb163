Verification
============

Coverage
--------

We measure line and branch coverage of the RTL with Verilator, because the simulator measures
none. ``make coverage`` builds once every testbench that the test manifest (``dv/tests.txt``)
uses, with line coverage, user coverage and assertions on. It runs the tests that the coverage
list (``dv/coverage_tests.txt``) marks ``run``, and every test of the manifest that the list does
not name, each with its own vector generation and plusargs. The tests of a testbench start as
soon as its build is done, and the top-level testbench is built first. The script
``dv/scripts/coverage.py`` stands in for the simulator. ``SIM`` and the top-level runner's
``SIM_CMD`` both call it, and it starts the Verilator build of the named testbench with the
test's seed and plusargs. The data of all runs is merged with ``verilator_coverage --write`` and
reported per RTL file and in total.

A test that starts no simulator writes no coverage data, and in Verilator it would run the same
program with the same inputs as in ``make test``. Coverage therefore leaves these tests to
``make test``, which judges them: ``regs_pins`` and ``shot_pins`` (Yosys), ``model_selftest``
and ``range_accuracy_model`` (the Python models). The coverage output begins with the header of
the coverage list, the tests that the list leaves out and those it does not name, and then names
these four. Every test that ``make coverage`` runs is judged twice, once in the simulator by
``make test`` and once in Verilator.

The target fails when any of the following holds:

- the coverage list is missing, holds a line other than ``run`` or ``skip`` and a test name, or
  names a test that the manifest lacks,
- line or branch coverage of the whole RTL is below 90%,
- a testbench does not build (the others still run, and the report is written),
- a test that the known-failure list does not give for the Verilator build fails, or
  simulates and writes no coverage data (see Known failures),
- an exclusion does not match exactly one source line and at least one point, or an excluded
  point was reached,
- the design and testbenches hold no cover point, or a cover point was never hit,
- our totals differ from ``verilator_coverage --report summary`` on the same data.

The table of every file, the uncovered points with their source text, the exclusions and
annotated sources are written to ``build/coverage``. After an edit of the exclusions,
``--report-only`` repeats the report from the data of the last run.

Test selection
~~~~~~~~~~~~~~

Most top-level cases reach no point that the unit tests and a few other cases do not reach, and
they are the long runs. ``make coverage-select``, which CI does not run, makes the coverage list
again in two steps:

1. It runs every test that starts a simulator in Verilator, into ``build/coverage-full``, with
   the checks and the report of ``make coverage``. Each test keeps its own data in its folder,
   and its wall and CPU time go to ``runs/times.txt``. A test may take four hours of wall time
   here instead of the hour of ``make coverage``, because on a shared machine a top-level
   case took many times its CPU time and a time-out fails it. The cycle watchdog of each
   testbench still ends a hung run. ``dv/scripts/coverage.py`` writes the start time of the
   run, the commit and whether the design, testbenches or cases had local changes to
   ``run.txt`` in the build folder before the first build starts.
2. ``dv/scripts/coverage_select.py`` reads each test's data and keeps every unit test and every
   test that failed as a known failure of the Verilator build. It then adds top-level cases greedily, the case with the
   most points still missing per CPU second of its Verilator run first, until the chosen tests
   reach every covered line, branch and cover point of the full run. Last, each chosen case is
   dropped again, the longest first, if the others still reach all of them.

The points are those of the report, counted once per source location, with the exclusions
applied. The chosen tests must also carry every counted and excluded point, so that the totals
and the matches of the exclusions stay those of the full run. The script fails unless its
counts from the per-test data equal the full run's report and the covered points of the
selection are exactly those of the full run. Passing the targets is not enough. The list it
writes gives in its header the start and commit of the full run as ``run.txt`` records them, its
totals and the summed CPU time of the full and of the selected tests in Verilator, and then one
line per test of the full run, ``run NAME`` or ``skip NAME``. The script fails when ``run.txt`` is missing
or lacks one of these entries. Note that any later run of ``coverage.py`` into the same folder
writes a new record.

The current list comes from a full run on 2026-12-23 of all 265 tests of version 1.5 (commit
6703b21) that start a simulator. Every one passed in Verilator except ``out_random_seed1``, a
known failure of that build then, whose testbench fault has since been mended, and which the
list runs in every coverage run. That run covered 1,819 of 1,823 lines, 2,149 of 2,152
branches and 134 of 134 cover points. The list keeps 165 tests, 15 of the 115 top-level cases
among them, which took 2,832 s of the 16,876 s of test CPU time of the full run. The full run
took 7,240 s of wall time and 18,660 s of CPU on three cores of a shared machine (``JOBS=3``),
builds included.

A test that the list does not name was not in the full run, so ``make coverage`` runs it. A new
test is therefore measured from its first CI run, and a renamed or removed test fails the target
until the list is made again. A skipped test is still judged by ``make test`` and, as a
top-level case, by ``make test-four-state``.

The list must be made again after each feature that adds tests, and also after changes of the
RTL or of the top-level cases that can move coverage. The equality holds for the tree of the
full run. On a later tree a skipped case can reach a point that the chosen tests miss, so the
figures of ``make coverage`` are then a lower bound of what the whole suite reaches. The targets
and the cover points are checked on the figures of the tests that ran, so a stale list never
lets CI pass on a point that only a skipped case reaches. The hit counts in the report are those
of the chosen tests.

What is counted
~~~~~~~~~~~~~~~

Only files under ``rtl/`` count, never testbench code. A point counts once per source location.
It is covered when any test reached it in any instance, whatever the parameters of that
instance.

- A line is a statement block as Verilator instruments it, which is the statements of one
  process or of one arm of a decision, and every case item. It is not a line of text.
  Declarations, instances and continuous assignments without ``?:`` carry no point, so
  ``lrp_top``, ``lrp_out_path`` and the packages show none.
- A branch is one arm of a decision. Both arms of every ``if`` count, with the ``else`` that
  Verilator adds where the source has none, as do both arms of every ``?:`` and every case item.
  Verilator files case items under line coverage, so we count each of them as a line and again
  as a branch. A case without ``default`` has no point for the value that matches no item.
- Conditions inside an expression (the terms of ``&&`` and ``||``) are not measured, and toggle
  coverage is off.

Differences from the simulator runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- For the same seed, ``$urandom`` in Verilator returns other values than in the simulator.
  Stimulus from the Python generators and from seeded plusargs is the same in both.
- A case with ``+x_init=1`` starts from zeros. Verilator can only randomize every variable,
  those of the testbench included, and the top-level testbench does not run that way.
- A failing test stops before Verilator writes its data, so its stimulus is missing from the
  figures.
- The builds use ``-fno-case`` and ``--output-split-cfuncs 1000``. With the default conversion of
  case statements into decision trees, one generated function of the top-level testbench took
  gcc 15 minutes at ``-Os``. The pile-up correction testbench wrote identical coverage data with
  and without these options.
- Processes woken by the same clock edge may run in another order. A testbench variable that
  one process writes at a falling edge and another polls at that edge was seen at that edge in
  Verilator and one edge later in the simulator.

A test that aims at one cycle must therefore take its timing neither from ``$urandom`` nor from
a variable that another process writes at the same edge. ``out_load_race`` did both, and only
its simulator run met a second load's first beat at a pass start (7 new, 7 old and 0 cancelled
in Verilator). Its frame hook released the dump at a falling edge at which the dump driver
polled the release, so Verilator sent every first dump word one cycle earlier, and the driver's
random gaps could delay it further. The case now waits for an idle packer and sends a race
frame's first word without a gap once the cycle count reaches its start cycle. The frames with a
second load are placed from the first load's observed result. In ``make test`` and in a
Verilator build made as ``make coverage`` makes it, the case gives 7 new and 7 old tables, one
table cancelled by a first beat in the start cycle and two load results in that cycle. It fails
without a cancel and a load result in the start cycle.

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage_exclusions.txt``, one line each, giving the file, the kind
of point, text found on exactly one line of the file and the reason. Because the line is found by
its text, edits elsewhere in the file do not move an exclusion. Seven points are excluded:

- six ``default`` arms of state machines, which no state reached from reset enters or whose
  case lists every encoding,
- the failing arm of the simulation-only order check in ``lrp_peak_list``.

The ``AGE_HIGHER`` increment in ``lrp_out_agu`` was excluded too, as a point that the interface
specification rules out (Address generation efficiency). ``dma_bind_formal_sim``, which runs the
address generator in a harness of its own, reaches it, so the exclusion was removed and the wait
it shows is listed in the README's known issues.

Results
~~~~~~~

The figures below come from the run that the coverage list was made from, the first step of
``make coverage-select`` on the version 1.3 tree (the commit in the list's header) with every
one of its 168 tests. The three unit tests of ``lrp_adapt`` failed in that run on a testbench
fault (its scanf left elements of a packed array unwritten in Verilator) and were run again into
the same folder once it was fixed. ``out_reset_order`` came later and is always run. Every other
test passed apart from ``top_adapt_range_fine_fewest``, then a known failure, whose data is
included, and every one of the 86 cover points was hit. That run wrote no ``run.txt``, and the
selection script of the time dated and named the run by its own time and HEAD, so those header
lines of the list were corrected after it ran.

.. list-table:: Coverage of the RTL
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - All RTL files
     - 1,592 of 1,594 (99.9%)
     - 1,904 of 1,906 (99.9%)
   * - ``lrp_peak_threshold``
     - 22 of 24 (91.7%)
     - 51 of 51
   * - ``lrp_ingress``
     - 30 of 30
     - 41 of 42 (97.6%)
   * - ``lrp_bgest_prewin``
     - 26 of 26
     - 44 of 45 (97.8%)
   * - Every other file
     - 100%
     - 100%

The rate unit of the fine-window correction never waits for the count read port in the suite,
because no test starts its read in the one cycle in which the ambient job holds the port. That
arm (``lrp_bgest_prewin``, ``else`` of ``if (port_free_i)``) is the one uncovered point that is
not a saturation arm.

The other three uncovered points are saturation arms.

- The out-of-window counter of ``lrp_ingress`` saturates only after 2^24 events of one channel
  in one frame, more than four million cycles of events, and no test is that long.
- ``lrp_peak_threshold`` clamps the shifted background to the range of a filtered value, above
  and below. Both arms need an ambient level far above any count a bin can hold, which no test
  produces.

Cover points
~~~~~~~~~~~~

The cover points are covergroups of the top-level testbench (``tb_lrp_coverage``), sampled only
from what the ports and the register reads show. Verilator records every covergroup bin with
user coverage on, and the report lists each bin with its hit count. The monitor keeps its own
copy of the shadow registers from the APB writes. It learns the configuration behind an ID from
the ``COMMIT_STATUS`` read that follows a commit, so a frame whose ID was never read back is
left out of the bins that need its profile.

.. list-table:: Top-level cover points
   :header-rows: 1
   :widths: 24 76

   * - Bins
     - Hit when
   * - ``coarse``, ``zoom``, ``interleave_a``, ``interleave_b``
     - a trailer arrives for a frame of that mode, and in INTERLEAVE of that profile (trailer
       bit 52)
   * - one bin per reason code, 0 to 15
     - ``COMMIT_STATUS`` is read after a commit and shows that reason
   * - ``fine_pileup_commit``
     - ``COMMIT_STATUS`` read after a commit shows it accepted, with FINE_PILEUP set in a profile it runs
   * - ``fine_pileup_zoom_frame``
     - a trailer arrives for a zoom frame whose profile has FINE_PILEUP set
   * - ``fine_change_at_boundary``
     - a commit that changes FINE_PILEUP or FINE_DEAD_TIME from the previous commit write completes one
       cycle before, in, or one cycle after a ``frame_sync_o`` pulse
   * - ``cycle_before_boundary``, ``boundary_cycle``, ``cycle_after_boundary``
     - a commit completes one cycle before, in, or one cycle after a ``frame_sync_o`` pulse
   * - ``held_frame``
     - ``STATUS.HELD`` or a nonzero ``HELD_CYCLES`` is read
   * - ``saturated_bin``
     - a trailer carries the saturation flag
   * - ``suppressed_slot``
     - ``LF_SHOTS.SUPPRESSED`` is read nonzero, or a frame fires fewer triggers than its shots
   * - ``refused_last_slot``
     - a frame fires some of its shots but none at its last slot time
   * - ``zero_shot_frame``
     - a frame ends with no trigger
   * - ``zoom_fallback``, ``zoom_reacquired``
     - a channel that had a windowed echo in a zoom frame has an echo without the windowed flag
       in a later zoom frame, and after that a windowed one again
   * - ``slverr_mid_dump``, ``decerr_mid_dump``
     - that response arrives for a histogram burst other than the first of its dump
   * - ``hist_swap_at_pass_start``, ``points_swap_at_pass_start``
     - the first burst of a pass follows an accepted load, and the stream has run a pass on its
       previous table
   * - dimension 0 to 3 crossed with offset, stride and size, and add or subtract
     - a modifier of that kind is in a table that has just become active (as above)
   * - ``stray_marker``, ``missed_marker``
     - ``STRAY_MARKERS`` or ``LF_MISSED`` is read nonzero (a missed marker also by the trailer's
       ingress flag)
   * - ``reset_under_traffic``
     - ``rst_ni`` falls while a started frame has not yet sent its trailer
   * - ``stream_stall``, ``stream_long_stall``
     - the point stream is held by ``m_axis_tready_i`` for one cycle, or for 32 cycles in a row
   * - ``adapt_unselected_event``
     - an event arrives on a TDC lane, before the next trigger, for a channel whose SPAD gate stayed
       low since the last trigger while the gate of another channel opened
   * - ``adapt_apply``
     - an ``ADAPT_STATE`` word reads differently from the previous read of the same word, with no
       COMMIT write between the two reads
   * - ``adapt_rise_to_max``
     - in such a change, a channel's shift rises to the SHIFT_MAX of the last configuration that
       ``COMMIT_STATUS`` showed accepted

The refused last slot needs the slot times. The monitor computes them from the dither LFSR of
the interface specification (Slots and dither), advanced once per slot of every frame since
reset, with each frame's profile and its observed boundary. When a frame's profile is unknown the
schedule stops until the next reset, and a full frame whose last trigger misses the computed
last slot is printed and stops it too. A burst belongs to the histogram stream when its address
lies on the histogram base's side of the point base, which holds for the cases that enable both
streams.

The modifier and swap bins are reached by loads made while no frame is in flight.
``top_dma_load_running`` also loads between a frame's boundary and its pass start, and
``top_dma_points_mod_target`` makes point-stream loads that are refused while frames run.

Start markers
~~~~~~~~~~~~~

The TDC model of the top-level testbench drops or moves a shot's own start marker when the
case says so, with a ``D`` line (dropped) or a ``P n`` line (marker at trigger plus n cycles)
after the shot's events in ``shots.txt``. An ``M`` line adds a marker of its own, which is how a
stray marker between shots is made. ``top_start_markers`` drops two markers, moves one late
inside the SPAD window, one after the shot's close and one early, and adds a marker between two
shots. The checker replays the same markers through the model's attribution and compares
``LF_MISSED``, ``STRAY_MARKERS``, ``UNATTRIBUTED``, the trailer flag and the interrupt with it.

SPAD gates in the TDC model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A SPAD detects nothing while its gate is low, so the TDC model withholds every event of an S
block of ``shots.txt`` whose channel's gate stayed closed for its shot. The rule is:

- The model ORs ``spad_gate_o`` over every cycle from the shot's trigger cycle T up to the cycle
  before the event's lane cycle (the shot's gates).
- An event of channel c is withheld when bit c of the shot's gates is clear. This holds in every
  frame and whatever closed the gate: a channel disabled in the mask, a slot that the channel's
  shift does not select, or a shot before the channel's first selected slot of the frame fires.
  The withheld event's lane stays empty, and the other events keep their cycles. The model writes
  one line ``<epoch> <frame> <ordinal> <channel> <time>`` per withheld event to
  ``obs/tdc_withheld.txt``, which is written in every run and is empty when nothing is withheld.
- Events of ``X`` and ``G`` lines are never withheld. They are the only way for a case to present
  an event on a gated channel, and the block must gate it.

S-block events start in cycle T + 1 + ``marker_delay`` and a gate opens in T + ``spad_on``, so the
rule sees every gate that opens for the shot as long as ``spad_on`` is at most ``marker_delay`` + 1.
Every case uses ``spad_on`` = 2 and ``marker_delay`` = 2. Two checks of the testbench fail the run
when the rule goes wrong:

- A gate opens for a channel after an event of that channel was withheld in the same shot. A case
  outside the bound above therefore cannot pass with wrong withholding.
- An S-block event reaches the TDC pins while its channel's gate stayed closed for its shot. For
  this check the model takes the shot's gates a second time from the pins, apart from the rule.

The checker holds the same rule from its side. It takes the gates of every shot from the model
(the frame's mask and shifts and the shot's slot), which it also compares with ``spad_gate_o`` in
every cycle, and fails every frame in which an S-block event that ``obs/tdc_withheld.txt`` does
not list falls on a closed gate. On a copy of a passing run of
``top_adapt_unselected`` with that file emptied, as a deliberate test bug, the checker failed 9
frames.

Five cases present events on gated channels on purpose, so that the block's own gate is tested:

- ``top_adapt_unselected`` puts ``X`` lines on slots that their channels do not select, in the
  marker's cycle, at the shot's close and after it.
- ``top_spatial_grid`` disables channel 27 in every frame.
- ``top_commit_storm``, ``top_spatial_storm`` and ``top_adapt_storm`` commit random masks under
  traffic. Between them the accepted commits disable every channel except channel 0, and which
  frame runs which mask is not known when the case is generated.

In the last four the generator gives every shot that carries an event of a disabled channel as
``X`` lines (``CaseBuilder.deliberate``), at the cycles and lanes that its S block would have
used. In practice that is every shot of these cases. We generated each case before and after the
change and compared the schedule of every shot. The events, cycles and lanes are the same, and so
are ``apb.txt``, ``case.json`` and ``plusargs.txt``. ``top_commit_storm``, ``top_spatial_grid`` and
``top_spatial_storm`` also gave the same records, register reads and gates as before. In
``top_adapt_storm`` the ``X`` lines also carry the events of unselected slots that the earlier
rule withheld, so the block now gates them, and 4 of its 10 ``LF_GATED`` reads are higher.

Before this rule the model withheld an event only when the channel's gate had opened for an
earlier shot of the same frame. The events of disabled channels and those before a channel's
first selected slot therefore reached the block. The table gives the withheld events of each
case with both rules, from ``obs/tdc_withheld.txt`` of ``make test-unit``.

.. list-table:: Withheld events per case
   :header-rows: 1

   * - case
     - earlier rule
     - this rule
   * - ``top_adapt_auto_steady``
     - 1,972,116
     - 1,972,116
   * - ``top_adapt_commit_boundary``
     - 126,907
     - 126,907
   * - ``top_adapt_fewest_shots``
     - 414,359
     - 414,359
   * - ``top_adapt_interleave``
     - 348,765
     - 348,765
   * - ``top_adapt_latency``
     - 52,634
     - 52,634
   * - ``top_adapt_long_frame``
     - 5,831
     - 5,831
   * - ``top_adapt_range_fine``
     - 1,512,210
     - 1,512,210
   * - ``top_adapt_range_fine_fewest``
     - 1,030,823
     - 1,030,823
   * - ``top_adapt_range_pileup``
     - 261,276
     - 261,276
   * - ``top_adapt_range_plain``
     - 257,324
     - 257,324
   * - ``top_adapt_reset_mid_traffic``
     - 1,110,440
     - 1,110,440
   * - ``top_adapt_reasons``
     - 21,255
     - 21,255
   * - ``top_adapt_safety_dither``, at a dither of 100 cycles
     - 124,230
     - 125,199
   * - ``top_adapt_unselected``
     - 65,474
     - 65,474
   * - ``top_adapt_zoom_fallback``
     - 132,719
     - 132,719
   * - ``top_adapt_storm``
     - 30,092
     - 0
   * - ``top_commit_storm``, ``top_spatial_grid``, ``top_spatial_storm``
     - 0
     - 0

In ``top_adapt_safety_dither``, at the dither of 100 cycles and the window of 333,333 cycles that it
then ran with, the limiter let frame 10 fire only slots 119 and 121 to 124, so the gates of the
channels whose shifts select none of them never open in that frame. The earlier rule let their 969
events through, and the frame's ``LF_GATED`` read fell from 969 to 0. The earlier rule let 40,050
events of disabled channels through in ``top_commit_storm``, 4,588 in ``top_spatial_grid``, 42,914
in ``top_spatial_storm`` and 134,258 in ``top_adapt_storm``. With this rule they are ``X`` lines.
The other 60 top-level cases withheld nothing with this rule, so they withheld nothing with the
earlier one either.

Every case in the table passed with this rule, and so did ``top_coarse_basic``,
``top_safety_dither``, ``top_gate_edges``, ``top_zoom_auto``, ``top_start_markers`` and
``top_reset_mid_traffic``. Four-state runs (``TOP_FOUR_STATE=1``) of ``top_adapt_unselected``,
``top_adapt_safety_dither``, ``top_commit_storm``, ``top_spatial_grid`` and
``top_reset_mid_traffic`` passed with the same counts.

To show that the checks can fail, we applied the deliberate test bugs below to copies of the
testbench and of one case script in a scratch folder under ``build/``.

.. list-table:: Deliberate test bugs of the TDC model
   :header-rows: 1

   * - copy
     - case
     - result
   * - the model withholds nothing
     - ``top_adapt_unselected``
     - FAIL, 65,474 S-block events on the pins with their gates closed, the first in shot 3 of
       frame 0, the first shot whose scene events fall on unselected channels
   * - the earlier rule, on the frame's gates
     - ``top_adapt_safety_dither``
     - FAIL, 969 S-block events on the pins with their gates closed, all of frame 10
   * - the case script with ``spad_on`` raised to 5
     - ``top_adapt_unselected``
     - FAIL, 538 gates open after events of their shot were withheld, from the first shot of
       frame 0 on
   * - none
     - both cases
     - PASS

Because the gated channels change from slot to slot, the laser monitor compares only the on
and off cycles of each shot's gate with the first gated shot of its frame. The checker judges the
mask of every shot bit by bit.

What leaves CI
~~~~~~~~~~~~~~

- The four-state run of every top-level case leaves CI and runs before each release as ``make
  test-four-state-full``. CI runs the cases of ``dv/four_state_tests.txt`` from the unknown
  state: both reset paths in mid-traffic (``top_reset_mid_traffic``,
  ``top_adapt_reset_mid_traffic``), the init sweep and the first reads of every counter after
  reset (``top_update_cycles``), the limiter's refusal window after release
  (``top_safety_dither``, ``top_safety_window``), the four gate-level cases (``top_coarse_basic``,
  ``top_dma_slverr``, ``top_packed_zeros``, ``top_ecc_inject``), and the first frames of each
  feature (``top_zoom_auto``,
  ``top_fine_short_frame``, ``top_spatial_short_frame``, ``top_adapt_unselected``,
  ``top_packed_zeros``), and the init sweep's zero code words with flips planted in the release
  cycle (``top_ecc_free_sweep``). A four-state
  run differs from the run of ``make test`` only up to the end of the first reset, after which
  the port monitor requires every output known. The other cases add traffic after the first
  frames but no other way out of reset, so their four-state runs now come only with a release.
  The list names each case with its reason, and a name that the manifest lacks fails the step.
  The last ``make test-four-state-full``, on commit 074a520, passed all 120 top-level cases in
  2,372 s with three jobs on a shared machine and 7,945 s of CPU.
- Nothing else leaves CI. Every test of the manifest still runs in ``make test``, no case was
  shortened, and the coverage list, the mutants and the proofs are as before.

Run time
~~~~~~~~

We timed the run of every test that the list was made from (see Results) and ``make coverage``
with the list, both on the tree of the list's commit. Both ran with four jobs
(``JOBS=4``) from an empty build folder, one after the other, while other work shared the
8 cores.

.. list-table:: Coverage with every test and with the coverage list
   :header-rows: 1

   * - Run
     - Tests
     - Top-level cases
     - Wall time
     - CPU time
     - Load average
   * - every test
     - 146
     - 63
     - 2,771 s
     - 6,295 s
     - 0.3 at the start, rising to 28
   * - ``make coverage`` with the list
     - 96
     - 13
     - 1,822 s
     - 2,781 s
     - 21 to 40

The second run met about twice the load, so its wall time is the weaker comparison. Its last
builds (the register and out unit testbenches, 1,473 s and 1,153 s against 593 s and 571 s in the
first run) ended after 25 minutes, and the run ended on their tests. The CPU time, which depends
much less on the load, fell by 56%. Within the first run, and so at one load, the selected tests
took 24% of the summed Verilator time of the tests (2,158 of 8,950 s). The builds are the same in
both runs. Both runs passed every test and gave the same report: the same figures per file, the
same four uncovered points and all 79 cover points hit.

The figures below were measured before the test selection, when ``make coverage`` ran every
test.

.. list-table:: Wall time of ``make coverage`` from a clean build folder
   :header-rows: 1

   * - Cores
     - Builds
     - Tests
     - Total
   * - 8
     - 271 s
     - 181 s
     - 452 s
   * - 2
     - 688 s
     - 404 s
     - 1,093 s

Both runs shared the machine with other jobs (a load average of about 10 on 8 cores), so the
figures are upper bounds. The 2-core run was pinned to two cores. The 8-core run used about
1,800 CPU seconds. Verilator rebuilds a testbench only when its sources change, and with every
build up to date a run on 8 cores takes 90 to 130 s.

The table was measured with the 70-test manifest. The 97-test manifest, with its 35 top-level
cases, we ran only with two jobs (``make coverage JOBS=2``) on a shared machine. From a build
folder in which every testbench had to be rebuilt, the run took 1,565 s: 818 s of builds, made
one after another, and 745 s of tests, which took 1,476 s of simulation in all. The longest
build is the out unit testbench (375 s). On 8 cores we therefore expect about 250 s of tests and
about 650 s in all from a clean folder. This is an estimate, not a measurement.

The builds dominate on 2 cores. The longest is the register unit testbench (140 s on two cores),
because its stimulus is one long procedure that gcc compiles as a single function. On the
register and top-level testbenches, compiling at ``-O1`` instead of the default ``-Os`` saved
about 12% of the build time and made the ``coarse_basic`` simulation about 16% slower, so we
kept the default.

Four-state run
--------------

``make test`` already runs the top-level cases in the simulator's four-state mode, except that a
case with ``+x_init=1`` starts ``lrp_top`` from a random two-state value. ``make
test-four-state`` runs every top-level case of the manifest again with ``TOP_FOUR_STATE=1``.
Each case then starts unreset from the unknown state, as the ``+x_init=1`` cases do, with its
first reset two cycles late, and the whole testbench and design stay four-state. The same
checker judges the runs, and the results go to ``build/four-state``.

From the end of the first reset (the second clock edge after ``rst_ni`` rises) the port monitor
asserts that every output is known. The payload of the point stream, of the write address and
of the write data is checked only while its valid is high, because the interface specification
constrains payload only under valid (Top-level ports) and the RTL leaves those registers
unreset. A version of the check that also covered idle payload failed on each case it was run
on, from the first cycle after reset, with ``m_axis_tdata_o``, ``m_axis_tlast_o`` and the write
data, strobes and ``wlast`` unknown. This also shows that the assertion fires.

With two jobs (``make test-four-state JOBS=2``) on a shared machine, the 35 cases took 384 s
of wall time. 34 passed, and ``top_dma_load_running`` failed as its known issue says.

Register and interrupt timing
-----------------------------

The checker judges every register read at the first reads that the interface specification
gives (Interrupts, Update cycles), from the read's setup cycle, and ``irq_o`` in every cycle in
which a status bit, a clear or an enable can change it. It keeps no latency of its own. Where the
specification gives a range (SATURATION, the move to PROCESSING, a load that waits for a running
pass), a read in the range is judged only on the bits that do not depend on it.

Most cases read only some cycles after an event, which shows a late update but not an early one.
``top_update_cycles`` therefore aligns reads on frame boundaries and on a frame's close with
``WAITSYNC``, enables every interrupt and clears them every 253 cycles while marker faults,
refused slots, commits and a refused load occur, so that each event raises ``irq_o`` on its own.
``top_dma_error_irq`` does the same for a write error with the DMA error interrupt.

To see which rules the cases can fail on, we moved each first read of the checker by one cycle,
earlier and later in turn, and ran the checker again on the stored observations of the cases
below. A rule counts as reached when the moved checker failed.

.. list-table:: First reads reached by the cases
   :header-rows: 1
   :widths: 40 60

   * - rule
     - cases that fail with the rule one cycle earlier and one cycle later
   * - trailer A + 2 (FRAMES_DONE, LF set, FRAME_DONE)
     - ``top_update_cycles``
   * - boundary B + 1 (FRAMES_STARTED, ACTIVE_ID)
     - ``top_update_cycles``
   * - APB write W + 1 (COMMIT_STATUS, commit interrupts)
     - ``top_update_cycles``
   * - held cycle h + 1 and the held boundary at A + 2
     - ``top_held_frames``
   * - stray marker and unattributed event t + 3
     - ``top_start_markers``, ``top_update_cycles``
   * - missed marker C + 6, refused slot T + 2, load result W + 7
     - ``top_update_cycles``
   * - write response E + 2
     - ``top_dma_error_irq``
   * - DRAINING from C_f + 10
     - ``top_update_cycles``

No case reaches the SATURATION and QUEUE_DROP first reads with the interrupt enabled, the end
of the range of the move to PROCESSING, a ``DMA_LOAD`` write while a load moves, a load that
waits for a running pass, or a COUNTER_CLEAR that meets an event. The checker judges them where
reads happen to fall.

Scope of the zoom window refusal
--------------------------------

Code 9 (ZOOM_WINDOW) applies only to a profile that runs zoom binning, and MODE decides which
one does: profile A in ZOOM, neither profile in COARSE or MODE 3, and each profile by its own
ZOOM bit in INTERLEAVE (interface specification, Modes and profiles). Its tests therefore set
MANUAL and a late manual window in profiles that do not run zoom as well as in those that do.

- The register unit's ``zoom_window`` test crosses MODE 0 to 3 with the ZOOM and MANUAL bits of
  both profiles in 64 commits in every seed. The expected code and profile are written in the test
  from the specification's rule. After each accepted commit it checks the binning and the
  windows of the next frame of each profile. Then a window that ends exactly at ``range_end``
  and an invalid window past it must both be accepted. Both profiles have the same limit in the
  cross, so the test cannot tell one profile's limit from the other's.
- ``top_commit_zoom_scope`` makes six such commits through APB while frames run, and the
  checker compares each ``COMMIT_STATUS`` read and every frame's records with the model. Profile
  B has a longer range than profile A in one accepted INTERLEAVE commit, so the window is late
  for A only, and A runs coarse while B runs zoom on the manual windows.
- The model's self-test ``test_validation_scope`` crosses MODE 0 to 3, both ZOOM and MANUAL bits
  and a window late for neither, either or both profiles, each with its own zoom shift, against
  codes written from the specification.
- Mutant row 108 takes profile A as running zoom binning in every INTERLEAVE commit and whenever
  its ZOOM bit is set. The register unit's tests kill it (see Mutants).

We applied twelve one-line faults of this rule in ``lrp_regs_validate`` to copies of the RTL
and ran the register unit's seeds and ``top_commit_zoom_scope`` on each. Eleven are caught by
the register unit's tests, and nine of those also by the top-level case. The window at the limit
and the invalid window are reached only by the unit test. The twelfth drops the INTERLEAVE term
from profile B's rule. No output can show it, because profile B is checked only in INTERLEAVE,
where the term holds. Two induction proofs of that were tried, and both ran out of time, so it
rests on this reasoning. No test crosses the channel masks with the window table. The rule counts
every valid window, whatever the masks.

Limits of the limiter, the ambient span and the point stream
------------------------------------------------------------

These cases run each rule at its stated limit. Each is judged by the checker against the model,
and where the limit shows only in the timing of two port events, a case file run as a script after
the checker requires that timing as well.

.. list-table:: Top-level cases at stated limits
   :header-rows: 1
   :widths: 28 72

   * - case
     - what it reaches
   * - ``top_safety_window``
     - a cap of 1 written while the limiter still refuses after release, then one frame of 2,010
       slots 333 cycles apart, enabled at once. The first slot at or after R + 333,500 fires, the
       slot 1,001 slots later (333,333 cycles, 999,999 ns at 3.0 ns) must be refused, and the next
       one fires. The safety monitor of the testbench holds the specified window of 333,500 cycles
       rather than the constant of ``lrp_pkg``, and the case file requires exactly these two
       triggers. The case runs about 687,000 cycles, 13 to 17 s in ``make test-unit``.
   * - ``top_safety_ring_edges``
     - the cap at its reset value of 1,024, slots 200 cycles apart with a dither of 76, so the ring
       fills. One slot is refused exactly 333,499 cycles after the fire that binds it and one fires
       exactly 333,500 cycles after. The generator checks that a window one cycle shorter or longer
       would fire other slots. A second frame starts about 2^20 cycles after the last fire and must
       fire all 150 of its slots, against a ring that keeps fire times modulo 2^20. The case file
       requires both edges and the 150 fires. About 75 s of simulator CPU.
   * - ``top_ambient_wide_gate``
     - coarse frames with the gate [0, 16,385) and zoom frames with FINE_PILEUP and the gate
       [0, 20,000) in turn under INTERLEAVE, both at BIN_SHIFT 5 and RANGE_END 20,000, so every
       windowed channel has an out-of-window span of 17,952 ticks. Every eighth channel has no
       window and falls back to coarse binning, and every channel has returns.
   * - ``top_ambient_wide_gate_long``
     - one zoom frame of 34,000 shots with FINE_PILEUP, the gate [0, 32,767) and one window per
       channel, so the out-of-window span is 32,255 ticks and S x U is 1,096,670,000, past 2^30.
       Eight channels carry returns and ambient counts. The frame runs about 11.2 million cycles,
       178 to 201 s in ``make test-unit``.
   * - ``top_trailers_back_to_back``
     - frames of 20 slots of 900 cycles with no events. The stream sink holds ``tready`` low (the
       script's ``READY`` op) until the trailers of frames 0 and 1 both wait and the third boundary
       is held, then takes every beat. The checker judges ``FRAMES_DONE``, the LF set, ``STATUS``
       with the buffer states and HELD, and the held boundary at A + 2, and the case file requires
       the two trailers in consecutive cycles and the third boundary two cycles after the first.
       On a copy of the case whose sink takes 30% of the beats after the hold, as a deliberate test
       bug, the checker passed and the case file failed with the trailers 6 cycles apart.
   * - ``top_trailers_back_to_back_dump``
     - the case above with every frame a packed dump, over a slow write channel (address ready
       50%, data ready 30%, responses up to 40 cycles late). Frame 1 has one count in every bin of
       8 channels, so no point passes the threshold. Once
       both frames are done, the last-dump registers must give frame 1.

Returns in the pre-window share
-------------------------------

The fine-window range cases at 0.1, 1 and 4 counts per fine bin place their returns well inside
the windows at 400 shots, where the pre-window share ``R_w[i]`` is zero. Two further cases put a
return in the first ``tau_f`` fine bins of each window at low shot counts, where the share's
fraction moves ``ln(D'/E)`` most. Their float estimator spreads ``P_w`` evenly over the span
without rounding.

- ``top_range_fine_share_k5`` and ``top_range_fine_share_k1`` run ZOOM frames with MANUAL
  windows, ZOOM_SHIFT 0 and FINE_PILEUP under INTERLEAVE, parabolic in profile A and centroid in
  B, with the 5-tap kernel (1, 2, 3, 2, 1) and the 1-tap kernel respectively.
- Each case runs two commits of 19 frames. The pairs of FINE_DEAD_TIME and shots are (20, 25)
  and (60, 40), then (60, 32) and (36, 25) for the 5-tap case, and (44, 40) and (20, 32), then
  (28, 25) and (60, 36) for the 1-tap case. Shots are 700 cycles without dither, with SPAD_OFF
  600 and a gate of [0, 2000) ticks.
- Every window starts at 60 ticks or later, so ``s_w = tau_f``, and both windows of a channel lie
  in the gate.
- Each channel sees 0.5 to 2.5 ambient detections per shot over the gate, drawn per frame and
  channel, and a return of 0.2 to 0.6 detections per shot and 1 to 3 ticks wide in the first
  ``tau_f`` bins of each window. The SPAD stays dead for ``tau_f`` ticks after each detection.

.. list-table:: Targets measured by ``make test`` on the pre-window share cases on 2026-12-23
   :header-rows: 1
   :widths: 30 14 18 14 12 12

   * - case and mode
     - matched peaks
     - 99.9th percentile range error (bins)
     - peaks beyond 1/64 bin
     - detection agreement
     - limit
   * - ``top_range_fine_share_k5``, parabolic
     - 4,354
     - 0.009020
     - 0
     - 1.00000
     - 0.015625, 0.99
   * - ``top_range_fine_share_k5``, centroid
     - 3,904
     - 0.008615
     - 0
     - 0.99898
     - 0.015625, 0.99
   * - ``top_range_fine_share_k1``, parabolic
     - 4,940
     - 0.007976
     - 0
     - 0.99879
     - 0.015625, 0.99
   * - ``top_range_fine_share_k1``, centroid
     - 4,365
     - 0.008169
     - 0
     - 0.99863
     - 0.015625, 0.99

Each case took 50 to 60 s of CPU, most of it in the simulator. The model test
``test_share_keeps_its_fraction_at_low_shot_counts`` compares the corrected values of such
scenes with the float pass directly, and fails when the share is floored to whole counts.

``top_fine_share_wide_shift`` takes the share to zoom shifts 3 and 2, with ``tau_f`` of 127, 90,
33 and 127, so ``(tau_f - i) << zoom_shift`` reaches 1,016. Window 0 of a channel starts at 0, 1
or 7 ticks, or just below, at or just above ``tau_f << zoom_shift``, with returns in the first
``tau_f`` fine bins of each window and in its span, and the gate is [0, 32,767). One channel makes
``S x U - N x Delta`` negative and another small and positive. The checker judges every point
and register read against the model. A model copy that cuts the shifted reach to 9 bits, as a
deliberate test bug, fails on this case and passes on the other share cases. About 46 s of
simulator CPU.

Few-shot centroid peaks at s_c = 0
----------------------------------

``top_range_fine_few_shots`` judges the centroid's outer weights on channels with ``s_c = 0`` in
few-shot fine-window frames, where many peaks above a threshold K of 4.0 are flat filtered tops
of two lone counts. The parabolic method runs on the same shots as the control.

- ZOOM frames with MANUAL windows, ZOOM_SHIFT 0, FINE_PILEUP and ADAPT OFF run under INTERLEAVE.
  Profile A is parabolic and profile B centroid, with the same kernel, FINE_DEAD_TIME and shot
  count, and every centroid frame replays the shots of the parabolic frame before it.
- The case makes 20 commits, one for each kernel, (1, 2, 3, 2, 1) or (1), each shot count of 32,
  35, 38, 39 and 40, and each of two FINE_DEAD_TIME values drawn from 20 to 60. Each commit runs
  two frame pairs.
- Shots are 700 cycles without dither, with SPAD_OFF 600, TDC_BOUND 50, a gate of [0, 2,000) and
  RANGE_END 2,048. Every window starts at 60 ticks or later, so ``s_w = tau_f``.
- Each channel sees 0.5 to 2.5 ambient detections per shot over the gate and a return of 0.2 to
  0.6 photons per shot, 1 to 3 ticks wide, in the first ``tau_f`` ticks of each window, drawn per
  frame pair. The SPAD stays dead for ``tau_f`` ticks after each detection.
- The checker judges range, detection agreement and peak count for each kernel and method, four
  modes in all.

Under the earlier rule, which limited the outer weights of an ``s_c = 0`` channel to 16 times the
drop on the far side, the rise of such a flat top is a few LSBs, and how it rounds depends on the
shot count. We swept the model against the float estimator outside the simulator with the 5-tap
kernel at every shot count from 25 to 40 (about 6,000 centroid peaks each, ``tau_f`` of 24, 40
and 56). About 0.1% or more of the peaks lay beyond 1/64 bin at 32, 35, 38, 39 and 40 shots
(1.1% at 35), at most 0.05% at 31 and 36, and none at the other counts, 0.13% over all sixteen.
A case over the whole range would therefore miss by chance only, so this one takes the five
counts. The 1-tap kernel gave one such peak in about 77,000 and is kept as a second centroid
mode. With the weights shared by the drops the same sweep found none.

.. list-table:: Targets measured by ``make test-unit TESTS=top_range_fine_few_shots`` with the limited and the shared outer weights
   :header-rows: 1
   :widths: 20 12 16 10 16 10 16

   * - mode
     - matched peaks
     - p99.9 range error, limited (bins)
     - beyond 1/64 bin, limited
     - p99.9 range error, shared (bins)
     - beyond 1/64 bin, shared
     - detection agreement
   * - 5-tap, parabolic
     - 7,538
     - 0.007974
     - 0
     - 0.007974
     - 0
     - 0.99907
   * - 5-tap, centroid
     - 5,016
     - 0.017495 (MISS)
     - 22
     - 0.008789
     - 0
     - 0.99940
   * - 1-tap, parabolic
     - 7,676
     - 0.007929
     - 0
     - 0.007929
     - 0
     - 0.99896
   * - 1-tap, centroid
     - 5,118
     - 0.008059
     - 0
     - 0.008126
     - 0
     - 0.99922

The limit is 1/64 bin (0.015625) on the 99.9th percentile and 0.99 on the agreement. The peaks
and agreement were the same in both runs. With the limited weights the 5-tap centroid mode missed
the range target and the other three modes passed. With four other seed names in copies of the
case file, run by the same command, the simulator missed the same target in all four, at
0.016364 to 0.017592 bin. The model against the float estimator missed it in all 20 draws that we
tried outside the simulator. With the shared weights every mode passes.

The case takes about 76 to 80 s of CPU (60 s of wall time) in ``make test-unit`` with one job,
generator and checker included. In the Verilator build (``dv/scripts/coverage.py`` with
``--only``) it passed in 378 s, after a 99 s build of the testbench.

Adaptive shot counts
--------------------

The top-level cases of the feature are named ``top_adapt_*`` in the test manifest. Each builds its
script and traffic through the model's generator, and the checker judges every gate, point, trailer
and register read against the model, ``ADAPT_STATE`` and ``LF_SHIFT_SHOTS`` included. Every case
keeps ``spad_on`` at 2 for the TDC model's gate rule. Most cases load SHOTS entries above
SHIFT_MAX, so that the clamp ``min(SHOTS[c], SHIFT_MAX)`` is exercised in MANUAL frames and in the
seeding.

.. list-table:: Top-level cases of adaptive shot counts
   :header-rows: 1
   :widths: 28 72

   * - case
     - what it reaches
   * - ``top_adapt_range_plain``, ``top_adapt_range_pileup``
     - range and detection against the float estimator in 20 coarse frames of 64 shots under
       INTERLEAVE, parabolic and centroid in turn, MANUAL shifts 0 to 2 (SHIFT_MAX 2), without and
       with pile-up correction (dead time 16 bins). The ambient level is 0.1 counts per bin at shift 0.
   * - ``top_adapt_range_fine``
     - the same in 12 zoom frames of 128 shots with FINE_PILEUP, MANUAL shifts 0 to 3, at one
       count per fine bin at shift 0
   * - ``top_adapt_auto_steady``
     - AUTO at SHIFT_MAX 3 over 16 frames of 128 shots: two near channels that saturate at shift 0,
       steady returns of six strengths, weak channels seeded at 3, dark sky channels and four
       channels with no ambient and three stray counts per frame. A single-tap kernel makes echo 0's
       intensity the count of its bin, and the strengths keep every settled shift at least four
       standard deviations inside INT_LOW 40 and INT_HIGH 160. The channels whose seed is their
       settled shift, the stray channel seeded at 0 included, must read that shift in every frame,
       every channel must read its settled shift from frame 8 on, and ``adapt_judge.py`` fails a
       channel that rises and falls in turn.
   * - ``top_adapt_latency``
     - the latency target at the long-range setting of ``top_spatial_latency`` without SPATIAL,
       with every channel at shift 1 and four points per channel, first MANUAL with coarse
       binning, then AUTO with zoom windows, FINE_PILEUP and coarse fallback channels
   * - ``top_adapt_fewest_shots``
     - SHIFT_MAX 7 at 1,921 shots (16 selected slots at shift 7), refused at 1,920, one MANUAL frame
       and three AUTO frames, with every shift 0 to 7 in the table
   * - ``top_adapt_safety_dither``
     - AUTO with 125 shots (no multiple of 2, 4 or 8) at a cap of 400 and dither of 96 cycles.
       The case works out the limiter from the slot schedule: frames 3 and 11 to 13 lose selected
       slots, frames 4 to 9 fire nothing, and frame 10 fires only slots 121 to 124, so
       ``count[3]`` is 0 while ``count[0]`` is 4
   * - ``top_adapt_unselected``
     - ``X`` events on slots that their channel does not select and on selected ones, at the gate's
       first and last ticks and one tick past it, in the span before a zoom window and inside it, in
       the marker's cycle, in the shot's close cycle and one cycle after it, in coarse frames and in
       zoom frames with FINE_PILEUP
   * - ``top_adapt_long_frame``
     - frames that complete before the next boundary, with dither of 255 cycles and the point stream
       ready 30% of the time: AUTO zoom windows at 2 shots of 18,000 cycles with returns that move
       between two ranges from frame to frame, then AUTO shifts at 31 shots of 18,000 cycles with
       ``ADAPT_STATE`` read after each boundary and after each frame's trailer
   * - ``top_adapt_zoom_fallback``
     - AUTO shifts in zoom frames with AUTO windows and FINE_PILEUP, where 16 channels never get a
       window and 16 lose their returns and fall back to coarse binning
   * - ``top_adapt_interleave``
     - INTERLEAVE with profile A in AUTO and profile B in MANUAL, B's table read at its seed in
       every frame, then both in AUTO with SHIFT_MAX 2 and 1
   * - ``top_adapt_commit_boundary``
     - commits one cycle before, in and one cycle after a boundary that change ADAPT, SHIFT_MAX, the
       marks or the SHOTS table, with the point stream ready 40% of the time
   * - ``top_adapt_reasons``
     - reasons 13, 14 and 15 alone and behind lower codes, the edges accepted (1,921 shots at
       SHIFT_MAX 7, INT_HIGH equal to 4 INT_LOW, CONF_HIGH equal to K, INT_LOW 16,383 with INT_HIGH
       65,532), INT_LOW 16,384 with INT_HIGH 65,535 refused by the full-width compare, ADAPT 3,
       profile B in INTERLEAVE and outside it, and the reserved bits of the new words
   * - ``top_adapt_storm``
     - 1,000 random commits, one every 150 to 450 cycles under traffic, of ADAPT, SHIFT_MAX, the
       marks and every 20th time the SHOTS table, 15% of them refused
   * - ``top_adapt_reset_mid_traffic``
     - AUTO at SHIFT_MAX 3 over three reset epochs of 128-shot frames, each with its own SHOTS
       table. Two resets fall in the event burst of a shot, one while the frame before is in its
       readout and one after that frame's trailer (see Reset under AUTO)

Release 1.2 settings, with ADAPT OFF, are covered by every earlier top-level case, whose scripts
and traffic are unchanged.

.. list-table:: Targets measured by ``make test`` on the adaptive cases on 2026-12-23
   :header-rows: 1
   :widths: 30 22 16 16 16

   * - case and mode
     - matched peaks
     - 99.9th percentile range error (bins)
     - detection agreement
     - limit
   * - ``top_adapt_range_plain``, all frames
     - 5,376
     - 0.007785
     - 1.00000
     - 0.015625, 0.99
   * - ``top_adapt_range_pileup``, all frames
     - 5,376
     - 0.007827
     - 1.00000
     - 0.015625, 0.99
   * - ``top_adapt_range_fine``, all frames
     - 3,328
     - 0.008722
     - 1.00000
     - 0.015625, 0.99
   * - ``top_adapt_range_fine_fewest``, all frames
     - 3,320
     - 0.009577
     - 0.99820
     - 0.015625, 0.99

Each of the first two cases also meets the targets per interpolation method, with 2,816 parabolic
and 2,560 centroid peaks. ``top_adapt_latency`` measured 17,629 cycles from the last shot to the
last point against the limit of 20,000.

``top_adapt_range_fine`` runs 400 shots (50 selected at shift 3), as the other fine-window cases
do. ``top_adapt_range_fine_fewest`` runs the same case at 128 shots, so a channel at shift 3 takes
the 16 selected shots that validation accepts at least. Its hardest peaks are centroid echoes at
shift 3 on flat tops, where the float64 values of two neighbouring bins tie exactly and the
rounding of the fixed-point corrected values puts the right bin one LSB higher. Every centroid echo
shares its outer weights by the drops (interface specification, Interpolation), so both bins give
the same window and the result moves by a small amount only. The float estimator takes values
within a relative 1e-12 of each other as equal, so that an exact tie goes to the lower bin as Peak
search requires. Eight further seeds of the case were replayed on the model alone only while
channels at shift 0 still kept limits at 16 drops. They gave 0.0084 to 0.0103 bins, with a single
peak past 1/64 (0.021 bins) over all of them, and were not replayed on the current rule.

A Verilator run of three cases alone (``dv/scripts/coverage.py`` with ``--only
top_adapt_unselected top_adapt_auto_steady top_adapt_reasons``) hit ``adapt_unselected_event``
90 times, ``adapt_apply`` 21 times and ``adapt_rise_to_max`` 20 times, and the reason bins 12 to
15.

With two jobs on the shared machine (``make test-unit``), the adaptive cases took 32 to 182 s of
wall time each, ``top_adapt_range_fine`` the longest and ``top_adapt_latency`` the shortest.
``make test-four-state`` with ``TOP_TESTS`` set to ``top_adapt_unselected``,
``top_adapt_long_frame``, ``top_adapt_auto_steady`` and ``top_adapt_safety_dither`` passed as well.

Reset under AUTO
~~~~~~~~~~~~~~~~

The block has one reset domain, so ``top_adapt_reset_mid_traffic`` resets all of it while AUTO
runs. Two channels saturate at shift 0, 46 have steady returns of six strengths, 12 see dark sky
and 4 no light at all. Each epoch loads its own SHOTS table with entries 0 to 7, and profile B,
which never runs, has SHIFT_MAX 7, so its table shows the entries unclamped.

- The first epoch completes five frames. The first reset, 5 cycles low, falls 100 cycles into the
  event burst of slot 24 of frame 6. Frame 5 is then in its readout with 143 of its points sent,
  so part of its results are staged.
- The second and third epochs are enabled right after release. The limiter refuses frames 0 to 5
  whole and frame 6 in part, their results must be dropped, and the script expects the seeds in
  both tables after each of the first eight trailers.
- The second reset, 1 cycle low, falls 100 cycles into the burst of slot 48 of frame 10 of the
  second epoch, after frame 9's trailer, so all of frame 9's results are staged and none applied.
- The first commit after each reset takes ID 1 again, the ID under which the results before it
  were staged. Those results therefore pass the ID test of the apply, and only the reset keeps
  them out.

The first transfer after each release is a write of CAL_ADDR. After the first reset it is set up
in the last cycle of the internal reset and must see one wait state, and after the second it is
set up in the first cycle after release, behind one idle cycle, and must see none. The 64 SHOTS
entries that follow go through CAL_DATA alone, so a lost write
would put them in the OFFSETS table. The reads after it must return reset values: CAL_ADDR as
written, SHOTS entry 0, both AUTO tables, LF_NUMBER, LF_SHIFT_SHOTS, ID, CTRL, FRAMES_STARTED,
COMMIT_STATUS, the ADAPT and MARKS words of profile A and the ADAPT word of RUN_PROFILE. Two events
in the last cycle of the internal reset must be ignored, and one in the first cycle after release
must read as one unattributed event.

The checker judges every point, every bit of ``spad_gate_o`` in every cycle and every register
read against the model, in which a reset clears the AUTO tables, their staged results and the ID
of the last seeding. The case file, run as a script from the manifest, is the case's judge. It
replays the model and fails the run when a reset misses its planned frame and slot, when frame 5
is not part way through its points or frame 9 has not sent its trailer, when no entry moves in an
epoch, or when the results staged before a reset would change no entry if they were applied at
the first boundary on their buffer after it. They would change 3 entries at the first reset and
7 at the second.

The interface specification (Clock and reset) releases the internal reset two cycles after
``rst_ni`` rises and ignores TDC inputs until then. The checker's replay used to pass the lane
inputs of those two cycles to its ingress model, which counted them as unattributed events and
stray markers. It now drops every lane input before the release. A scratch
case with events 1, 2, 3 and 6 cycles after the rise showed the block counting three of them,
and the checker expecting four before the change.

One corner stays open. The TDC model stops its lanes while ``rst_ni`` is low, so no event reaches
the block in those cycles.

To show that the case can fail, we applied the deliberate test bugs below to copies of the model
in a scratch folder under ``build/`` and ran the checker of each copy on the observations of a
passing run.

.. list-table:: Deliberate test bugs of the reset case, in copies of the model
   :header-rows: 1
   :widths: 40 60

   * - change in the copy
     - checker result
   * - none
     - PASS, 1,403,890 checks
   * - the results of the last frame on buffer 1 before a reset are kept and applied at the first
       boundary on buffer 1 after it
     - FAIL: 174 ADAPT_STATE reads, 14 reads of the LF set, the points of 10 frames, and
       ``spad_gate_o`` in 184 cycles of the second epoch and 380 of the third
   * - the tables return to 0 at a reset but the ID of the last seeding is kept, so the first
       boundary after it applies instead of seeding
     - FAIL: 312 ADAPT_STATE reads, the points of 11 frames, and ``spad_gate_o`` in 476 cycles of
       the second epoch and 770 of the third

``make test-unit`` passed the case in 194 s of wall time, with two jobs shared with
``top_reset_mid_traffic`` and ``top_adapt_auto_steady``, which passed again with the changed
register model. ``make test-four-state`` with ``TOP_TESTS`` set to the case passed in 115 s.

Packed histogram dumps
----------------------

The top-level cases of packed dumps are named ``top_packed_*`` in the test manifest. Each builds
its script and traffic through the model's generator like every other case, so the checker judges
every point, trailer, gate and register read against the model as before. The cases add their
own expected values, taken from the interface specification and not from the model, to the reads
of ``ID``, ``DESC_COUNT``, ``DMA_STATUS``, ``IRQ_STATUS``, the last-dump set and ``LF_SHIFTS``
wherever the case alone can know them. A field that depends on the model's processing (a length
of a frame with AUTO results or zoom windows, the shifts of a frame that ran AUTO results) is read
with a zero mask and left to the checker.

Testbench
~~~~~~~~~

The checker decodes each packed frame from ``obs/axi.txt``, the log of every address, data and
response handshake, because the final image (``obs/mem.txt``) holds only the last write of each
byte and a frame that a later frame overwrites in a rotation can be judged only from the log.

With ``+hist_full_strobes=1`` the memory fails every beat of a burst that starts inside
``hist_addr_lo`` to ``hist_addr_hi`` whose ``wstrb`` is not all ones, which a packed pass must
give (a packed beat is eight elements of one line). The cases set the range to their packed slots
only.

Every group at width 16 needs a count of 32,768 or more in each of 4,096 groups, far beyond the
events that fit in simulation time, so the testbench can preload the histogram buffers. We chose
the bank RAMs over the dump input of ``lrp_out``, because a preloaded frame then runs the whole
readout, processing included, on the same counts that the dump writes, and the DMA side keeps
its own timing. A ``PRELOAD c HEX`` line of ``apb.txt`` gives the 1,024 counts of channel c, four
hex digits each, bin 0 first. The APB driver passes them to ``tb_lrp_hist_preload``, which forces
the write port of the ``lrp_ram_1r1w`` of every bank of both buffers for 64 cycles, one address a
cycle, with each bin at ``bank_of`` and ``addr_of`` of ``lrp_pkg``, and releases the ports after
it. It logs each channel's start cycle to ``obs/preload.txt``. Both buffers take the same counts,
so the first frame on each buffer afterwards starts from them and adds its own events. A case
preloads only after its startup idle, when no frame has run and the buffers are clear, and its
preloaded frames carry no events. The port forcing adds no flag, so a preloaded 0xFFFF sets no
saturation flag or counter. The checker adds the counts of the ``PRELOAD`` lines, at the cycles of
``obs/preload.txt``, to the first frame on each buffer after them.

A scratch copy of ``top_packed_worst`` with the FORMAT bit and the reads of the new registers
removed ran on the release 1.3 RTL, once in the simulator and once in a Verilator build of the
testbench. In both runs the two frames were dumped raw, and the two slots of the memory image held
exactly the preloaded counts.

Cases
~~~~~

Each case loads the histogram stream's table through the descriptor registers, with FORMAT in
``DESC_COUNT`` read back, and checks the load result in ``DMA_STATUS``. Unless the list says
otherwise the table is the rotation of the interface specification, dimension 0 {0, 1, 1,024},
dimension 1 {0, 1,024, 66} and a modifier {dimension 1, offset, add, 67,584, count 4}, so every
frame keeps its own slot. The expected packed lengths are computed by the case from its own
events with the layout of the interface specification (four header beats, a block per channel
of 5 + 16w bits per group padded to whole beats, the trailer).

.. list-table:: Top-level cases of packed dumps
   :header-rows: 1
   :widths: 24 76

   * - case
     - what it does and what it checks
   * - ``top_packed_zeros``
     - two frames with no events, each 197 beats: ``LD_NUMBER``, ``LD_INFO`` (ID, PACKED, no cut, no
       error, VALID), ``LD_LENGTH`` and ``LD_SHIFTS`` and ``LF_SHIFTS`` at zero, the ID of version 1.4
   * - ``top_packed_worst``
     - both buffers preloaded with random counts and one saturated bin in every group, channel 0
       saturated throughout, and no events, so frames 0 and 1 pack to 8,389 beats, the stated
       bound, and fit their slots uncut. The case file, run as a script after the checker, decodes
       both slots of the final image with the walk of the scaling judge below and fails unless they
       hold the preloaded counts at 8,389 beats.
   * - ``top_packed_widths``
     - one frame of 48 shots whose 66,548 events give one group of each width 1 to 16 (the
       largest count of widths up to 10, the smallest of 11 to 16) and width 0 everywhere else,
       then a frame of zeros. The case fails at generation unless the widths of its histogram
       are exactly 0 to 16. ``LD_LENGTH`` of both frames.
   * - ``top_packed_modes``
     - AUTO at SHIFT_MAX 2 with the SHOTS seeds c mod 3: frame 0 dumped raw (length 8,192), then
       a PACKED load after its trailer, so frame 1 is packed. Both run the seeds, which
       ``LF_SHIFTS`` and ``LD_SHIFTS`` must show. Frame 2 runs the first AUTO results and is judged
       by the model. Then a zoom profile with channels 8 to 15 and 40 to 47 disabled, whose frames
       are packed with a block for every channel. The packed frames go to five slots after the
       raw frame's. The case file, run as a script after the checker, scales frames 0 to 2 (see
       below).
   * - ``top_packed_cut``
     - a PACKED pattern of 2,048 elements (256 beats): frame 0 is cut, and ``DMA_STATUS.DUMP_CUT``,
       ``IRQ_STATUS`` bit 10 with the interrupt enabled, ``LD_INFO.CUT`` and the full packed length
       in ``LD_LENGTH`` must show it. Both bits are cleared by writing 1. Frame 1, of zeros, fits
       and must not set them. A RAW load of the same pattern then runs frame 2, which is cut
       silently and must not set them either.
   * - ``top_packed_long``
     - a pattern of 131,072 elements a slot in three slots, so each frame ends its pass early and
       the next starts at the top of the next slot. Frames of 791, 197 and 511 beats, and
       ``AGE_HIGHER`` at zero.
   * - ``top_packed_rotation``
     - the rotation through four slots with six frames of 733, 197, 1,075, 443, 349 and 913 beats
       under AXI ready and response delays, so slots 0 and 1 are overwritten by a shorter and a
       longer frame, and ``LD_LENGTH`` of each frame
   * - ``top_packed_compat``
     - release 1.3 firmware: no FORMAT write, frame 0 on the table of reset at a base of its own,
       then the release 1.3 rotation (64 rows, modifier of 65,536) from frame 2, every other frame
       dumped. Its raw images must equal the model's, and only the ID and ``DESC_COUNT`` bit 8
       (read as 0) are read beyond what release 1.3 firmware reads.

A load between frames is made after the trailer of a dump frame, while the next dump frame still
accumulates, so each frame's format is known to the case. ``top_packed_cut`` and
``top_packed_modes`` run frames of 42 and 64 shots for this, and ``top_packed_compat`` dumps every
other frame.

Load storm
~~~~~~~~~~

``top_packed_storm_part1`` to ``top_packed_storm_part4`` bind histogram tables to passes under
random commits and traffic. Each part is a case of its own with its own seed, so that the parts
can run in parallel. A part makes 50 accepted loads of random tables of 2 to 4 dimensions and up
to 4 modifiers, and before about a third of them a load that the check refuses, with a reason
drawn from all five. Between the loads it commits random profiles with the faults of
``top_commit_storm``, none in about a third of the frames, so that profiles with a dump interval
of 2 skip a dump. Every profile runs the shortest frame that the commit accepts (``shots`` times
the shortest period just above 17,000 cycles), and the case presents the events of disabled
channels as the other storms do.

A load's result is aimed at a random cycle of its frame. About a third aim at the dump frame's
pass start, within 30 cycles either side of the close plus 14 cycles, one in seven lands between
the close and the next boundary, and the rest land earlier in the frame, most of them while the
previous frame's pass runs. The generator knows each frame's close to the cycle, because it runs
the dither LFSR of the interface specification over the profiles it has committed.

The script acts as firmware that cannot branch. A load is made only when every dump frame that
could have taken the previous load has passed its pass start: one dump frame when the previous
result came more than 30 cycles before that frame's close, and two otherwise. After each boundary
it reads ``LD_NUMBER``, ``LD_INFO``, ``LD_LENGTH`` and ``LD_NUMBER`` again, which shows the dump
frame two back, so every dump frame is read while it is the last dump. It also reads
``DMA_STATUS`` and ``STATUS`` after each load.

No register tells firmware whether an accepted load is still pending or which table a dump ran.
``LD_INFO.FORMAT`` tells two tables apart only when their formats differ, and firmware has the
same question. Every accepted load of the storm therefore flips FORMAT, and the checker takes the
format of each dump frame from the ``LD_INFO`` reads made while that frame was the last dump. Of
the orders of loads and pass starts that the port timing allows, it keeps only those that give
these formats, and a case with the target ``one_order`` fails unless exactly one is left. The
memory image, the beats of every pass on the bus, each packed frame's decoding, the cut flags,
``LD_LENGTH`` and the later frames are then all judged against that one order, so the image no
longer picks the order. ``DMA_HIST_BASE`` is written once, before the first dump, because no
register shows which base a pass sampled.

Packed patterns that meet themselves, where a size modifier grows a dimension into the next
row, occur in the storm. The final image then holds no whole copy of the frame, so the checker
decodes such a frame only from the bus. The first run of part 2 failed before this rule, on frame
66, whose pattern has 2,600 element addresses of which 2,504 are distinct. Its decoding from the
bus passed.

We ran the four parts with the simulator on one thread (``--threads 1 --build-threads 1``). All
four passed with one order each.

.. list-table:: Load storm, one run of each part
   :header-rows: 1
   :widths: 10 12 12 14 22 14 16

   * - part
     - frames
     - commits (accepted)
     - loads accepted, refused
     - dumps raw, packed (cut)
     - results near a close
     - simulator CPU
   * - 1
     - 91
     - 237 (206)
     - 50, 14
     - 37, 38 (22)
     - 15
     - 80.8 s
   * - 2
     - 88
     - 228 (195)
     - 50, 15
     - 41, 36 (14)
     - 18
     - 84.7 s
   * - 3
     - 89
     - 232 (196)
     - 50, 17
     - 33, 43 (16)
     - 17
     - 94.1 s
   * - 4
     - 82
     - 239 (206)
     - 50, 11
     - 37, 31 (13)
     - 11
     - 99.3 s

The simulator CPU time includes its compile, 359 s for the four parts. A result near a close is
one from 15 cycles before to 59 cycles after the close of the next dump frame. Every such result
up to the close plus 14 cycles was taken by that frame, and every one from the close plus 17 on
waited for the next dump frame, which agrees with the first-word cycle of ``top_packed_load_sweep``.
Of the 200 accepted loads, 165 had results inside a window between a dump frame's close and its
trailer, where the port timing alone would leave two orders.

After the checker change, ``top_packed_zeros``, ``top_packed_rotation``, ``top_packed_cut``,
``top_packed_modes`` with its scaling judge, ``top_packed_compat``, ``top_dma_reload``,
``top_dma_load_running`` and the seven parts of ``top_packed_load_sweep`` passed, each with one
order of passes left, and the model's own tests passed. Every other top-level case, the sweep's
parts included, generates the same files as before, byte for byte. ``make test-unit`` ran
``top_packed_storm_part1`` through the test manifest in 105 s of CPU, generation and checker
included.

The scaling judge of ``top_packed_modes`` replays the model and takes each judged frame from the
final memory image: the raw bins of frame 0, and frames 1 and 2 decoded by a walk of its own from
the layout of the interface specification. It scales every channel with ``count[0] / count[s_c]``
three ways where they exist, with the header's counts and shifts, with ``LF_SHIFT_SHOTS`` and
``LF_SHIFTS``, and with ``LF_SHIFT_SHOTS`` and ``LD_SHIFTS`` read after the frame, and each result
must equal the model's bins scaled with the model's counts and shifts. It also fails a judged frame
whose shifts are not mixed. To show that it can fail, we changed copies of the observations of a
passing run. These are deliberate test bugs.

.. list-table:: Deliberate test bugs of the scaling judge, in copies of the observations
   :header-rows: 1
   :widths: 45 55

   * - change in the copy
     - judge result
   * - none
     - PASS, 3 dumps scaled
   * - bit 0 of the first ``LD_SHIFTS`` word read after frame 1 flipped
     - FAIL: frame 1 scaled from ``LD_SHIFTS``
   * - the shift of channel 1 in header beat 2 of frame 1 changed from 1 to 0
     - FAIL: frame 1 scaled from the header
   * - one byte of a raw bin of frame 0 changed
     - FAIL: frame 0 scaled from ``LF_SHIFTS`` and from ``LD_SHIFTS``

In the same way, one bit changed in a copy of the final image of ``top_packed_worst`` (a count in
the block of channel 30 of frame 1) made its judge fail on that bin, and the unchanged copy passed.

The strobe check failed, as it must, on a scratch copy of the script of ``top_packed_zeros`` in
which the table was loaded RAW with dimension 0 at offset 3, so that every row starts in the
middle of a line: the first beat of each row's burst carried ``wstrb`` 0xFFC0, the last 0x003F.

No other deliberate test bugs were made for these cases.

``make test-unit`` with two jobs ran the eight cases and ``top_coarse_basic``, ``top_dma_rotation``
and ``top_dma_slverr`` on the testbench with the preload, and all 11 passed, ``top_packed_cut``
again after its strobe check was added. Each packed case simulates 402,000 to 490,000 cycles,
333,400 of them the startup idle that every case then had, against 377,000 to 455,000 cycles for
``top_dma_rotation`` and ``top_dma_slverr``. Their wall times were 96 to 213 s at a load average
near 39, and 59 to 132 s when all 11 passed again after a later change of the packer. We ran neither
``make test-four-state`` nor ``make coverage`` on these cases.

ECC on the histogram SRAM
-------------------------

The cases of ECC plant faults in the stored rows of the histogram banks and judge what the ports
show against the model, which applies the row code bit for bit from the interface specification.
The top-level cases are named ``top_ecc_*``, and each runs only a few frames, because they check
error handling rather than accuracy.

Planting faults
~~~~~~~~~~~~~~~

The simulation build of ``lrp_hist_ram`` keeps its rows in behavioural arrays laid out as the
macros are (eight data arrays and a check array written by byte mask), and it has a testbench-only
backdoor: peek, poke, flip one stored bit, and a one-shot override of the next read of a row. The
top-level testbench reaches it through ``tb_lrp_hist_backdoor``, whose tasks are described in the
unit note of the histogram. ``tb_lrp_hist_faults`` reads ``faults.txt`` of the case folder, which
the model's generator writes, and applies each line at the falling edge of its cycle:

- an anchor (``sync n``, the n-th ``frame_sync_o`` pulse of the epoch, ``trailer n``, the n-th
  accepted trailer, or ``release``, the first cycle after the internal reset) and an offset in
  cycles;
- ``flip`` with one or two stored bit indices, or ``fault`` with a buffer and a row difference,
  which makes the next read of the row return the word of the other row or buffer as it stood
  when the fault was planted.

It logs the cycle of every applied fault to ``obs/faults.txt``, and a line that cannot be
applied fails the run. ``peeks.txt`` asks the testbench to check that a row holds its zero code
word or a valid code word at a given cycle, which the cases use after the init sweep and after a
readout.

The model does not place the internal row reads in time. It uses the spans that the
specification gives: an update reads and writes its row after its lane cycle and no later than
t + 30, and the readout reads no row before the buffer's move to PROCESSING. A fault whose
outcome depends on where in such a span the access falls fails the case as ambiguous, so the
cases plant faults in rows with nothing in flight: in rows that no event of the frame reaches,
from C_f + 2 in rows that the last shot leaves alone, or after a trailer in FREE buffers. An
injection is judged only when its first write is certain, and the first-UE capture only where
one UE is the first beyond doubt (otherwise the read is noted and left to the bits that do not
depend on the order).

Cases
~~~~~

.. list-table:: Top-level cases of ECC
   :header-rows: 1
   :widths: 28 72

   * - case
     - what it checks
   * - ``top_ecc_single_accumulate``
     - each of the 72 stored bits flipped in an accumulating row, in each of two frames, one CE
       per flip at the next update, points and images exact
   * - ``top_ecc_single_readout``
     - each of the 72 stored bits flipped in a row before its readout, in each of two frames
   * - ``top_ecc_double_zoom``, ``top_ecc_double_spatial``, ``top_ecc_double_adapt``
     - double flips with zoom AUTO windows, with SPATIAL at COLS 8 and with ADAPT AUTO: the
       flagged channels and, with SPATIAL, their neighbours of nonzero weight report no echoes,
       tracks and AUTO entries are held, every other channel is unchanged; also the capture's
       hold and re-arm, W1C, COUNTER_CLEAR, interrupts 11 and 12 and the LF and LD masks
   * - ``top_ecc_free_sweep``
     - flips in the release cycle that the init sweep must erase, and flips in FREE rows counted
       by the next frame on the buffer
   * - ``top_ecc_address``
     - address faults of one and two bits, of the row and of the buffer, each a UE with the
       address syndrome
   * - ``top_ecc_hot_bin``
     - the hot bin and the four-lane pattern at four events a cycle with zero drops, flips
       overwritten in flight, an injection armed on the hot row
   * - ``top_ecc_random``
     - 96 random single flips over 10 frames in all 32 banks of both buffers, every point and
       dumped bin as the model's and the CE count equal to the flips
   * - ``top_ecc_inject``
     - injections in the update path and in the readout's clear, an index of 72 or more, one left
       armed, the read-back of the fields
   * - ``top_ecc_reset``
     - a reset with flips stored and an injection armed
   * - ``top_ecc_capture_order``
     - two UEs decoded in one readout cycle, captured by the lower bank
   * - ``top_ecc_spatial_latency``
     - the long-range latency case with SPATIAL at COLS 8 and flips, within 20,000 cycles

Every earlier top-level case runs unchanged on version 1.5 and gives its earlier points, trailers
and images. The cases read the new ID, and the model's own rules changed only where the
specification changed for every setting (trailer bit 56, the 1,024-cycle init sweep, the
saturation interrupt's range and the latest move to PROCESSING).

Unit tests
~~~~~~~~~~

- ``hist_seed1`` to ``hist_seed3`` and ``hist_ecc_seed4`` and ``hist_ecc_seed5`` drive
  ``lrp_hist`` alone. A scoreboard follows every planted flip from the RAM ports and the buffer
  states, never from the bank pipelines, and checks ``ecc_events_o``, the capture and all 128 UE
  flags in every cycle. The sub-tests are 100,000 events of the four-lane pattern at four a cycle
  with no drop, the hot bin and the four-lane pattern with flips and an armed injection, random
  flips under overlapping frames, double flips and address faults through the read override,
  injections (single, double, any row, on a readout clear, armed during the init sweep) and reset.
- ``hist_ram_seed1``, ``hist_ram_seed2`` and ``hist_ram_asap7`` check the row RAM's mapping onto
  its data and check RAMs against a reference array, in the simulation build and on the macro
  model. ``hist_readout_seed1`` and ``hist_readout_seed2`` check the readout's held lanes, its
  zero code word clear, its reports and four bins a cycle.
- The processing units each have cases with the flag set (``bgest_ue_*``, ``spatial_ue_*``,
  ``mf_ue_bp2``, ``peak_ue*``, ``range_ue*``, ``zoom_ue*``, ``adapt_ue_*``, ``out_ue_*``), and the
  register file's testbench has cases for every new register and rule.

Not covered
~~~~~~~~~~~

- Two update-path UEs in one cycle and the tie of both buffers of one bank in the capture are not
  exercised by a test. Saturating ECC counters are exercised only in the register file's unit
  testbench.
- The ``poke`` task of the backdoor is not used by a top-level case, and flips during the init
  sweep are planted only in the release cycle.
- Under sustained traffic on one row an armed injection on that row waits until the row is
  quiet, as the specification has it, so a self-test on a hot row can wait for a long time.
- The checker leaves ``ECC_UE_CAPTURE`` unjudged wherever the order of two UEs is free.
- For the 32 of 2,048 row addresses whose zero code word is all zeros, a row that reads as all
  zeros is taken as clean.

Unit test vectors
-----------------

A unit testbench that reads a file as stimulus must not read the same file as its expected
output, because a wrong value in it would then pass. The matched filter test was built that way
for its channel infos. The model now writes the expected infos as a file of their own, from its
list of filtered channels (see the unit's Tests section).

To show that the test can fail, we applied a deliberate test bug to a copy of the vectors in a
scratch folder under ``build/``: the ambient of the fifth info in ``infos.txt`` of seed
20261221, raised by one. The vectors came from ``python3 dv/unit/mf/model.py
build/scratch/mf_bug/v --seed 20261221``, and each testbench ran as ``$SIM -F
dv/unit/mf/files.f --top tb_lrp_mf --seed 1 +vectors=<folder> +bp_seed=1``.

.. list-table:: Deliberate test bug of the matched filter vectors
   :header-rows: 1

   * - testbench
     - vectors
     - result
   * - earlier, infos checked against ``infos.txt``
     - changed copy
     - PASS, 38,389 checks
   * - infos checked against ``infos_expected.txt``
     - changed copy
     - FAIL, channel info 4 differs in its ambient, 1 error in 38,479 checks
   * - infos checked against ``infos_expected.txt``
     - unchanged
     - PASS, 38,479 checks

Shared testbench package
------------------------

The unit testbenches take their common parts from one package, ``tb_lrp_pkg``, and connect
each valid and ready port of a DUT through the interface ``tb_lrp_stream_if``. The interface
holds the valid, ready and payload signals and a flag that the last rising edge took a beat. Both
files are kept in ``dv/common`` and listed in the file list of every unit testbench.

.. list-table:: Contents of the shared testbench package
   :header-rows: 1

   * - Name
     - Use
   * - ``check``, ``report_error``, ``finish_checks``
     - Count checks and errors, report a failure with its cycle where the testbench keeps one,
       and print the PASS or FAIL line that the test runner reads. A run with fewer checks than
       its stated minimum fails.
   * - ``xorshift``
     - Seeded xorshift64 generator of bulk stimulus. One seed gives the same stimulus in the
       simulator and in Verilator, which ``randomize()`` would not.
   * - ``urange``, ``percent_chance``
     - Draws of ``$urandom`` in a range and with a given percentage. They use the generator of
       the calling process, as ``$urandom`` in their place would.
   * - ``stall_profile``
     - Ready probabilities of two outputs and the gap probability of an input, redrawn every few
       hundred cycles so that long stalls and full rate both occur.
   * - ``stream_driver``
     - Offers a beat at a falling edge and holds it until a rising edge takes it.
   * - ``hold_monitor``
     - Checks that a raised valid holds with an unchanged, fully known payload until it is taken.
   * - ``expect_queue``
     - Compares the items of an output in order against the list read from the vectors.
   * - ``open_vector``, ``read_readout_beats``, ``read_value_beats``, ``read_filtered_beats``,
       ``read_channel_infos``
     - Open a vector file of a Python model, and read its beat and channel information files.

.. list-table:: Use of the package by the unit testbenches
   :header-rows: 1

   * - Testbench
     - Shared parts
   * - Pile-up correction, matched filter
     - Check log, generator, stall profile, stream driver, hold monitors, expected-item queues
       and vector readers. The stall profile sets the ready of both outputs and the gaps of the
       value input.
   * - Histogram
     - Check log, two generators (stimulus and consumers), hold monitors on the readout and dump
       outputs.
   * - Log2 sweep
     - Check log, generator and vector file opening.
   * - Divider
     - Check log and generator.
   * - Peak search, ranging
     - Check log, percent draws, vector file opening, stream interfaces and a hold monitor on
       the output.
   * - Zoom tracks
     - Check log, percent draws and vector file opening.
   * - Shot sequencer, ingress
     - Check log and range draws.
   * - Output
     - Check log and percent draws.
   * - Registers
     - Check log. The testbench keeps its own 32-bit generators.

Each testbench keeps its own reference model, stimulus, seeds and cycle watchdog. A generator is
created with the seed and word position that the testbench used before, and its draws are made
in the same order. Every converted test of the manifest reported the same number of checks
before and after the change, except the peak search and ranging tests, whose hold monitors are
new and add checks. The hold monitor is also stricter than the checks it replaced in one
respect: an unknown valid or payload of a stalled beat fails.

The check counts are package variables rather than an object, because the simulator seeds every
new object from the random generator of the process that creates it. An object created in a
testbench that draws on ``$urandom`` would change that testbench's stimulus. For the same reason
the peak search, ranging, zoom, shot, ingress and output testbenches keep their drivers in their
own processes, where each ``$urandom`` draw is made by the process that made it before.

Proofs
------

``make formal`` runs every SymbiYosys job under ``formal/`` through
``dv/scripts/run_formal.py``. Each job runs its tasks one after the other on one job slot, and
as many jobs run at a time as there are slots (``JOBS``, or the slots of ``make -j``). A job passes only when every one of
its tasks ends in PASS. A failed task, an undecided induction, an unreached cover point, a crash
or a job that runs past 30 minutes fails the target.
Each harness states its properties twice: as immediate assertions for the proof, and as
concurrent assertions (``LRP_ASSERT``) that its testbench checks in the simulator under random
traffic (``hist_formal_sim``, ``ecc_formal_sim``, ``dma_formal_sim``, ``dma_bind_formal_sim``,
``cfg_formal_sim``, ``cfgchain_sim_seed1``, ``cfgchain_sim_seed2``, ``safety_small``,
``adapt_formal_sim``).

.. list-table:: Proofs run by ``make formal``
   :header-rows: 1

   * - proof
     - top
     - sizes
     - kind
     - engine
     - time
     - result
   * - histogram conservation under stored bit flips
     - ``lrp_hist_formal`` around ``lrp_hist``, with the RAM read data and the row decoders cut
     - 2 channels, 16 bins, 4 banks of 2 rows, queues of 2, skid of 2, 16-bit counts
     - unbounded, k-induction at depth 1; covers to depth 22
     - smtbmc with Bitwuzla
     - 258 s
     - pass
   * - histogram row code
     - ``lrp_ecc_formal`` around ``lrp_ecc_enc`` and four ``lrp_ecc_dec``
     - full size: 64 data bits, 8 check bits, 11 address bits
     - complete at depth 1, since the harness has no state; cover at depth 1
     - smtbmc with Bitwuzla; cover with Yices
     - 26 s
     - pass
   * - one configuration per frame
     - ``lrp_cfg_formal`` around ``lrp_regs``
     - full size (the unit has no size parameters)
     - unbounded, k-induction at depth 2; cover to depth 16
     - smtbmc with Bitwuzla; cover with Yices
     - 97 s
     - pass
   * - one configuration per frame across units
     - ``lrp_cfgchain_formal`` around ``lrp_regs``, ``lrp_shot`` and ``lrp_ingress``
     - shortest frame of 4 cycles, safety window of 8 cycles and ring of 4, otherwise full size
     - unbounded, k-induction at depth 2; cover to depth 44 outside ``make formal``
     - smtbmc with Bitwuzla
     - 76 s
     - pass
   * - eye safety
     - ``lrp_safety_formal`` around ``lrp_safety``
     - window of 6 cycles, ring of 4
     - unbounded; bounded at depth 48 for a window of 8
     - abc pdr; smtbmc with Yices
     - 41 s
     - pass
   * - DMA bursts
     - ``lrp_out_dma_formal`` around two ``lrp_out_burst`` and ``lrp_out_axi``
     - bursts of up to 4 beats, beat buffers of 8, burst queues of 2, 2 bursts outstanding,
       16-bit data
     - bounded, depth 14 from reset; covers to depth 16
     - smtbmc with Bitwuzla; covers with Yices
     - 76 s
     - pass
   * - DMA pass binding
     - ``lrp_out_bind_formal`` around the histogram stream's ``lrp_out_table``, ``lrp_out_modseq``
       and ``lrp_out_agu``
     - frames of 16 elements, sequencer queues of 2, iteration queue of 4, loads of at most two
       dimensions without modifiers
     - bounded, depth 20 from reset; covers to depth 20
     - smtbmc with Bitwuzla; covers with Yices
     - 124 s
     - pass
   * - spatial filter ring
     - ``lrp_spatial_formal`` around ``lrp_spatial``, with ``lrp_spatial_info`` cut at its ports
     - 16 channels, 4 groups per channel, ``ColsLimit`` 2 and 4 in two tasks, COLS up to
       ``ColsLimit``
     - unbounded, k-induction at depth 3; covers to depth 34 with 8 channels and 2 groups outside
       ``make formal``
     - smtbmc with Bitwuzla
     - 72 s
     - pass
   * - AUTO shift tables
     - ``lrp_adapt_formal`` around ``lrp_adapt``, with a frame-level reference and ghost frame
       numbers
     - 2 channels and the full 64 channels in two tasks, every ID, shift and profile free
     - unbounded, k-induction at depth 2; cover to depth 24
     - smtbmc
     - about 50 s
     - pass

The AUTO table proof shows that the tables and the shifts for the next frame equal the
reference's, that every staged result is applied at the boundary two frames later and only
there, never from an older ID, and that each is taken exactly once. ``adapt_formal_sim`` runs the
same properties as concurrent assertions, and ``formal/adapt/plant.py`` (run by ``make
formal-bugs``) plants five deliberate test bugs on copies of the RTL, listed with their results
in the unit note of ``lrp_adapt``.

The times are wall-clock times of one ``make formal`` run on the shared machine, one job after
the other with two solver processes, 315 s in all. An earlier run under more load took 356 s.
The proof across units was added later, and its time is that of its own run through the proof
runner. The DMA pass binding was added later still, and its time comes from a ``make formal`` run
with ``JOBS=2`` on the shared machine at a load average near 20, in which the DMA burst job,
by then with Yices for its covers, took 118 s. The histogram and codec rows come from runs of
each job alone with the runner's command (``sby -f -j 1``), after ECC was added.

CPU time of each task
~~~~~~~~~~~~~~~~~~~~~

We ran each task of every job except the DMA job on its own, with the command that
``make formal`` gives each job (``sby -f -j 1 JOB.sby TASK``), pinned to one core, and took the
CPU time of the whole process tree, front end and solvers included. The machine was shared, with
a load of 17 to 24 on its 8 cores. The tasks that ``make formal`` runs took 1,327 s, of which
the two bounded packer tasks took 649 s. The rows of ``lrp_hist`` and ``lrp_ecc`` come from later
runs, after ECC was added, on a shared machine with each job pinned to cores 2 to 5 of 6. The
histogram tasks' times are the process times that SymbiYosys reported in one run of the whole
job. The four tasks took 278 s, against 110.9 s for the histogram proof before, which puts the
sum of the tasks near 1,494 s. Run as whole jobs with the runner's command, the histogram job
took 252.7 s of user CPU (258 s of wall time) and the codec job 25.0 s (26 s).

.. list-table:: CPU time per task, one run each
   :header-rows: 1

   * - job
     - task
     - engine
     - depth or mode
     - CPU time
     - result
   * - ``lrp_hist``
     - ``prove``
     - smtbmc, Bitwuzla
     - k-induction, depth 1
     - 129 s
     - pass
   * - ``lrp_hist``
     - ``cover``
     - smtbmc, Bitwuzla
     - cover, depth 22
     - 126 s
     - pass
   * - ``lrp_ecc``
     - ``prove``
     - smtbmc, Bitwuzla
     - complete at depth 1
     - 21.9 s
     - pass
   * - ``lrp_ecc``
     - ``cover``
     - smtbmc, Yices
     - cover, depth 1
     - 1.2 s
     - pass
   * - ``lrp_cfg``
     - ``prove``
     - smtbmc, Bitwuzla
     - k-induction, depth 2
     - 93.3 s
     - pass
   * - ``lrp_cfg``
     - ``cover``
     - smtbmc, Yices
     - cover, depth 16
     - 20.2 s
     - pass
   * - ``lrp_cfgchain``
     - ``prove``
     - smtbmc, Bitwuzla
     - k-induction, depth 2
     - 117.0 s
     - pass
   * - ``lrp_safety``
     - ``prove``
     - abc pdr
     - unbounded
     - 29.8 s
     - pass
   * - ``lrp_safety``
     - ``prove_registered``
     - abc pdr
     - unbounded
     - 70.3 s
     - pass
   * - ``lrp_safety``
     - ``bmc``
     - smtbmc, Yices
     - bounded, depth 48
     - 13.3 s
     - pass
   * - ``lrp_spatial``
     - ``prove_cols2``
     - smtbmc, Bitwuzla
     - k-induction, depth 3
     - 51.3 s
     - pass
   * - ``lrp_spatial``
     - ``prove_cols4``
     - smtbmc, Bitwuzla
     - k-induction, depth 3
     - 85.5 s
     - pass
   * - ``lrp_adapt``
     - ``prove_ch2``
     - smtbmc, Bitwuzla
     - k-induction, depth 2
     - 2.4 s
     - pass
   * - ``lrp_adapt``
     - ``prove_ch64``
     - smtbmc, Bitwuzla
     - k-induction, depth 2
     - 38.0 s
     - pass
   * - ``lrp_adapt``
     - ``cover``
     - smtbmc, Bitwuzla
     - cover, depth 24
     - 2.6 s
     - pass
   * - ``lrp_out_compress``
     - ``bmc_walk``
     - smtbmc, Bitwuzla
     - bounded, depth 21
     - 256.4 s
     - pass
   * - ``lrp_out_compress``
     - ``cover``
     - smtbmc, Bitwuzla
     - cover, depth 21
     - 43.7 s
     - pass
   * - ``lrp_out_compress_elements``
     - ``bmc_elements``
     - smtbmc, Bitwuzla
     - bounded, depth 22
     - 392.3 s
     - pass
   * - ``lrp_adapt``, outside ``make formal``
     - ``bmc``
     - smtbmc, Bitwuzla
     - bounded, depth 16
     - 7.6 s
     - pass
   * - ``lrp_spatial``, outside ``make formal``
     - ``cover``
     - smtbmc, Bitwuzla
     - cover, depth 34
     - 35.6 s
     - pass

The two DMA jobs were measured later with ``sby -f JOB.sby TASK`` and the CPU time of the
process tree, two tasks at a time and not pinned, at a load of about 10. The burst job's ``bmc``
took 86.0 s and its ``cover`` 4.6 s with Yices, against 16.6 s with Bitwuzla run beside it. The
binding job's ``bmc`` took 61.4 s and its ``cover`` 9.1 s with Yices. With Bitwuzla that task
reached every cover point by step 19 within 20 s but had not ended after four minutes, and we
stopped it.

The cover task of the proof across units (26 and 63 minutes in its earlier runs), the bounded
spatial task and the packer's 128-bit task were not run. The element task took 919 s of wall
time in this run, more than the proof runner's limit of 15 minutes per job at the time, so the
limit is now 30 minutes.

The CPU time of one task changed with the load by up to a factor of two. The packer's cover
task took 43.7 s in the run above and 23.0 s at a lower load, the element task 392.3 s and
222.6 s, and the ``ColsLimit`` 4 task 85.5 s, 78.2 s and 63.7 s in three runs. We therefore
count a cut only where two settings ran at the same time on two cores or one after the other on
one core.

We tried the following settings, each at the stated depth and with every property kept. None
of them cut the CPU time by more than that spread, so the jobs keep their settings.

- Boolector in place of Bitwuzla on the histogram, both configuration and the ``ColsLimit`` 4
  proofs, and Yices on the ``ColsLimit`` 4 and 64-channel AUTO proofs, had not ended after at
  least the wall time that Bitwuzla took under the same load, and we stopped them.
- Yices on the bounded packer tasks fell behind Bitwuzla from step 9 of the element task and
  step 14 of the walk task, and took 213 s to reach step 13 of the element task, which Bitwuzla
  reached in 43 s. Yices on the packer's cover task took
  34.8 s against 43.7 s with Bitwuzla, and 28.6 s against 23.0 s in a second pair.
- The packer tasks do not build for abc bmc3, because the design holds undefined bits that the
  AIGER export refuses. With the netlist mapped and those bits made free in the script, bmc3 had
  not finished step 15 after more than a minute, a step that took Bitwuzla 9 s. btormc had
  reached step 14 after about three minutes.
- Bitwuzla at rewrite level 1 took 246.5 s on the element task, against 222.6 s at its default
  level 2 beside it.
- abc pdr on the histogram and configuration proofs had not ended after 3 and 2.5 minutes.
- Bitwuzla in place of Yices on the histogram and configuration covers gave no cut (stopped
  after 60 s against 17.5 s, and 21.9 s against 20.2 s).
- k-induction at depth 1 fails the induction step for both configuration proofs and for the
  ``ColsLimit`` 4 task. At depth 1 the 64-channel AUTO task passes in the same time as at depth
  2 (37.8 s against 38.0 s).
- k-induction at depth 2 passes both spatial tasks. In three pairs the two tasks took 341.8 s
  at depth 2 and 347.2 s at depth 3, and the ``ColsLimit`` 2 task alone was faster in two pairs
  and slower in the third.
- The limiter proofs are not k-inductive (with Yices at depth 8 the induction step fails), so
  they keep abc pdr. Bitwuzla on the limiter's bounded task took 11.0 s against 8.6 s with
  Yices, run one after the other.
- smtbmc without its check that the assumptions can be met (``--nopresat``) was not used,
  because it would drop that check.

Histogram conservation
~~~~~~~~~~~~~~~~~~~~~~

The harness instantiates ``lrp_hist`` through its own parameters and leaves its combiner,
crossbar, banks, control and readout as they are. The unit cannot be built with two banks,
because the readout reads the four bins of a group from four banks in one cycle, and the readout
needs at least 16 bins so that a row holds four lanes. The proof therefore runs at 2 channels,
16 bins and 4 banks of 2 rows each. Its inputs are free within the contract that the sequencer
and the ingress keep:

- a boundary only for a FREE buffer after the init sweep, with the buffers in turn,
- updates only for an ACCUMULATING buffer before its close, with channel and bin in range,
- one close per frame, for an ACCUMULATING buffer,
- a frame done only for a PROCESSING buffer whose last beat both consumers have taken.

Both consumers stall freely. ``ecc_inject_i`` is free apart from double injections (DOUBLE set
with BIT_B other than BIT_A), and the harness may hold ARMED or drop it in any cycle. The proof
follows one word
(buffer, channel and bin), chosen by the solver and held for the whole trace, so it holds for
every word. It counts the word's events from its buffer's boundary and asserts the following.

- When both consumers have taken the beat that holds the word, the word's events equal its
  count in the beat plus its dropped events plus its saturation loss.
- The drop count of each buffer on ``counts_o`` equals the increments of the lanes that the
  crossbar refused in the cycle before.
- The saturation loss of each buffer on ``counts_o`` equals the losses the banks reported in
  the cycle before.
- No read is ever classified uncorrectable, and no beat carries ``ue``.
- Every word written to a RAM, by an update, the readout's clear or the init sweep, is a code
  word of its own row before the flip of a fired injection.
- During a row lane walk no lane of the watched buffer is refused, so every update of the walk
  lands.

Summed over the words, the first three give the frame's conservation: accepted events equal the
sum of the bins read out plus the counted losses and drops.

The adversary may flip one stored bit (0 to 71) of one row of either buffer at each clock
edge after the init sweep. The flip is allowed only when the row holds no earlier flip since its
last write, no write or read of that row happens in the same cycle, and no update of the row has
read it without having written it back, that is no entry of the row at the issue, decode, add or
write stage of its bank. Such a flip is read at the row's next access, an update or the readout,
and corrected there. A flip into a row that an update is rewriting is overwritten by that write
and lies outside the adversary, as in the specification (ECC on the histogram SRAM). A fired
injection leaves its flip in the written word, and the harness keeps it as the row's flip, so
the adversary cannot add a second flip to that row before its next write.

A row lane walk starts at the watched buffer's boundary with every bank queue empty and no
combined lane valid. Until the buffer's close, every cycle with updates has all four events on
one bin of the watched word's row, on another lane than in the cycle before, and no other buffer
takes updates. Cycles without updates may come in between. The walk makes the bank merge an
update into the entry one stage ahead across lanes and take the row forwarded from the write
register or the previous write.

The proof cuts two sets of wires and constrains them from the harness.

- The read data of the 16 RAM wrappers is tied to a model of their ports in the harness, which
  stores the rows and the flips. ``hist_formal_sim`` runs the wrappers themselves, makes the
  same flips through their backdoor, and checks that every read equals the model's.
- The data and class outputs of the four bank decoders and the four readout decoders come from
  the codec's contract: a code word of the decoder's intended row with at most one flipped bit
  decodes to its data, clean without the flip and corrected with it. The codec proof below
  shows this at full size. ``hist_formal_sim`` checks the contract on the real decoders at
  every read whose data is used. An earlier form of the proof, with the real decoders and a
  code-word lemma on every stored row, had not ended its induction after 15 minutes.

The assertions are proved with five invariants, one for each stretch of the path: the combined
lanes, the bank queues, the bank stages up to add, the write stage and the stored row, and the
readout with its read, decode stage, held lanes and skid buffer. Each relates the events that
entered its stretch, the events that left it and the events inside. The stored row counts as
the data that its flip, if any, hides. They come with lemmas on the queue pointers, the bank
stages and their merge and forward flags, the base of the add stage, the previous write, the
in-flight counts behind the drain flags, the buffer states and the close pipeline, the rows that
the init sweep and the readout have cleared, the readout's positions, banks and held lanes, and
the skid buffer. The harness keeps, for each row, the flipped bits and whether its last write
was a code word, and for each RAM's read register the row it read. The invariants and lemmas
read the unit's internal state by hierarchical reference.

The covers reach, within 20 steps, a beat of the word, a beat of the word after a flip of its
row, a beat of the word after a walk of three or more cycles, a beat after drops of the word, a
corrected read and an injection that flips a stored bit. A 16-bit count needs more than 16,000 cycles of four events to saturate,
so no cover reaches saturation. The induction step starts from any state that meets the
invariants, saturated words included, and ``hist_formal_sim`` saturates the watched word in the
third frame of each six when that frame falls on the watched buffer.

``hist_formal_sim`` runs the same properties as concurrent assertions over 48 frames with
random stalls, random traffic, walks, queue overflows and saturating runs. It tries a flip in 5%
of the cycles, half of them on the watched row, and offers it only when the harness allows it.
Between the watched buffer's close and the read of the watched row it tries one in 40% of the
cycles, half of them on the watched word's own bits, because only those flips reach the
readout's correction. It arms a single-bit injection in about 0.5% of the cycles, held until it
fires. In the simulator with seed 1 it made 208 flips, 25 injections fired, and 195 corrected
reads were counted on ``ecc_events_o``.

Histogram row code
~~~~~~~~~~~~~~~~~~

The codec proof runs at full size on the encoder and decoder of ``lrp_pkg``'s code. The harness
encodes free data at a free address with ``lrp_ecc_enc`` and decodes the word four times with
``lrp_ecc_dec``: as written, with one stored bit flipped, with two distinct stored bits flipped,
and at an address that differs from the written one in one or two bits (the buffer bit
included). The flipped bits and the address bits are free inputs. It asserts the following.

- The check byte equals that of the columns built in the harness from the specification's
  rule (weight-3 values in ascending order, then weight-5 values), so a wrong column fails
  even where the code stays single-error-correcting.
- A clean word decodes as ``EccClean`` with its data and a zero syndrome.
- Every single flip of the 72 stored bits decodes as ``EccCorrected`` with the data restored,
  and its syndrome is the column of the flipped bit.
- Every double flip decodes as ``EccUncorrectable``, with the data as read.
- Every one- or two-bit address difference decodes as ``EccUncorrectable``, with the data as
  stored.

The harness has no state, so the step-0 check of the proof covers every input and the proof is
complete. The task runs in prove mode at depth 1. Yices had not ended the base case after 15
minutes, where Bitwuzla takes about 22 s. The front end refuses ``$onehot``, so the decoder
counts the set syndrome bits instead. ``ecc_formal_sim`` drives every ordered pair of stored
bits (5,112 cycles, with the address bit pairs in turn) and then 20,000 random cases, with all-
zero, all-one, alternating and one-hot data mixed in, and checks the same properties as
concurrent assertions.

Deliberate test bugs of the row code and the banks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``formal/ecc/plant.py`` and ``formal/hist/plant.py`` (run by ``make formal-bugs``) apply these
deliberate test bugs to copies of the RTL and run the proof task and the harness's testbench on
each. A bug counts as caught only when both fail.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - unit
     - bug
     - proof
     - testbench
   * - ``lrp_ecc_matrix.svh``
     - data bit 63 takes an unused weight-5 column (0x7A), which keeps the code
       single-error-correcting
     - check byte rule fails at step 0
     - check byte rule fails at cycle 6, syndrome of a single flip at cycle 4,477
   * - ``lrp_ecc_matrix.svh``
     - data bit 0 takes the column of data bit 1
     - check byte rule fails at step 0
     - single flip, double flip and check byte rule fail at cycles 3 to 4
   * - ``lrp_ecc_dec``
     - a correction of data bits 56 to 63 is classified but never applied
     - single flip fails at step 0
     - single flip fails at cycle 3,980
   * - ``lrp_ecc_dec``
     - a nonzero even syndrome is taken for a corrected check bit
     - double flip fails at step 0
     - double flip fails at cycle 3, wrong row at cycle 5
   * - ``lrp_hist_bank``
     - a merge into the entry one stage ahead drops the increment of lane 3
     - induction fails on the stretch balances
     - stretch balances fail at cycle 17,695, word balance at 17,774
   * - ``lrp_hist_bank``
     - an entry two stages behind its row takes the previous write (stale forward)
     - induction fails on the add stage's base
     - stretch balances fail at cycle 24, word balance at 61
   * - ``lrp_hist_bank``
     - an entry three stages behind its row takes its own read, which misses that write
     - induction fails on the add stage's base
     - stretch balances fail at cycle 29, word balance at 61
   * - ``lrp_hist_bank``
     - the update path adds to the row as read, without its correction
     - induction fails on the add stage's base
     - stretch balances fail at cycle 179, word balance at 17,184
   * - ``lrp_hist_readout``
     - the readout delivers its rows as read, without their correction
     - induction fails on the stretch balances
     - word balance and stretch balances fail at cycle 61

The histogram proof takes the decoders' outputs from the contract, so a bug inside
``lrp_ecc_dec`` is caught there only by the testbench's contract check (with the correction of data
bits 56 to 63 dropped, the contract check of ``hist_formal_sim`` failed at cycle 66) and by
the codec proof.

DMA bursts
~~~~~~~~~~

The harness connects two burst formers to the AXI master as ``lrp_out_dma`` does. Beats carry
their stream, buffer and a sequence number. The slave stalls AW, W and B freely, gives a
response only for a burst whose address and last beat have both arrived, and answers OKAY,
SLVERR or DECERR at will. A buffer is cleared, as at frame completion, only once each stream's
pass on it has ended and every burst of the pass is answered or discarded, and a stream sends
no beat for a buffer between its pass end and the clear. The properties are:

- write data of each stream leaves in sequence, so no beat is duplicated or reordered, and
  every beat on W was written by its stream,
- each burst has AWLEN + 1 beats and WLAST on the last,
- no burst crosses 4 KB or exceeds the burst length,
- at most the configured number of bursts are outstanding,
- once an error response has returned for a pass, no further burst of that pass is issued,
- a beat is dropped and a burst discarded only for a pass that has had an error response,
- each skip in a beat buffer covers exactly the beats of the burst that was discarded, and no
  beat buffer is read or skipped past the beats written into it,
- at the clear, a pass without error has sent every beat it took.

The run is bounded at 14 steps from reset. At a depth of 15 the last step alone had not
finished after four minutes. The covers reach a full burst, an error with two bursts unanswered, a clear of a pass
with dropped beats after an error, and the first beat of the next pass on that buffer, by step
12. A second complete pass after an error lies beyond the bound, and ``dma_formal_sim`` checks
it (60,000 cycles with errors in 2% of the responses). The proof runs with two bursts
outstanding. The limit of eight at full size is checked by the simulation of ``lrp_out``.

The covers run with Yices, which reached the same covers at the same steps in 5 s of CPU where
Bitwuzla took 23 s, each task run once by hand on the shared machine. The bounded task stays with
Bitwuzla. Yices, Boolector and ABC's ``bmc3`` were all slower on it (at step 12 after 59 s,
beyond 34 s and 104 s of wall time where Bitwuzla took 9 s), and dropping the check that the
assumptions can hold at each step saved about a quarter but would let an assumption that rules
out every trace pass unseen.

DMA pass binding
~~~~~~~~~~~~~~~~

The harness connects the histogram stream's table, modifier sequencer and address generator as
``lrp_out_path`` does. Descriptor beats come as the register unit sends them, with gaps, and a
load may be refused. A pass start comes in any cycle in which no start waits, the cycle of a load
result included, and the base changes freely between starts. Packed beats are offered and marked
last at will, and the packer stalls freely.

The harness keeps its own copies, written from the sections Loading and Format and pass start of
the interface specification rather than from the unit's registers: the table that the loads
stage, the active table, and for each pass in flight the table, format and base taken at its
start. A result
that arrives in the start cycle is used by that pass, and the first beat of a new load cancels a
table that waits, also in the start cycle. A reference walk of the pass at the head of the list,
from its own copy, gives each iteration's line, lane, element count and pass end. The properties
are:

- at each pass start, the format handed to the packer is the format of the table active at that
  start,
- every iteration that enters the generator's queue belongs to a started pass, and its address,
  element count, packed flag, pass end and cut flag equal the reference walk of that pass,
- an iteration of a packed pass fills exactly one line.

Iterations are checked where they enter the generator's queue, a plain FIFO in front of the
packer, because that is two steps earlier than its output. The run is bounded at 20 steps from
reset. A load result comes at step 6 at the earliest, and the covers reach a start in
the cycle of an accepted result while another pass is in flight (step 6), a start in the cycle
of a result that does not become active (step 6), an iteration while the next pass has started
(step 8) and the last iteration of a packed pass (step 19). A packed pass needs a loaded table,
so the bound takes in the first iteration of a pass on a loaded table but not its second. A run
to depth 22 had spent three and a half minutes of CPU without finishing step 20, and we stopped
it. Loads use at most two dimensions and no modifiers, so modifier state and dimensions 2 and 3
lie outside the proof. ``dma_bind_formal_sim`` runs the same properties over 40,000 cycles, with
starts placed often in the cycle of a load result and in the cycle before it.

``formal/dma/plant.py`` (run by ``make formal-bugs``) applies the deliberate test bugs below to
copies of the RTL and runs the bounded task and ``dma_bind_formal_sim`` on each.

.. list-table:: Deliberate test bugs of the DMA binding proof
   :header-rows: 1

   * - bug
     - change
     - proof fails
     - testbench fails
   * - ``result_late``
     - a load result in the start cycle waits for the next pass
     - FormatBound, step 6
     - IterationBound at cycle 76, FormatBound at 184
   * - ``result_early``
     - a start takes a load one cycle before its result arrives
     - FormatBound, step 5
     - IterationBound at cycle 116, FormatBound at 230
   * - ``beat_keeps_pending``
     - a new load's beat in the start cycle leaves the waiting table to be taken
     - FormatBound, step 6
     - FormatBound at cycle 1,562, IterationBound at 1,576
   * - ``format_inactive``
     - the packer gets the inactive table's format whether or not it waits
     - FormatBound, step 5
     - FormatBound at cycle 217, IterationBound at 223
   * - ``base_at_idle``
     - the base is sampled when the pass leaves idle, not at its start
     - IterationBound, step 8
     - IterationBound at cycle 121
   * - ``fill_skipped``
     - the generator goes from the swap straight to the pass and keeps the old table's parameters
     - IterationBound, step 17
     - IterationBound at cycle 59
   * - ``swap_at_idle``
     - the swap is decided when the pass leaves idle, not at its start
     - FormatBound, step 8
     - IterationBound at cycle 116, FormatBound at 902

Spatial filter ring
~~~~~~~~~~~~~~~~~~~

The proof on ``lrp_spatial`` is described in the spatial filter's unit description (Proof). It
follows every beat and info of the unit in order, checks the slots of each issue against the
unit's tags and against the neighbours that the harness works out itself, checks that no slot is
written before its last read, and follows one freely chosen word through the ring RAMs to the
taps. The info unit is cut at its ports under a contract that ``spatial_formal_sim`` checks on
the real unit, and the arithmetic of the sums lies outside the proof. The time in the table is
that of the job's own run through the proof runner, with both tasks at once. An earlier run took
92 s.

The covers, with 8 channels, 2 groups and ``ColsLimit`` 2, reach a drain issue by step 17, the
watched word at a centre tap by step 8 and at a corner tap with COLS 2 by step 15, the end of a
SPATIAL frame after its last beat by step 31, and by step 32 a second SPATIAL frame and a frame
without SPATIAL after a SPATIAL one. The cover task, which ``make formal`` does not run, took
48 s.

Planted bugs
~~~~~~~~~~~~

To check that the proofs can fail, we applied the deliberate test bugs below to copies of the
RTL, outside the repository, and ran the proof task and the harness's testbench on each. An
undecided induction counts as a failure of the target.

.. list-table:: Deliberate test bugs
   :header-rows: 1

   * - unit
     - bug
     - proof
     - testbench
   * - ``lrp_hist_bank``
     - the read stage ignores the forwarded word
     - induction fails on the write-stage lemma
     - word balance fails
   * - ``lrp_hist_xbar``
     - a refused lane counts one drop, not its increment
     - induction fails on the drop report
     - drop report fails
   * - ``lrp_hist``
     - the readout no longer writes zero behind it
     - induction fails on the cleared-word lemma
     - word balance fails
   * - ``lrp_hist_bank``
     - the saturation loss is one short
     - induction fails on the stretch balances
     - word balance fails
   * - ``lrp_out_axi``
     - a clear no longer ends a pass's abort
     - drop only after an error fails at step 10
     - the same, and whole pass
   * - ``lrp_out_burst``
     - bursts close at 8 KB boundaries
     - burst in page fails at step 5
     - the same
   * - ``lrp_out_axi``
     - a skip covers one beat more than its burst
     - skip matches discard fails at step 10
     - the same, beat buffer in range and beat order
   * - ``lrp_spatial``
     - the ring has one slot too few, ``2 * ColsLimit + 2``
     - induction fails on slot reuse, which also fails from reset at step 13
     - slot reuse fails at cycle 4,569, then slot tags
   * - ``lrp_spatial``
     - the input slot is not reset at the end of a frame, so the next frame reads neighbours
       from slots the frame before wrote
     - induction fails on the control lemma
     - the control and slot lemmas fail at cycles 573 and 574, slot tags at 606
   * - ``lrp_spatial``
     - the next frame's first beat is taken once the drain has issued its last group, before
       the frame's beats and infos have left
     - induction fails on the flow lemma
     - frame after ring fails at cycle 477, then the info unit's contract and the lemmas
   * - ``lrp_spatial``
     - the ring RAMs are read at the next group
     - induction fails on the word lemma, which also fails from reset at step 6
     - the word lemma fails at cycle 417, the watched word at the taps at 418
   * - ``lrp_shot``
     - shots are tagged with the committed ID instead of the frame's
     - induction fails on shot tag
     - shot tag fails at cycle 100
   * - ``lrp_regs_bank``
     - the snapshot is written one cycle after the boundary
     - induction fails on snapshot ID
     - slots fails at cycle 85
   * - ``lrp_regs_bank``
     - the first gates of a boundary ignore a commit accepted in the cycle before it
     - induction fails on gates
     - gates fails at cycle 108,004
   * - ``lrp_ingress``
     - the lanes read the snapshot of the next boundary's buffer
     - induction fails on the lanes' channel mask lemma
     - histogram update fails at cycle 2,673

The skip bug passed the DMA proof until the two skip checks were added. Beat order and the
pass counts alone see it only after the bound.

The last four bugs are applied by ``formal/cfgchain/plant.py`` in the build folder, which runs
the proof across the three units and its testbench on each copy. Their proof fails in the
induction step, because the base case at a depth of 2 does not reach a boundary.

The four spatial bugs are applied by ``formal/spatial/plant.py``, run as ``python3
formal/spatial/plant.py BUILD`` with ``SIM`` set, which runs the ``ColsLimit`` 4 task and the
testbench on each copy. With ``--bmc`` it also runs a bounded task from reset with 8 channels, 2
groups and ``ColsLimit`` 2, to depth 36, for a trace. That task fails at step 13 for the missing
slot and at step 6 for the read at the next group. For the early frame it had reached step 18
after five minutes, short of the frame end it needs, and we stopped it. We did not run it for the
previous frame's slots, which need a second frame. The harness names the ring's slots by their
count, so the bug with one slot too few changes that count in the harness too.

The planting scripts of the proofs and of the register file share their mechanics in
``dv/scripts/plant_bugs.py``, and each holds only its table of bugs and its run commands. Every
bug is applied to its own copy of the RTL in the build folder, and each text that it replaces
must occur exactly once in the copy, or the run stops. The checks of the copy then run one after
the other, each under the time limit of ``--timeout`` (900 s, 600 s for the registers). A line
per bug gives ``caught`` or ``MISSED``, the time and the note of each check, and the script exits
with 1 unless every bug was caught. ``make formal-bugs`` runs the formal scripts, and the
register bugs by ``make regs-bugs``.

.. list-table:: Planting scripts
   :header-rows: 1

   * - script
     - checks of each copy
     - a bug is caught when it fails
   * - ``formal/cfgchain/plant.py``
     - the proof across units, its testbench
     - both
   * - ``formal/spatial/plant.py``
     - the ``ColsLimit`` 4 task, the bounded task with ``--bmc``, the testbench
     - the task and the testbench
   * - ``formal/adapt/plant.py``
     - the 2-channel task, the bounded task from reset, the proof's testbench, the unit
       testbench
     - both tasks and the proof's testbench
   * - ``formal/dma/plant.py``
     - the bounded task of the binding proof, its testbench
     - both
   * - ``formal/ecc/plant.py``
     - the codec proof, its testbench
     - both
   * - ``formal/hist/plant.py``
     - the histogram proof's ``prove`` task, its testbench
     - both
   * - ``dv/unit/regs/plant.py``
     - the testbench with seeds 1 and 2, the ``regs_pins`` checks, until one fails
     - any of them

A proof fails when an assertion fails in the base case or in the induction step. A testbench
fails by its own checks only, which are its FAIL line (the cycle watchdog prints one too), a
failed assertion with a nonzero exit and, in the register testbench, an ERROR line. The proof's
testbench of ``lrp_adapt`` fails by its assertions alone, so a FAIL line of too few cases does
not count there. A time-out, a crash or a build error of a copy never counts as a failure.

One configuration per frame
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The proof on ``lrp_regs`` and the proof across ``lrp_regs``, ``lrp_shot`` and ``lrp_ingress``
are described in Frame configuration proof. The second checks every shot, gate, slot, close and
histogram update of a frame against its snapshot, under commits in any cycle.

Eye safety
~~~~~~~~~~

The limiter proof is described in the sequencer's Verification section. The full-size limiter,
with dither that pushes shots into the cap, is checked by the sequencer's unit testbench.

Dump packer
~~~~~~~~~~~

``formal/compress`` proves ``lrp_out_compress`` at reduced sizes (4-bit counts, groups of four
bins in two words, two channels of two groups, 16-bit beats) by bounded model checking from
reset. The harness holds a decoder written from the format, which walks the received beats one
group per cycle. Each task checks its properties at every step up to its depth:

- ``WalkOk``: every width is the bit length of its group, every count equals the word that went
  in, every padding bit is zero, the blocks end before the beat with ``last``, and that beat is
  the trailer with the frame's length and header fields;
- ``ElementOk``: raw words pass unchanged (on a word the solver picks), ``last`` comes only on
  a frame's last element, and the header beats hold the frame information of the first word;
- ``IdleOk`` and ``ProgressOk``: ``idle_o`` is never high while an element of the frame is
  inside, and rises within two cycles of the frame's last element while both sides move;
- ``StallOk``: in a packed frame whose output is taken every cycle, the input is never held.

.. list-table:: Packer proof tasks
   :header-rows: 1

   * - task
     - depth
     - note
   * - ``bmc_walk`` (job ``lrp_out_compress``)
     - 21
     - the first packed trailer after reset comes at step 20
   * - ``cover``
     - 21
     - every cover statement reached
   * - ``bmc_elements`` (job ``lrp_out_compress_elements``)
     - 22
     -
   * - ``bmc_wide``, 128-bit beats
     - 18
     - not a default task, run by hand

The proof is bounded and covers one packed frame after reset and the raw frames around it. A
waiting first word keeps its format in the harness, and a frame's first word waits until the
decoder has walked the previous packed frame, so frames that follow one another closely are
covered by the testbench rather than the proof. With two words per group the reduced packer
takes a word every cycle; with four it would take one every second cycle, so the no-stall rule
is shown at reduced size with two words per group and at product size by ``compress_rate``.

The same properties run as concurrent assertions in ``tb_lrp_out_compress_formal``
(``compress_formal_sim`` in ``make test``). ``formal/compress/plant.py`` applies the deliberate
test bugs below to copies of the RTL, and ``make formal-bugs`` runs each against the proof task
that holds the property it breaks and against the testbench.

.. list-table:: Deliberate test bugs of the packer proof
   :header-rows: 1

   * - bug
     - proof fails
     - testbench fails
   * - ``width_short``
     - walk, step 13
     - WalkOk
   * - ``or_without_last``
     - walk, step 13
     - WalkOk
   * - ``block_unaligned``
     - walk, step 15
     - WalkOk
   * - ``stale_padding``
     - walk, step 17
     - WalkOk
   * - ``length_short``
     - walk, step 20
     - WalkOk
   * - ``header_reversed``
     - elements, step 3
     - ElementOk
   * - ``info_every_word``
     - elements, step 4
     - ElementOk
   * - ``raw_last_channel``
     - elements, step 6
     - ElementOk
   * - ``idle_queue``
     - elements, step 10
     - IdleOk

The DMA pass binding proof (see DMA pass binding) checks that each pass's iterations use the
table, format and base taken at its start. The unit test ``out_packed_load_sweep`` and the
top-level case ``top_packed_load_sweep`` check the whole path in simulation.

Mutants
-------

The mutant table (``dv/mutants/mutants.csv``) holds deliberate test bugs. Each row is one RTL
line changed by one operator from a fixed list and names the unit whose tests must catch it.
Every row but 108 lies on a line drawn with shuf. 48 of the 94 rows are in control logic.
``make mutants`` applies each row to a copy of the tree and runs every test of its unit. The
copy's RTL must first pass the elaboration check, and a row that does not is reported as not
building. A row is killed only by the test runner's failure line for one of its tests, so a
runner that cannot read its lists or write its files counts as no run, and a wall-clock time-out
is no kill. The runner fails a test on its nonzero exit or a missing PASS line, so a simulator
build error of a copy that passed the elaboration check would still count as a kill (README,
Known issues). A survivor is proved equivalent by
``make mutants-equiv`` or gets a test that kills it, and at most two rows may be waived.

The first draw took three rows per unit over the whole RTL. Each later feature adds rows over
the lines that its commits added or changed, and the rows are committed before any run. Row 108
is the one row that no draw made. No line of an assertion section, of a simulation-only or
formal-only block, or that feeds only a checker is drawn. A row leaves the table only when it
does not build or its line is gone, and a draw of the same class in the same unit replaces it.
The draws, the calls that made them and the locating of rows are given in the README of the
mutant table (Mutants, sections Drawing and Running).

.. list-table:: Mutant results
   :header-rows: 1

   * - draw
     - rows
     - killed
     - proved equivalent
     - waived
     - open
   * - whole RTL
     - 29
     - 28
     - 1
     - 0
     - 0
   * - fine-window pile-up correction
     - 9
     - 6
     - 1
     - 2
     - 0
   * - spatial filter
     - 12
     - 12
     - 0
     - 0
     - 0
   * - adaptive shot counts
     - 15
     - 13
     - 2
     - 0
     - 0
   * - pre-window read step and shared centroid weights
     - 4
     - 4
     - 0
     - 0
     - 0
   * - packed dumps
     - 10
     - 9
     - 1
     - 0
     - 0
   * - ECC on the histogram SRAM
     - 11
     - 10
     - 0
     - 0
     - 1
   * - fraction of the pre-window share
     - 1
     - 1
     - 0
     - 0
     - 0
   * - shared centroid weights for every channel
     - 2
     - 2
     - 0
     - 0
     - 0
   * - zoom binning rule of the zoom window refusal, not drawn
     - 1
     - 1
     - 0
     - 0
     - 0
   * - all
     - 94
     - 86
     - 5
     - 2
     - 1

The rows up to adaptive shot counts were run by ``make mutants`` on the RTL of commit c4abf42,
the later draws on the RTL of their feature, and every row runs again in each CI run. The ten
rows of the ranging unit were run again on the RTL with the shared weights for every channel. The
equivalent rows were proved by the script of ``make mutants-equiv``. The ECC rows were run on
version 1.5 with ``make mutants MUTANT_ARGS="--ids ..."``. Row 99 survives: it sets the reset
value of the background unit's UE flag to one, and the first beat after reset, which under the
readout's order starts a channel, overwrites it before the flag is read. The unit alone accepts
any first beat, so the prover's sequential method finds a difference, and no unit test can reach
the row without breaking the unit's input order. It is listed in ``dv/known_failures.txt`` and
the README's known issues, and it is not waived. Rows 43 and 45 of the pre-window rate unit are
waived with their reasons. Row 77 resets the round-robin pointer of the output unit's
write-address arbiter to the point stream. It changes only which stream goes first when both
offer their first burst in the same cycle after reset. The interface specification leaves that
order free at the ports, and the output unit's note now states that the histogram stream goes
first. The unit test ``out_reset_order`` checks that rule and kills the row.

Row 108 is not drawn. It changes ``&&`` to ``||`` in the rule by which profile A runs zoom
binning in ``lrp_regs_validate``, so that validation takes profile A as running zoom binning in
every INTERLEAVE commit and whenever its ZOOM bit is set. The row keeps a fault of that rule in
every CI run, and the register unit's ``zoom_window`` test kills it.

Continuous integration
----------------------

``.ci/run`` stops at once when less than 8 GB of disk is free, because a full run leaves about
6 GB of builds and a full disk shows up only as scattered build and read errors. It then
installs the Python packages that the tests import and runs ``make -j N ci`` with N the number
of cores. The ``ci`` target starts every step that gates a landing at once,
and the steps share the N job slots of make's job server.

.. list-table:: Steps of ``make ci``
   :header-rows: 1

   * - step
     - judges
     - jobs
   * - ``make coverage``
     - line, branch and cover-point coverage, from the tests that the coverage list marks
       ``run`` and every test it does not name, again in Verilator
     - a build per testbench (the top-level one on two slots where there are four or more), a
       run per test
   * - ``make test``
     - every test of the manifest in the simulator with assertions on, the sign-off run
     - one per test
   * - ``make test-four-state``
     - the top-level cases of ``dv/four_state_tests.txt`` again, unreset from the unknown state
     - one per case
   * - ``make mutants``
     - the mutants of the units in ``ci_units.txt``
     - one per mutant
   * - ``make formal``
     - every SymbiYosys job under ``formal/``
     - one per job, its tasks one after the other
   * - ``make mutants-equiv``
     - the surviving mutants listed in ``equivalent.txt``
     - one per mutant
   * - ``make lint``, ``make elab``
     - lint, and the synthesis front end's checks
     - one each

Every runner takes a slot for each job it starts and gives it back when the job ends, so all
steps together never run more than N jobs. A job that starts two processes takes two slots, and
only the Verilator build of the top-level testbench does, because the longest coverage runs wait
for it. A job that holds one slot and waits for a second loses the race for each slot that comes
free to the jobs that need one. On two cores that build held one of the two slots idle until
``make test`` had ended, so it takes two slots only where there are four or more. The proof jobs
take one slot each, because with two they did not start until the mutants had ended, 14 minutes
into the run. The runners hide the job
server from the jobs they start, because SymbiYosys would otherwise take further slots for its
own tasks. The simulator runs every test on one thread (``SIM_RUN_OPTS`` in the tools' make
include), so that a job's slot stands for the one core it keeps busy. Outside ``make -j`` a
runner counts ``JOBS`` slots of its own, so ``make test`` and the other targets also run alone.

Each runner starts its longest jobs first. The order comes from ``dv/scripts/test_times.txt``,
the seconds per test of one ``make test`` run, which ``run_tests.py`` writes as ``times.txt``
into its build folder. A test missing from the file is placed by its kind, as 120 s for a
top-level case, 60 s for a model program, 10 s for a unit test that generates vectors and 5 s
for any other test. Mutants are ordered by the summed time of their unit's tests. Without this
order the longest top-level cases, which stand last in the manifest, started last. Nothing is
kept from one CI run to the next.

Each step writes its output to ``build/ci/STEP.log`` and its exit status, times and the CPU
time of its processes (the shell's ``times``) to ``build/ci/STEP.status``. The runners also write
each job's CPU time beside its wall time into their ``times.txt``, from the resource use of the
job's process tree, because the CPU time depends far less on the load of the machine than the
wall time does. It is not free of it: one proof task took up to twice the CPU time on a loaded
machine (see Proofs). ``dv/scripts/ci_report.py`` prints the logs in the order of
``CI_STEPS``, then a table of each step's exit status, start, duration, CPU time and counts, a line
``FAILED step NAME`` for each step that failed, and last the line ``N passed, N failed``. The
counts are the sums of the steps' closing lines. A step that fails without counting a failure
(lint, the elaboration check, a coverage figure under its target, a crash) or that never ends
adds one failure, and any failed step fails the run.

Known failures
~~~~~~~~~~~~~~

A test that fails on the current design, and a mutant row that survives without a proof, is
listed in ``dv/known_failures.txt`` and in the README's known issues. Each line gives the name
(``mutant_ID`` for a row), the builds it fails in and the reason. A listed failure is reported
and counted as failed, and it leaves the step passing only in the builds that its line names.
In every other build the same test gates as any other.

.. list-table:: Builds of the known-failure list
   :header-rows: 1

   * - build
     - runners that read it
     - a listed entry
   * - ``simulator``
     - ``make test``, ``make test-unit``, ``make test-four-state`` and
       ``make test-four-state-full`` (``run_tests.py``), and the mutant runner
     - fails without failing the run. The mutant runner leaves the test out of those that may
       kill a mutant, because it fails on the product in the same simulator.
   * - ``verilator``
     - ``make coverage`` and ``make coverage-select``
     - fails without failing the target, and the selection always runs the test
   * - ``mutants``
     - ``make mutants``, for ``mutant_ID`` lines only
     - survives without failing the target

A test that fails in more than one build names them separated by commas
(``simulator,verilator``). Every runner reads and checks the whole list before it starts a job,
and the run fails on a line without a name, builds and a reason, on a build that no runner
knows, on a mutant row with a build other than ``mutants`` and on a test with ``mutants``.
``run_tests.py``, ``coverage.py``, ``coverage_select.py`` and ``run_mutants.py`` take another
list with ``--known``.

What runs more than once
~~~~~~~~~~~~~~~~~~~~~~~~

- Every test that starts a simulator runs in the simulator (``make test``), the sign-off run
  with four-state values and the simulator's assertions. Only the tests of the coverage list
  marked ``run``, and the tests that the list does not name, run again in Verilator (``make
  coverage``, see Test selection). The chosen tests reach exactly the covered lines, branches
  and cover points of a run of every test on the tree the list was made from, so a skipped case
  would give coverage nothing that the chosen ones do not. A failure in either run fails CI.
- The cases of ``dv/four_state_tests.txt`` run a third time in ``make test-four-state``, unreset
  from the unknown state with their first reset late. The case is the same, but its start is
  not, so it is a check of its own (see What leaves CI).
- The four tests that start no simulator run only in ``make test`` (see Coverage).
- The model generates each top-level case once in each run that runs it. One generation took
  2.7 s of CPU against 30 s to 6 minutes for the run, so the runs do not share it.
- The simulator compiles the top-level testbench again for every case, about 10 s of CPU on one
  thread. With the simulator's compile cache in one folder, the third of three runs of
  ``top_two_echoes`` in a row took 7.6 s of CPU against 17 s without it. Four runs started
  together did not use the entry, and on a loaded machine the simulator marked the entry slow
  and compiled again (27, 33 and 29 s in three runs in a row). We do not use the cache, because
  its gain depends on the order and the load of the runs.

Run time
~~~~~~~~

CI's time is set by the CPU time of all its jobs, because the steps share the cores, so we give
the CPU time of each step beside its wall time. A clean-clone ``.ci/run`` of commit efae812, with
an empty HOME, took 2,657 s on 8 otherwise idle cores, with coverage (2,642 s), ``make test``
(2,579 s) and the four-state run (2,470 s) side by side. On 2 cores (``taskset -c 0,1``, so that
``nproc`` gives 2) the same tree with the CPU record added (9de2876) had ended 30 of the 211
tests of ``make test`` after 31 minutes, and coverage had built no testbench: its top-level build
held one of the two slots and waited for the second until ``make test`` would end. We stopped
that run.

The largest items of that tree, measured on cores of their own:

- the four-state run repeated all 79 top-level cases, about as much CPU as their first run;
- the coverage builds took 3,765 s of CPU, of which the register testbench took 1,470 s and the
  DMA testbench 896 s, each mostly gcc on one large file at -Os;
- the checker took about half of an event-heavy case (82 s of ``top_range_fine_4``, 64 s of
  ``top_spatial_flags``), most of it in per-event Python;
- the proofs took 2,622 s of solver CPU over 15 tasks.

The changes, each of which leaves every check in place:

- the four-state run in CI takes the cases of ``dv/four_state_tests.txt`` (see What leaves CI);
- the coverage build of the top-level testbench takes two slots only where there are four;
- the register and DMA testbenches are built for coverage unoptimized (300 s and 612 s of CPU)
  and the other unit testbenches at -O1. The optimization level of the C++ changes no count of
  the model that Verilator writes, but we have not compared the counts of two builds;
- the model bins a frame's events, parses the shots file and attributes lane events with array
  operations, which took the checker of ten reference cases from 261 s to 123 s of CPU with
  byte-identical output;
- the mutant runner puts first the test that caught each mutant in the recorded run
  (``dv/mutants/caught_by.txt``), which changes no verdict.

.. list-table:: One clean-clone ``.ci/run`` of version 1.4 (4731c96) on 8 idle cores, empty HOME
   :header-rows: 1

   * - step
     - wall time
     - CPU time
     - passed, failed
   * - ``make coverage``
     - 2,561 s
     - 6,692 s
     - 146, 1
   * - ``make test``
     - 2,542 s
     - 8,449 s
     - 215, 0
   * - ``make mutants``
     - 1,198 s
     - 1,503 s
     - 68, 0
   * - ``make formal``
     - 1,100 s
     - 2,099 s
     - 9, 0
   * - ``make test-four-state``
     - 517 s
     - 880 s
     - 11, 0
   * - ``make mutants-equiv``, ``make lint``, ``make elab``
     - 89 s, 46 s, 2 s
     - 97 s, 30 s, 1 s
     - 5, 0 and passed

The run took 2,565 s in all and failed on ``out_load_race`` in Verilator (since fixed, see
Differences from the simulator runs). Its CPU time of 19,753 s meant that a run on 2 cores would
need at least 165 minutes, past CI's limit of 120 minutes there.

The second round of changes, again with every check in place:

- the simulator runs each test on one thread. Its own threads gave the same case about half
  again as much CPU for little gain in wall time (``top_range_fine_4`` 160 s against 97 s of CPU,
  96 s against 69 s of wall time on an idle machine);
- the coverage list was made again after packed dumps, so coverage runs 15 of the 96 top-level
  cases in Verilator (see Test selection), where it ran every case added since version 1.3;
- the covers of the DMA burst proof run on Yices (see Proofs);
- the compile cache of the simulator was tried and is not used (see What runs more than once).

.. list-table:: CPU time of each step, in seconds
   :header-rows: 1

   * - step
     - 4731c96, 8 cores
     - 3ebed9d, 2 cores
     - f1d4854, 2 cores
   * - ``make test``
     - 8,449
     - 4,663
     - 4,109
   * - ``make coverage``
     - 6,692
     - not run
     - 3,082
   * - ``make formal``
     - 2,099
     - 1,328
     - 714
   * - ``make mutants``
     - 1,503
     - 734
     - 434
   * - ``make test-four-state``
     - 880
     - 339
     - 249
   * - ``make mutants-equiv``, ``make lint``, ``make elab``
     - 128
     - 75
     - 52
   * - all
     - 19,753
     - 7,139 without coverage
     - 8,639

The run of 3ebed9d on 2 cores (``taskset -c 0,1``, empty HOME, other work kept off those two
cores) took 3,613 s without coverage, whose first build refused the simulator's thread options
(since mended). The run of f1d4854 on 2 cores, the same way, took 4,391 s (73 minutes) and
8,639 s of CPU, within the target of 90 minutes. Beside it, on the other six cores
(``taskset -c 2-7``), a second clean clone of the same commit took 1,802 s (30 minutes) and
10,269 s of CPU, so the same work took more CPU with six jobs at a time than with two. Both
failed one step, coverage, on the exclusion of the ``AGE_HIGHER`` increment, which
``dma_bind_formal_sim`` reaches (see Exclusions). Every test passed in both, and the coverage report of both runs passes without that exclusion, which the
next commit removed. No run on 8 idle cores was made of this tree by hand, because the machine
held the 2-core run. The CI run of the landing that followed (c151225, the same steps) passed in
1,222 s (20 minutes) on that machine's 8 cores, which is within the target of about 30 minutes.
That figure is the CI record of the landing and comes without a CPU time.

Version 1.5 adds the ECC tests, the row code proof and the rewritten histogram proof. A clean
clone of d0f9e31 with an empty HOME took 1,975 s (33 minutes) on the machine's 6 cores and
11,758 s of CPU: ``make test`` 4,620 s, coverage 4,855 s, proofs 1,053 s, mutants 781 s, the
four-state run 376 s, the mutant proofs 50 s and lint and elab 22 s. That CPU time needs at least
98 minutes on 2 cores, so the 2-core target is missed by this version, and no 2-core run was
made. An earlier clean-clone run of the same tree without the last fixes failed on a Yices trial
of the row code proof that had been committed by mistake (since removed), on the cover point of
an armed ANY_ROW injection (now hit by ``top_ecc_inject``) and on ``out_random_seed1`` in the
Verilator build (a testbench fault, since mended).

With the review's fixes and the coverage list made again on version 1.5, a clean clone of
7abf163 with an empty HOME took 2,647 s (44 minutes) on 8 cores with nothing else running, and
14,537 s of CPU: ``make test`` 6,313 s, coverage 4,915 s, proofs 1,607 s, mutants 1,043 s, the
four-state run 593 s, the mutant proofs 40 s and lint and elab 26 s. It passed, with mutant 99
as the one listed failure. ``make test`` was the longest step in wall time. Each test of
``make coverage`` now has an hour of wall time, because ``top_ambient_wide_gate_long`` took
1,675 s in the coverage build of an earlier run on a loaded machine, within 125 s of the old
30-minute limit. Another run failed in coverage on a second test besides the then-listed
``out_random_seed1``, and the part of its log that we have does not name it. That case is the
likely one, but this was not shown. Both CI targets were missed by that tree.

With the shared centroid weights for every echo and ``top_range_fine_few_shots``, a clean clone of
5083dbe with an empty HOME took 1,553 s (26 minutes) on 8 cores, which two gate-level cases
shared for the run's first 12 minutes, and 11,411 s of CPU: ``make test`` 4,646 s, coverage
4,689 s, proofs 940 s, mutants 699 s, the four-state run 389 s, the mutant proofs 30 s and lint
16 s. It passed, with mutant 99 as the one listed failure. The 8-core target is met by this run,
and the 2-core target, which needs at least 95 minutes for this CPU, is missed.

With the tests of the zoom window refusal's scope, a clean clone of df8cc7f with an empty HOME
took 1,758 s (29 minutes) on 8 cores, idle but for the run, and 13,948 s of CPU: ``make test``
6,000 s, coverage 5,465 s, proofs 1,093 s, mutants 844 s, the four-state run 486 s, the mutant
proofs 39 s and lint and elab 21 s. It passed, with mutant 99 as the one listed failure, and
coverage was 1,818 of 1,822 lines, 2,139 of 2,142 branches and 134 of 134 cover points. The
8-core target is met, and the 2-core target, which needs at least 116 minutes for this CPU time,
is missed.
