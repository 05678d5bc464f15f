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

The figures below come from one run of ``bash .ci/run`` on a fresh clone of
commit 06edbb4, with an empty HOME, at seed 1: ``make test COVERAGE=1`` on
both builds and then ``make coverage RERUN=0``. The commits after it add
tests, take the write side's frame step into a flop and give the rule
engine's prep accumulators a negated copy of each pick. A later run of
``bash .ci/run`` on commit 69ffb88, with those changes, gave the same
percentages (small 1,431 of 1,486 lines and 1,542 of 1,584 branches, large
1,463 of 1,488 lines and 1,576 of 1,600 branches) and the same cover points,
with 1,028 tests passed and 43 known. 1,026 tests passed, 41
listed known issues failed as listed, none of them passed, and 46 were skipped
by their modules (tests of the other build, and the ``RSL_LONG=1`` runs). The
small build merged 112 runs and the large build 106. Paths are relative to
``rtl/``.

====================================  ============  ======  ============  ======  ============  ======  ============  ======
file                                  small lines   %       branches      %       large lines   %       branches      %
====================================  ============  ======  ============  ======  ============  ======  ============  ======
``core/rsl_align_fsm.sv``             55/55         100.0   116/116       100.0   55/55         100.0   115/116       99.1
``core/rsl_align_setup.sv``           11/11         100.0   30/30         100.0   11/11         100.0   30/30         100.0
``core/rsl_apb_config.sv``            24/24         100.0   36/36         100.0   24/24         100.0   36/36         100.0
``core/rsl_apb_regs.sv``              49/49         100.0   34/34         100.0   49/49         100.0   34/34         100.0
``core/rsl_cal_apply.sv``             22/26         84.6    68/72         94.4    22/26         84.6    68/72         94.4
``core/rsl_cal_bandwidth.sv``         6/6           100.0   12/12         100.0   6/6           100.0   12/12         100.0
``core/rsl_cal_bw_back.sv``           33/33         100.0   46/46         100.0   33/33         100.0   46/46         100.0
``core/rsl_cal_bw_direction.sv``      8/14          57.1    9/12          75.0    14/14         100.0   12/12         100.0
``core/rsl_cal_bw_front.sv``          49/49         100.0   163/164       99.4    49/49         100.0   163/164       99.4
``core/rsl_cal_bw_jobs.sv``           10/20         50.0    10/14         71.4    10/20         50.0    10/14         71.4
``core/rsl_cal_bw_operands.sv``       55/70         78.6    30/42         71.4    70/70         100.0   37/42         88.1
``core/rsl_cal_bw_prep.sv``           4/4           100.0   2/2           100.0   4/4           100.0   2/2           100.0
``core/rsl_cal_bw_turns.sv``          35/45         77.8    29/34         85.3    45/45         100.0   34/34         100.0
``core/rsl_cal_gears.sv``             8/8           100.0   20/20         100.0   8/8           100.0   19/20         95.0
``core/rsl_cal_lags.sv``              6/6           100.0   6/6           100.0   6/6           100.0   6/6           100.0
``core/rsl_cal_mult.sv``              3/3           100.0   2/2           100.0   3/3           100.0   2/2           100.0
``core/rsl_cal_sequencer.sv``         41/44         93.2    70/76         92.1    41/44         93.2    72/76         94.7
``core/rsl_cal_sets.sv``              18/18         100.0   60/60         100.0   18/18         100.0   60/60         100.0
``core/rsl_cal_share.sv``             0/0           -       20/20         100.0   0/0           -       20/20         100.0
``core/rsl_cal_skew.sv``              17/17         100.0   62/62         100.0   17/17         100.0   62/62         100.0
``core/rsl_cal_stop.sv``              37/37         100.0   34/34         100.0   37/37         100.0   34/34         100.0
``core/rsl_cal_update.sv``            54/55         98.2    74/74         100.0   54/55         98.2    74/74         100.0
``core/rsl_cal_wide.sv``              12/12         100.0   18/18         100.0   12/12         100.0   18/18         100.0
``core/rsl_corr_lane.sv``             19/19         100.0   16/16         100.0   19/19         100.0   16/16         100.0
``core/rsl_correction.sv``            19/19         100.0   39/42         92.9    21/21         100.0   46/46         100.0
``core/rsl_framer.sv``                4/4           100.0   8/8           100.0   4/4           100.0   20/20         100.0
``core/rsl_ingress.sv``               0/0           -       0/0           -       0/0           -       0/0           -
``core/rsl_ingress_rd.sv``            32/33         97.0    53/54         98.1    32/33         97.0    53/54         98.1
``core/rsl_ingress_wr.sv``            27/27         100.0   46/46         100.0   27/27         100.0   46/46         100.0
``core/rsl_irq_reg.sv``               3/3           100.0   6/6           100.0   3/3           100.0   6/6           100.0
``core/rsl_qualifier.sv``             49/50         98.0    105/106       99.1    49/50         98.0    105/106       99.1
``core/rsl_reg_counter.sv``           3/3           100.0   2/2           100.0   3/3           100.0   2/2           100.0
``core/rsl_skew_monitor.sv``          8/8           100.0   23/24         95.8    8/8           100.0   23/24         95.8
``core/rsl_stats_acc.sv``             4/4           100.0   10/10         100.0   4/4           100.0   10/10         100.0
``core/rsl_stats_drift.sv``           18/20         90.0    52/52         100.0   18/20         90.0    52/52         100.0
``core/rsl_stats_engine.sv``          37/38         97.4    48/48         100.0   36/38         94.7    48/48         100.0
``core/rsl_stats_lane.sv``            12/12         100.0   42/42         100.0   12/12         100.0   42/42         100.0
``core/rsl_stats_ramp.sv``            4/4           100.0   12/12         100.0   4/4           100.0   12/12         100.0
``core/rsl_stats_window.sv``          17/18         94.4    28/28         100.0   17/18         94.4    28/28         100.0
``core/rsl_sysref_capture.sv``        19/19         100.0   22/22         100.0   19/19         100.0   22/22         100.0
``core/rsl_taper_rom.sv``             514/514       100.0   2/2           100.0   514/514       100.0   2/2           100.0
``core/rsl_timebase.sv``              28/28         100.0   14/14         100.0   28/28         100.0   14/14         100.0
``core/rsl_top.sv``                   1/1           100.0   10/10         100.0   1/1           100.0   10/10         100.0
``core/rsl_trim_ctrl.sv``             49/49         100.0   45/46         97.8    49/49         100.0   45/46         97.8
``lib/rsl_dc_ram.sv``                 1/1           100.0   2/2           100.0   1/1           100.0   2/2           100.0
``lib/rsl_mult.sv``                   2/2           100.0   4/4           100.0   2/2           100.0   4/4           100.0
``lib/rsl_sync.sv``                   1/1           100.0   2/2           100.0   1/1           100.0   2/2           100.0
total                                 1428/1483     96.3    1542/1584     97.3    1460/1485     98.3    1576/1600     98.5
====================================  ============  ======  ============  ======  ============  ======  ============  ======

