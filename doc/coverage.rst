Coverage
========

We measure code coverage with Verilator on the same cocotb suites that
``make test`` runs. Every cocotb module of the selected builds is built with
``--coverage-line --coverage-user``, each run writes its own ``coverage.dat``,
and ``verilator_coverage`` merges them, one report per build. The goal is 90%
of the lines and 90% of the branches of ``rtl/core`` and ``rtl/lib`` on each
build, every exclusion with a written reason, and every cover point of the
checkers hit. Which test is meant to reach each cover point is given in the
Verification plan.

Running it
----------

``make test COVERAGE=1`` builds the models with coverage under
``build/coverage/sim``, apart from the models of ``make test``, because the
model key of the runner does not include the build options. It runs every
module, judges the tests as ``make test`` does, and writes one list of data
files per build. ``make coverage RERUN=0`` then runs
``dv/coverage/report.py`` on those lists. ``make coverage`` alone runs the
suites with coverage first. CI uses the first pair, so the suite runs once.
``TEST_ARGS`` is passed on to the runner as for ``make test`` (on a shared
machine we use ``TEST_ARGS="--jobs 2 --parallel 2"``).

==========================================  ==============================================
output (per build)                          contents
==========================================  ==============================================
``build/coverage/<build>/summary.txt``      line and branch figures per file, exclusions,
                                            largest uncovered areas, cover points with the
                                            test modules that hit them
``build/coverage/<build>/annotated/``       every source with the count of each point
``build/coverage/<build>/merged.dat``       the merged data, for ``verilator_coverage``
``build/coverage/<build>/merged.info``      the same data in lcov format
==========================================  ==============================================

A failing test does not stop the report, because ``make test`` judges the
tests, and the run still leaves its data. The report fails for a build when
any of these holds:

- ``verilator_coverage`` is not on the path, or rejects one of its commands.
- The build's list of data files is missing, or a cocotb run left no data
  file, for example after a timeout or a failed build.
- The summary of ``verilator_coverage`` cannot be read, or its line and branch
  totals differ from the records of the merged file.
- A source was edited after its model was built. The annotation and the
  exclusions read today's sources, so they would point at the wrong lines.
- An exclusion matches no point, or an excluded point was hit.
- A file of the build's list that holds procedural code has no points.
- Lines or branches of ``rtl/core`` and ``rtl/lib`` are below 90%.
- A cover property or covergroup bin is not hit and not excluded.

What is counted
---------------

Verilator puts a line point on every procedural block and on each arm of an
``if``, ``else if`` and ``case``. Branch points sit on both sides of a final
``if``/``else`` and of every conditional operator, also in continuous
assignments. The report counts each point once per source location, and a
point is hit when any instance in any run reached it. A file made only of
instances and plain assignments has no points (``rsl_ingress.sv``).

Verilator 5.052 never counts an ``if`` or ``case`` arm that ends in
``return`` inside a function, although the function's own block shows the
calls. Such arms show as uncovered until the function assigns its result
instead of returning it.

Cover points are the ``cover property`` statements of the checkers and the
bins of their covergroups. The report reads both from the data file, because a
covergroup's ``get_coverage()`` returns 0 under Verilator. Verilator writes one
record per source location for a cover property and one per bin for a
covergroup, each summed over instances, so a case that must be seen on every
channel or lane is a covergroup bin per channel or lane. The summary names the
test modules whose data hit each point.

Toggle coverage is left out. On the small ``rsl_top`` it doubled the generated
C++ (3.6 to 7.5 MB), made each data file about 40 times larger (0.13 to 5 MB)
and slowed the runs by 10 to 45%, and no goal depends on it.

Exclusions
----------

``dv/coverage/exclusions.txt`` holds one exclusion a line: a file pattern, the
source text of the point and the reason, separated by ``" | "``. The text is
matched against the lines that the point stands for, joined with single
spaces, so an exclusion follows its code when lines move and fails loudly when
the code is rewritten. For a cover point the text is matched against its name
(the label of a cover property, or ``covergroup.coverpoint.bin``). A file
pattern that starts with ``small:`` or ``large:`` applies to that build only.
For example, the first line below removes the default arm of the read-side
state register, and the second a pair-mode bin on the small build, which has
no pair mode::

   rtl/core/rsl_ingress_rd.sv | default: begin state_q <= RD_FLUSH; | Read-side state register, five states in three bits, all named in the case.
   small: rtl/check/rsl_top_chk.sv | cg_drop.cp_mode.pair | The small build has no pair mode.

