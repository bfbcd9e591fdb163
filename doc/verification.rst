Verification
============

Coverage
--------

We measure line and branch coverage of the RTL with Verilator, because the simulator measures
none. ``make coverage`` builds once every testbench that the test manifest (``dv/tests.txt``)
uses, with line coverage, user coverage and assertions on, and runs every test of the manifest
with its own vector generation and plusargs. The script ``dv/scripts/coverage.py`` stands in for
the simulator. ``SIM`` and the top-level runner's ``SIM_CMD`` both call it, and it starts the
Verilator build of the named testbench with the test's seed and plusargs. The data of all runs
is merged with ``verilator_coverage --write`` and reported per RTL file and in total.

The target fails when any of the following holds:

- line or branch coverage of the whole RTL is below 90%,
- a test that is not listed as a known issue (``dv/known_failures.txt``) fails, or simulates
  and writes no coverage data,
- an exclusion does not match exactly one source line and at least one point, or an excluded
  point was reached,
- the design and testbenches hold no cover point, or a cover point was never hit,
- our totals differ from ``verilator_coverage --report summary`` on the same data.

The table of every file, the uncovered points with their source text, the exclusions and
annotated sources are written to ``build/coverage``. After an edit of the exclusions,
``--report-only`` repeats the report from the data of the last run.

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

Exclusions
~~~~~~~~~~

Exclusions are kept in ``dv/coverage_exclusions.txt``, one line each, giving the file, the kind
of point, text found on exactly one line of the file and the reason. Because the line is found by
its text, edits elsewhere in the file do not move an exclusion. Seven points are excluded:

- four ``default`` arms of state machines, which no state reached from reset enters,
- the failing arm of the simulation-only order check in ``lrp_peak_list``,
- the ``AGE_HIGHER`` increment in ``lrp_out_agu``, which the interface specification rules out
  (Address generation efficiency) and the out unit tests check to stay at zero,
- the ``if`` arm of a function in ``lrp_out_modseq`` whose body is a ``return``. Verilator 5.052
  keeps the count of such an arm at zero even when it runs.

Results
~~~~~~~

The figures below come from one run of ``make coverage`` with the 78-test manifest, which
passed. Three tests failed there, all listed as known issues. ``out_throughput_short_rows``
stopped with an error, so its stimulus is not included. ``top_range_accuracy`` and
``top_dma_load_running`` failed in the checker after their simulations had written their data.
Every one of the 55 cover points was hit.

.. list-table:: Coverage of the RTL
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - All RTL files
     - 871 of 926 (94.1%)
     - 1,105 of 1,163 (95.0%)
   * - ``lrp_log2_table``
     - 206 of 261 (78.9%)
     - 201 of 256 (78.5%)
   * - ``lrp_bgest_ambient``
     - 28 of 28
     - 49 of 51 (96.1%)
   * - ``lrp_ingress``
     - 15 of 15
     - 29 of 30 (96.7%)
   * - Every other file
     - 100%
     - 100%

The uncovered points fall into three groups.

- The logarithm table is the largest gap. Its 55 entries with an odd index from 145 to 253 are
  never read, because such an index needs a count from 401 to 511 or a larger count with
  matching bits. The pile-up correction unit vectors use 400 shots per frame, and their one
  frame at the largest shot count has live and escape counts just below 65,536. Frames of 401
  to 1,023 shots in those vectors, or a sweep of the ``lrp_log2`` input, would read them.
- Saturation arms. The out-of-window counter of ``lrp_ingress`` saturates only after 2^24 events
  of one channel in one frame, more than four million cycles of events, and no test is that long.
  The ambient result of ``lrp_bgest_ambient`` saturates only when the out-of-window count over a
  short uncovered span exceeds the largest ambient value, which the unit vectors never produce.
- Window geometry. ``lrp_bgest_ambient`` never sees both zoom windows end after the gate end, so
  the clip of their common part to the gate is not exercised. The unit vectors need such a zoom
  frame.

The beat that ``lrp_out_pack`` holds while the burst stage refuses it is reached by
``top_held_frames``, whose memory accepts write data on 30% of cycles.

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
   * - one bin per reason code, 0 to 10
     - ``COMMIT_STATUS`` is read after a commit and shows that reason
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

The refused last slot needs the slot times. The monitor computes them from the dither LFSR of
the interface specification (Slots and dither), advanced once per slot of every frame since
reset, with each frame's profile and its observed boundary. When a frame's profile is unknown the
schedule stops until the next reset, and a full frame whose last trigger misses the computed
last slot is printed and stops it too. A burst belongs to the histogram stream when its address
lies on the histogram base's side of the point base, which holds for the cases that enable both
streams.

The modifier and swap bins are reached by loads made while no frame is in flight. A load that
lands between a frame's boundary and its pass start is left out on purpose. The interface
specification activates it at that pass start (Loading), while the reference model applies it
from the next boundary (its README lists the choice), so such a case would fail on the model.

Start markers
~~~~~~~~~~~~~

The TDC model of the top-level testbench drops or moves a shot's own start marker when the
case says so, with a ``D`` line (dropped) or a ``P n`` line (marker at trigger plus n cycles)
after the shot's events in ``shots.txt``. An ``M`` line adds a marker of its own, which is how a
stray marker between shots is made. ``top_start_markers`` drops two markers, moves one late
inside the SPAD window, one after the shot's close and one early, and adds a marker between two
shots. The checker replays the same markers through the model's attribution and compares
``LF_MISSED``, ``STRAY_MARKERS``, ``UNATTRIBUTED``, the trailer flag and the interrupt with it.

Run time
~~~~~~~~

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

The table was measured with the 70-test manifest. With the 78-test manifest we ran only with
two jobs (``make coverage JOBS=2``) on a machine loaded to about 24 on 8 cores. With every build
up to date the run took 597 s, of which 592 s were tests. A run that had to make ten of the
fourteen builds took 1,278 s, 697 s of them builds. The eight top-level cases added with the
cover points take 238 s of the 1,171 s of test time, so we expect about 40 s more than the table
on 8 cores and about 120 s more on 2. These two figures are estimates, not measurements.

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
asserts that every output is known. The payload of the point stream, of the write address and of the
write data is checked only while its valid is high, because the interface specification
constrains payload only under valid and the RTL leaves those registers unreset. A version of
the check that also covered idle payload failed on each of the four cases it was run on, from
the first cycle after reset, with ``m_axis_tdata_o``, ``m_axis_tlast_o`` and the write data,
strobes and ``wlast`` unknown. This also shows that the assertion fires.

On a run with two jobs (``make test-four-state JOBS=2``), on a machine loaded to about 24 on 8
cores, the 27 cases took 715 s of simulation and 6 minutes of wall time. 25 passed, and
``top_range_accuracy`` and ``top_dma_load_running`` failed as their known issues say.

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
