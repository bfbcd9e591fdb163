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
- a testbench does not build (the others still run, and the report is written),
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

The figures below come from one run of ``make coverage`` with the 97-test manifest. The target
failed there for one reason: the testbench of the configuration proof (``tb_lrp_cfg_formal``)
does not build against the present ports of ``lrp_regs``, so ``cfg_formal_sim`` ran no
stimulus. ``top_dma_load_running`` failed in the checker, as its known issue says, after its
simulation had written its data. Every other test passed, and every one of the 55 cover points
was hit.

.. list-table:: Coverage of the RTL
   :header-rows: 1

   * - Scope
     - Lines
     - Branches
   * - All RTL files
     - 1,237 of 1,239 (99.8%)
     - 1,485 of 1,486 (99.9%)
   * - ``lrp_peak_threshold``
     - 22 of 24 (91.7%)
     - 51 of 51
   * - ``lrp_ingress``
     - 15 of 15
     - 29 of 30 (96.7%)
   * - Every other file
     - 100%
     - 100%

The three uncovered points are saturation arms.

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

The table was measured with the 70-test manifest. The 97-test manifest, with its 35 top-level
cases, we ran only with two jobs (``make coverage JOBS=2``) on a shared machine (a load average
of about 8 on 8 cores). With every build up to date it took 743 s, and the tests took 1,452 s of
simulation in all. Its fifteen builds took 763 s one after another, the longest being the out
unit testbench (370 s). On 8 cores we therefore expect about 250 s of tests and a clean run of
about 650 s. This is an estimate, not a measurement.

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

With two jobs (``make test-four-state JOBS=2``) on a shared machine, the 35 cases took 6 minutes
of wall time (364 s). 34 passed, and ``top_dma_load_running`` failed as its known issue says.