A point may be excluded only when it cannot be reached or is not design logic.
Code that is merely hard to reach gets a test instead. The exclusions today
are the default arms of state registers whose case names every declared state,
the default arm of the taper table, which names all 512 addresses, and the
constant function ``slot_mask`` of the register block, which runs only during
elaboration.

Results
-------

The figures below come from one run of ``bash .ci/run`` on a fresh clone,
with an empty HOME, at seed 1: ``make test COVERAGE=1`` on both builds and
then ``make coverage RERUN=0``. All 724 tests passed, 2 listed known issues
failed as listed, and 24 were skipped by their modules (tests of the other
build, and the ``RSL_LONG=1`` runs). The small build merged 83 runs and the
large build 88. Paths are relative to ``rtl/``.

==================================  ============  ======  ============  ======  ============  ======  ============  ======
file                                small lines   %       branches      %       large lines   %       branches      %
==================================  ============  ======  ============  ======  ============  ======  ============  ======
``core/rsl_align_fsm.sv``           55/55         100.0   112/114       98.2    55/55         100.0   112/114       98.2
``core/rsl_align_setup.sv``         11/11         100.0   30/30         100.0   11/11         100.0   30/30         100.0
``core/rsl_apb_config.sv``          21/21         100.0   34/34         100.0   21/21         100.0   34/34         100.0
``core/rsl_apb_regs.sv``            49/49         100.0   36/36         100.0   49/49         100.0   36/36         100.0
``core/rsl_cal_apply.sv``           21/24         87.5    60/64         93.8    21/24         87.5    60/64         93.8
``core/rsl_cal_gears.sv``           8/8           100.0   18/18         100.0   8/8           100.0   17/18         94.4
``core/rsl_cal_mult.sv``            3/3           100.0   2/2           100.0   3/3           100.0   2/2           100.0
``core/rsl_cal_sequencer.sv``       35/35         100.0   121/126       96.0    35/35         100.0   123/126       97.6
``core/rsl_cal_skew.sv``            17/17         100.0   62/62         100.0   17/17         100.0   62/62         100.0
``core/rsl_cal_stop.sv``            37/37         100.0   34/34         100.0   37/37         100.0   34/34         100.0
``core/rsl_cal_update.sv``          49/50         98.0    68/68         100.0   49/50         98.0    68/68         100.0
``core/rsl_cal_wide.sv``            12/12         100.0   18/18         100.0   12/12         100.0   18/18         100.0
``core/rsl_corr_lane.sv``           10/10         100.0   10/10         100.0   10/10         100.0   10/10         100.0
``core/rsl_correction.sv``          8/8           100.0   14/14         100.0   8/8           100.0   14/14         100.0
``core/rsl_framer.sv``              4/4           100.0   8/8           100.0   5/5           100.0   20/20         100.0
``core/rsl_ingress.sv``             0/0           -       0/0           -       0/0           -       0/0           -
``core/rsl_ingress_rd.sv``          32/33         97.0    51/52         98.1    32/33         97.0    51/52         98.1
``core/rsl_ingress_wr.sv``          27/27         100.0   46/46         100.0   27/27         100.0   46/46         100.0
``core/rsl_irq_reg.sv``             3/3           100.0   6/6           100.0   3/3           100.0   6/6           100.0
``core/rsl_qualifier.sv``           49/50         98.0    105/106       99.1    49/50         98.0    105/106       99.1
``core/rsl_reg_counter.sv``         3/3           100.0   2/2           100.0   3/3           100.0   2/2           100.0
``core/rsl_skew_monitor.sv``        8/8           100.0   23/24         95.8    8/8           100.0   23/24         95.8
``core/rsl_stats_acc.sv``           4/4           100.0   10/10         100.0   4/4           100.0   10/10         100.0
``core/rsl_stats_drift.sv``         18/20         90.0    52/52         100.0   18/20         90.0    52/52         100.0
``core/rsl_stats_engine.sv``        27/28         96.4    39/40         97.5    27/28         96.4    40/40         100.0
``core/rsl_stats_lane.sv``          11/11         100.0   40/40         100.0   11/11         100.0   40/40         100.0
``core/rsl_stats_ramp.sv``          4/4           100.0   12/12         100.0   4/4           100.0   12/12         100.0
``core/rsl_stats_window.sv``        17/18         94.4    26/26         100.0   17/18         94.4    26/26         100.0
``core/rsl_sysref_capture.sv``      19/19         100.0   22/22         100.0   19/19         100.0   22/22         100.0
``core/rsl_taper_rom.sv``           514/514       100.0   2/2           100.0   514/514       100.0   2/2           100.0
``core/rsl_timebase.sv``            22/22         100.0   6/6           100.0   22/22         100.0   6/6           100.0
``core/rsl_top.sv``                 1/1           100.0   8/8           100.0   1/1           100.0   8/8           100.0
``core/rsl_trim_ctrl.sv``           49/49         100.0   45/46         97.8    49/49         100.0   45/46         97.8
``lib/rsl_dc_ram.sv``               1/1           100.0   2/2           100.0   1/1           100.0   2/2           100.0
``lib/rsl_mult.sv``                 2/2           100.0   4/4           100.0   2/2           100.0   4/4           100.0
``lib/rsl_sync.sv``                 1/1           100.0   2/2           100.0   1/1           100.0   2/2           100.0
total                               1152/1162     99.1    1130/1146     98.6    1153/1163     99.1    1144/1158     98.8
==================================  ============  ======  ============  ======  ============  ======  ============  ======