Both builds meet the line and branch goal, with 96.3% and 97.3% on the small
build and 98.3% and 98.5% on the large build. Note that the generated taper
table holds about a third of the line points. The small build hits all 120 of
its cover points, with the pair-mode points excluded, and the large build
all 141 of its own. The generated tables of the bandwidth rule hold constant
functions only and sit with the packages, which the report does not count.

Open gaps
---------

The largest uncovered areas of the run above are listed below. Line numbers
are those of commit 06edbb4. Of the files below, ``rsl_cal_bw_turns.sv``
changed after it, so its lines have moved.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - where
     - what is not reached
     - test that would reach it
   * - ``rsl_cal_bw_turns.sv`` 350 to 355 and 361 to 364,
       ``rsl_cal_bw_operands.sv`` 178 to 199, 219 to 225, 411 to 415 and
       422 to 424 (small build)
     - Stores, operands and addends of the back half's jobs for odd turns.
       On four lanes ``angle`` gives even eighths only, so ``odd`` is
       always false and ``slot_needed`` never asks for these jobs. The
       missed stores are exactly those jobs. We take the operand and addend
       arms to be the same jobs but have not traced them one by one.
     - None. An exclusion for the small build with this reason, once the
       operand arms are traced.
   * - ``rsl_cal_bw_direction.sv`` 27 to 40 and 46 to 49 (small build)
     - The odd eighths of the step direction and the arms that use their
       sum ``b``. On four lanes every eighth is even, so ``b`` stays zero.
     - None. An exclusion for the small build with this reason.
   * - ``rsl_correction.sv`` 234, 252 and 253 (small build, branches only)
     - The pair-mode sides of the ramp flag and neighbour selection, which
       the small build has no pair mode to reach.
     - None (the large build reaches them).
   * - ``rsl_cal_sequencer.sv`` 586 to 587 and 592 to 595
     - A window dropped while the rule runs, and a share window in which
       the current set takes no part in the rule (both the move to the
       second set and the finish).
     - A sequencer unit test that drops a bandwidth window of set 1.
   * - ``rsl_cal_update.sv`` 484 to 486
     - An update that runs the skew step with neither the offset nor the
       gain step.
     - A calibration bench test that starts an update with only the skew
       step due.
   * - ``rsl_ingress_rd.sv`` 235 to 237
     - The write side stopping while the read side resumes after a flush.
     - Ingress unit test with an ADC reset at the end of a flush.
   * - ``rsl_qualifier.sv`` 534 to 535
     - The qualifier waiting for the drift unit after a set's band test.
     - A qualifier bench with a slowed drift flag.
   * - ``rsl_stats_drift.sv`` 335 to 336, ``rsl_stats_window.sv`` 120 to 121
     - A drift test with Q of zero but a nonzero spread, and a beat missing
       mid-window seen by the window unit.
     - Statistics unit tests with one sub-ADC turning and the others
       silent, and with one beat dropped on that path.
   * - ``rsl_stats_drift.sv`` 397, ``rsl_stats_engine.sv`` 516, and 338 on
       the large build
     - The default arms of the drift phase register and of the read
       multiplexer, which have no exclusion, and the shift of the older
       partner beats in ``history_q``.
     - None named yet.

The ``return`` arms of ``rsl_cal_apply.sv`` (100 to 103), of the function
``slot_needed`` in ``rsl_cal_bw_jobs.sv`` (47 to 65) and of the function
``chunk`` in ``rsl_qualifier.sv`` (158 to 159) show as uncovered on both
builds, because Verilator does not count them. The blocks of all three
functions show the calls.