Both builds meet the line and branch goal, with 99.1% and 98.6% on the small
build and 99.1% and 98.8% on the large build. Note that the generated taper
table holds about half of the line points. The small build hits all 95 of
its cover points, with the pair-mode points excluded, and the large build
all 113 of its own. The small build's pair-mode branch of the sequencer is
now reached by the sequencer unit test
(``test_cal_sequencer.pair_change_during_update``), whose bench drives the
pair mode on four lanes.

Open gaps
---------

The largest uncovered areas of the run above are listed below with the test
that would reach each. Line numbers are those of that run.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - where
     - what is not reached
     - test that would reach it
   * - ``rsl_cal_sequencer.sv`` 661 to 662 (small build)
     - A pair-mode change while a window is requested or runs.
     - A pair change in the sequencer unit test timed inside a window
       request.
   * - ``rsl_cal_update.sv`` 457 to 459
     - An update round for the skew quantity alone.
     - Adjacent window with the offset and gain updates disabled.
   * - ``rsl_ingress_rd.sv`` 234 to 236
     - The write side stopping while the read side resumes after a flush.
     - Ingress unit test with an ADC reset at the end of a flush.
   * - ``rsl_qualifier.sv`` 158 to 159
     - The signed top chunk in the function that splits a multiplicand.
       Every tone test reads that chunk, so this may be a function arm
       that Verilator does not count, like the ``return`` arms below. We
       have not checked which.
     - none named yet
   * - ``rsl_qualifier.sv`` 534 to 535
     - The qualifier waiting for the drift unit after a set's band test.
     - None in normal timing, because the qualifier outlasts the drift
       test. A qualifier unit bench with a slowed drift flag would reach it.
   * - ``rsl_stats_drift.sv`` 335 to 336
     - A drift test with Q of zero (no power) but a nonzero spread.
     - Statistics unit test with one sub-ADC turning and the others silent.
   * - ``rsl_stats_window.sv`` 116 to 117
     - A beat missing while a window runs, seen by the window unit itself.
     - Statistics unit test that drops one beat mid-window on that path.
   * - ``rsl_trim_ctrl.sv`` 63 to 64
     - A trim acknowledge timeout of zero.
     - One directed case in the trim unit test.
   * - ``rsl_align_fsm.sv`` 336 and 578 (large build)
     - N = 1 in periodic mode and the state timer at its saturation value.
     - Alignment with ALIGN_CTRL.N = 1 and a state held past the timer
       range.

The three ``return`` arms in ``rsl_cal_apply.sv`` (89 to 91) are reached but
not counted by Verilator.
