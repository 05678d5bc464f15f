Verification plan
=================

We verify Roselite-TIADC with three kinds of evidence. The cocotb tests drive
``rsl_top`` (or the four-chip harness ``rsl_chip4_tb``) and compare every
output with the reference model. The checkers in ``rtl/check`` are bound into
the units and carry the concurrent assertions and the cover points. The
SymbiYosys proofs in ``dv/formal`` cover what a test reaches only by luck:
ordering, nothing lost or duplicated, one owner per resource and progress
within a bound.

A checker stays quiet until its clock domain has been through a reset, and
checks that look back wait one or more edges longer. Every checker takes this
gate from the shared module ``rsl_chk_start``. A reset at time zero does not
count, because random initial values can give a single flop a false edge
there. The simulation copies of the formal properties are the exception and
count it as well.

A cover point says that a test reached the case it was written for. The
assertions say the design behaved there, and the test's own comparison with
the model says the data were right. A cover point is either a ``cover
property`` of a checker or a bin of a covergroup. The coverage report lists,
for every cover point, the test modules whose runs hit it, so the tables below
can be checked against a run.

Running it
----------

=========================================  ====================================================
command                                    what it does
=========================================  ====================================================
``make test``                              the suites of both builds, without coverage
``make test COVERAGE=1``                   the same runs on models built with line and user
                                           coverage, keeping one data file per test process
``make coverage RERUN=0``                  one report per build from the data that
                                           ``make test COVERAGE=1`` left
``make coverage``                          runs the suites with coverage first, then reports
``make formal``                            every SymbiYosys task listed below
``make mutants-ci``                        every mutant row marked ``ci`` against its named
                                           test (see Mutants)
=========================================  ====================================================

CI runs ``make test COVERAGE=1`` and then ``make coverage RERUN=0``, so the
suite runs once. A failing test still fails ``make test`` unless
``dv/known_issues.txt`` lists it or its module. Such a test runs and is
reported as KNOWN, and one that passes is reported as XPASS, so that its
entry can go. Neither fails the run. The coverage flow, its exclusions and
its failure rules are in the Coverage document.

``dv/run.py`` builds each model once and keeps every core busy with builds and
test processes, taking the longest first. A build counts as two cores, which is
what a Verilator build at ``-j 4`` uses on average. The order comes from
``dv/test_times.txt``, the test times of an earlier full run. A module that
took 30 s or more in that run is split, and each of its tests runs in a
process of its own, so a long module cannot hold up the end of the suite. A
test that is marked skip for the build is reported as skipped without a
process, because cocotb runs a skipped test when it is selected by name. A
module that the table does not know runs whole. Every run writes its own
``test_times.txt`` beside its results, and copying that file over
``dv/test_times.txt`` refreshes the order.

Every model build, test process and proof runs in a session of its own.
With autogroup scheduling, which most distributions turn on, Linux shares the
cores between sessions before it shares them between processes, so a build or
a proof left in the session of ``make`` would get no more than one test's
share while eight tests run. The models are compiled at
``-O1`` instead of Verilator's ``-Os``. At ``-Os`` one file of the large
coverage model takes more than ten minutes of one core, while the tests run
only about 5% faster than at ``-O1``.

``make coverage`` fails for a build when any of these holds:

- lines or branches of ``rtl/core`` and ``rtl/lib`` are below 90%,
- a cover point or covergroup bin is not hit and has no exclusion,
- an exclusion matches nothing, or matches a point that was hit,
- any data file, summary figure or source stamp is missing or unreadable.

An exclusion of a cover point names the build it applies to, for example a
pair-mode bin on the small build, which has no pair mode.

Features and their tests
------------------------

Each feature of the interface and calibration specifications is listed with
the top-level tests that exercise it and the cover points that show the test
reached its case. Test names are ``module.test``. Unit testbenches in
``dv/unit`` exercise the same units in more detail and are not repeated here,
apart from the correction's (see Correction unit tests).

.. list-table::
   :header-rows: 1
   :widths: 22 40 38

   * - feature
     - top-level tests
     - cover points
   * - APB4 access, PSLVERR, strobes, reset values, register header
     - ``test_regs.test_reset_values_and_access``, ``test_regs.test_strobes``,
       ``test_header`` (every address, field, reset value and bit)
     - ``c_apb_after_core_reset``
   * - Shadow registers and commit at the local frame boundary
     - ``test_regs.test_commit_boundaries``,
       ``test_regs.test_commit_after_align_stop``
     - ``c_shadow_write_on_boundary``, ``c_commit_on_boundary``,
       ``cg_irq`` bin ``commit_done``
   * - Interrupts, W1C, counters
     - ``test_regs.test_irq_and_commands``,
       ``test_regs.test_channel_irqs_and_counters``
     - every bin of ``cg_irq`` (20 sources)
   * - W1C of CH_IRQ_DROP and IRQ_CONFIG_ERROR in the cycle the event fires
       and one cycle later, with ``irq``
     - ``test_collisions.test_w1c_meets_event``
     - none, the test checks the bit and ``irq`` cycle by cycle
   * - Core reset alone in mid-traffic, APB access in the first cycle after it
     - ``test_datapath.test_core_reset_mid_traffic``,
       ``test_regs.test_access_after_core_reset``
     - ``c_core_reset_alone_in_traffic``, ``c_apb_after_core_reset``
   * - Core reset with ``div_reset_req`` and ``trim_load`` high and a commit
       pending: TVALID low before the first edge, every status, counter and
       active register and ``trim_code`` back at reset, no request or load
       after it, and the next load held by a late ``trim_ack``
     - ``test_collisions.test_core_reset_in_handshakes``
     - none, the test checks the ports in every reset cycle
   * - ADC reset of one channel alone, APB access in the first cycle after it
     - ``test_corners.test_apb_after_adc_reset``,
       ``test_datapath.test_adc_reset_one_channel``,
       ``test_align.test_adc_reset_hold_alarm``,
       ``test_align.test_adc_reset_hold_relock``
     - ``cg_adc_reset`` bins ``cp_alone`` and ``cp_apb_after``, one per channel
   * - Ingress: elastic buffer, ramp, markers, flush, overflow, underflow,
       slip, channel lost
     - ``test_datapath.test_ramp``, ``test_datapath.test_overflow_slip``,
       ``test_ramp_lock.test_ramp_through_lock``
     - ``cg_irq`` bins ``slip``, ``overflow``, ``underflow``, ``lost``
   * - Ingress: a new F taken by a running channel at one frame start, quick
       changes, flushes and an ADC reset during the crossing
     - ``test_align_limits.test_free_channel_takes_a_new_frame_length``,
       ``test_free_frame_length``,
       ``test_align_review_cases.test_adc_reset_keeps_the_new_frame_length``,
       ``test_align_review_cases.test_quick_frame_length_changes_on_a_free_channel``
     - none, the tests check each channel's frame starts and CH_IRQ_STATUS
   * - SYSREF capture: edges, margin resolution, period check, periodic,
       gapped and one-shot modes
     - ``test_align.test_periodic_lock``, ``test_align.test_gapped_lock``,
       ``test_align.test_one_shot_lock``,
       ``test_align.test_margin_every_edge_late``,
       ``test_align.test_margin_every_edge_early``,
       ``test_align.test_disagreeing_edges_after_lock``,
       ``test_align.test_flagged_edges_far_off_grid``,
       ``test_align_corners.test_margin_both_copies_both_sides``
     - ``cg_margin`` (copy that moved against MARGIN_SIDE),
       ``cg_irq`` bins ``margin``, ``period_error``, ``gap``
   * - Alignment FSM: lock sequence, timeouts, errors, relock, commands
     - the other ``test_align`` tests, ``test_align_corners.test_occupancy_error``,
       ``test_latency.test_latency_four_chips``
     - ``cg_align`` (every cause the FSM records), ``cg_irq`` bins ``locked``,
       ``align_error``, ``phase_move``, ``config_error``, ``lock_lost``
   * - ALIGN_START in SEARCH, ERROR and one-shot DIVRESET: the search and
       acknowledge timeouts count from the new command, CAUSE is cleared, and
       an illegal setting drops the request
     - ``test_collisions.test_align_start_restarts``
     - none, the test checks the cycle of each ERROR entry
   * - ALIGN_STOP between a commit and its trim load, and while a load is on
       the bus
     - ``test_collisions.test_trim_load_meets_align_stop``
     - none, the test checks the load cycles at the port
   * - Search timeout and the N-th edge taking effect in one cycle (the
       timeout wins), and the edge one cycle ahead (DIVRESET, request due
       P/(2L) + 1 cycles after its word)
     - ``test_collisions.test_search_timeout_meets_last_edge``
     - none, the test checks the ERROR entry and the request cycle
   * - ``div_reset_ack`` still high when a one-shot request is due: the
       request rises in cycle n + 3 for an acknowledge that falls during
       cycle n, and the acknowledge timeout still counts from t + 1
     - ``test_collisions.test_request_waits_for_stale_ack``
     - none, the test checks the request and ``irq`` cycle by cycle
   * - ``trim_ack`` still high 16T cycles after the load fell, for an
       acknowledge that came in time and for one that came after the load
       timed out: CAL_IRQ_TRIM_TIMEOUT of every group once more with ``irq``
       in f + 16T + 2, TRIM_ACTIVE unchanged and the next manual load held
       until the acknowledge falls
     - ``test_collisions.test_trim_ack_stuck_after_load``,
       ``test_collisions.test_trim_ack_outlasts_timeout``
     - none, the tests check the load and ``irq`` cycle by cycle
   * - W1C of CAL_IRQ_FREEZE_ON in the cycle before the window's count
       shows (the bit stays) and in the cycle it shows (the bit clears)
     - ``test_collisions.test_cal_w1c_meets_window`` (n is taken from the
       ``irq`` rise in n + 1 of a first run with the same seed)
     - none, the test checks the bit after each run
   * - Core reset while LOCKED: outputs low from the first moment, every
       alignment status back at reset, free-running streams, and a clean
       alignment afterwards
     - ``test_align_collisions.test_core_reset_while_locked``
     - none, the test checks the ports in every reset cycle
   * - ALIGN_START while LOCKED: SEARCH with CAUSE NONE, the stream and its
       index run on until the request, TUSER.ALIGN set up to t + 7 and clear
       from t + 8, and a new lock with LOCK_COUNT 2
     - ``test_align_collisions.test_align_start_while_locked``
     - none, the test checks every beat
   * - ADC reset of one enabled channel across the due cycle of the request
       (the request waits for its write side), and during the request's
       ingress flush, SETTLE and START (CH_IRQ_LOST of that channel only, and
       ERROR with cause START_LATE from c_rel)
     - ``test_align_collisions.test_adc_reset_holds_request``,
       ``test_align_collisions.test_adc_reset_in_flush_and_settle``
     - none, the tests check the request, the channel events, the state and
       the ERROR cycle
   * - Channel disabled in CH_ENABLE: free-mode stream, events, CH_RUNNING
       and SET_RUNNING through an alignment, a relock and its own ADC reset
     - ``test_align_corners.test_disabled_channel``,
       ``test_align_corners.test_disabled_channel_align_flag``
     - ``cg_irq`` bins ``underflow``, ``lost``
   * - Channel outside CH_ENABLE running with P = 8192 when an alignment
       applies P = 32L, in periodic mode (the divider reset underflows it)
       and in one-shot mode (it streams on): INDEX counts under 8192 up to
       its wrap and modulo 32L after it, with the frame starts on multiples
       of F
     - ``test_align_limits.test_free_channel_takes_a_smaller_period``
     - none, the test checks every beat of the channel
   * - Channel outside CH_ENABLE running while an alignment changes F from 8L
       to 6L, in periodic and one-shot mode: no CH_IRQ_SLIP
     - ``test_align_limits.test_free_channel_takes_a_new_frame_length``
     - none, the test checks the channel events
   * - Release at four ADC clock phases with OCC_MAX 11 and 15, at R = 10L,
       at the top of the legal range L (13 + floor(A_min)), one sample above
       it on reference lane L-1 and at 17L to 18L - 1: the test predicts
       each channel's occupancy from its A, and a release within
       OCC_MIN..min(OCC_MAX, 11) locks and holds for 3,000 cycles with no
       lock loss, channel event or lost word and with LOCK_REF and LAST at
       the predicted occupancy, while any other ends with cause OCCUPANCY
     - ``test_align_limits.test_release_at_the_top_of_r``
     - none, the test checks the stream, the events and ALIGN_STATUS
   * - PAIR_MODE of a ramp group changed by ALIGN_START and back, with
       s = 1: beats on TDATA up to cycle r+6 of the request framed in the
       old mode and from r+7 in the new one
     - ``test_pair_beats.test_pair_mode_change_frames_whole_beats``
     - none, the test checks every beat of the pair
   * - Commit in the last SETTLE cycle with F = 2L or 2L + 2 and SETTLE_TIME
       0 or 1, with the acknowledge before and after the divider edge is
       decided: the copy at the first boundary of the re-phased grid, the
       trim load at the first boundary three or more cycles later, and the
       coefficient swap at the head marker
     - ``test_align_limits.test_short_frames_commit_in_settle``
     - none, the test checks the copy, load and swap cycles
   * - ALIGN_START and ALIGN_STOP with t two cycles after the word cycle of
       an edge one sample late, or of the sample where a gap is counted (no
       PERIOD_ERROR or GAP), and three cycles after it (the bit is raised)
     - ``test_align_limits.test_restart_drops_an_edge_in_word_t_minus_2``,
       ``test_align_limits.test_restart_drops_a_gap_in_word_t_minus_2``
     - none, the tests check IRQ_STATUS after the decision cycle
   * - ALIGN_START after reset, RELOCK and an automatic relock with t one to
       three cycles after the word cycle of a flagged edge, with MARGIN_SIDE
       changed from the alignment before, and RELOCK into another SYSREF mode
       beside an edge or a gap: edges from word cycle t - 2 on resolved and
       counted with the new ALIGN_CTRL, earlier ones and the gap of word cycle
       t - 3 with the old one, and a lock after one request
     - ``test_align_restart_edges``, every test on both builds
     - none, the tests check SYSREF_STATUS from w + 5, EDGE_COUNT, IRQ_STATUS,
       the request cycle, the divider edge and the head beat against the model
   * - The review cases of a restart's settings: the one-shot arm beside an
       edge, the illegal mode judged as gapped, P at a restart, the relock
       cycle after an underflow, ALIGN_STOP with an illegal F during a pending
       apply
     - ``test_align_review_cases``, every test on both builds
     - none, the tests check IRQ_STATUS, ALIGN_STATUS and SYSREF_STATUS against
       the specification's cycles and the model
   * - The restart arm: a one-shot divider edge one to three cycles after the
       request on every lane, a repeat held back by the acknowledge and a
       request held back by a stopped write side rising just before an edge,
       the x + 6 rule, a first request on time, holds of a dropped request
       that end 0 to 8 cycles after it falls, stale restart words around the
       new arm, and the review cases (CH_ENABLE changed by the alignment,
       streams until the flush, commands after a counted restart, an ADC
       reset across the arm, pair mode)
     - ``test_divider_edge_after_request``, ``test_divider_request_held``,
       ``test_restart_arm_stale_gaps``, ``test_restart_arm_review_cases``,
       every test on both builds (pair mode on the large build)
     - none, the tests check the request cycle, the divider edge,
       ALIGN_STATUS, the head beat and the stream against the model
   * - Lock monitoring: gap and period mismatch after lock under each policy
     - ``test_align.test_gap_and_period_error_after_lock``,
       ``test_align.test_phase_move_alarm``, ``test_align.test_phase_move_relock``
     - ``cg_locked_fault`` (gap and period mismatch against alarm and relock)
   * - Skew monitor and drift alarm
     - ``test_datapath.test_skew_monitor``
     - ``cg_irq`` bin ``drift``
   * - Correction and the coefficient swap at the data marker
     - ``test_datapath.test_coef_swap``, ``test_datapath.test_coef_swap_any_lane``,
       ``test_datapath.test_swap_delay``,
       ``test_datapath.test_offer_while_channel_stopped``
     - ``cg_swap_lane`` (one bin per marker lane), ``c_swap_same_cycle_update``
   * - Tap registers: TAP and TAP_ACTIVE reset values, shadow read-back
       with strobes, PSLVERR on the channels and lanes a build lacks and on
       writes to TAP_ACTIVE, and a commit that moves the taps alone
     - ``test_tap_collisions.test_tap_registers``,
       ``test_header.test_tap_fields``
     - none, the test reads every address of both arrays
   * - TAP against the Collisions table: COMMIT in a boundary cycle and one
       cycle before it, TAP written while pending, one cycle before the copy
       and in the copy cycle, two commits while pending, COMMIT in the copy
       cycle, and two offers while a channel is stopped
     - ``test_tap_collisions.test_tap_commit_collisions``,
       ``test_tap_collisions.test_tap_offers_while_stopped``
     - none, the tests check TAP_ACTIVE, ``irq`` and every output sample
   * - Swap of a set with nonzero taps at the marker lane, gains swinging
       between half and twice unity, and markers 5 to 8 cycles after the copy
     - ``test_tap_collisions.test_tap_swap``,
       ``test_tap_collisions.test_tap_swap_delay``
     - none, the tests check every output sample
   * - Tap enable: taps on, all off for 3000 cycles, on again, each lane on
       its own, with every marker 7 cycles after a local boundary (the
       earliest a copy there can swap)
     - ``test_tap_collisions.test_tap_enable``
     - none, the test checks every output sample
   * - Taps under calibration: the sets that the loops offer carry the TAP
       committed together with ENABLE, a later TAP commit reaches only the
       idle group, and the commit that clears ENABLE offers the whole manual
       set
     - ``test_tap_collisions.test_tap_calibration``
     - none, the test reads TAP_ACTIVE and COEF_ACTIVE and checks the outputs
       after the calibration
   * - Core reset and ADC reset of one channel with nonzero taps, in normal
       and ramp mode, and an APB access in the first cycle after each reset
     - ``test_tap_collisions.test_tap_core_reset``,
       ``test_tap_collisions.test_tap_adc_reset``,
       ``test_tap_collisions.test_tap_adc_reset_ramp``
     - none, the tests check every output sample and the register reads
   * - Tap corrector: manual sets with taps, the swap at markers on several
       lanes with a large gain change, taps after a long stretch of zero taps
       and at the earliest marker after the offer, random sets over the
       whole range with saturation and OVR, TAP and TAP_ACTIVE
     - ``test_tap.test_tap_gain_step``, ``test_tap.test_tap_after_zero_stretch``,
       ``test_tap.test_tap_enable_at_swap_edge``, ``test_tap.test_tap_single_lanes``
       (s on lane 0 or lane L-1 alone, swaps to zero s inside a beat),
       ``test_tap.test_tap_random``, ``test_tap.test_tap_registers``, and
       every TAP and TAP_ACTIVE address in
       ``test_regs.test_reset_values_and_access``
     - ``c_swap_nonzero_tap``, ``c_tap_enable_rise``, ``c_tap_enable_fall``,
       ``c_last_tap_enable_rise``, ``c_last_tap_enable_fall``, and the tests
       compare every sample with the model
   * - Tap neighbours at a flush, an ADC reset, an underflow, a lock, a
       relock and a lost channel, in ramp mode, and ramp beats next to data
       beats when RAMP_EN changes in mid-run
     - ``test_tap.test_tap_ramp_breaks``, ``test_tap.test_tap_ramp_relock``,
       ``test_tap.test_tap_ramp_switch``
     - ``cg_irq`` bins ``underflow``, ``lost``, and ``c_first_lane_no_left``,
       ``c_last_lane_no_right``
   * - Tap across the merged order of a pair, with the partner in ADC reset
       or left out of CH_ENABLE, and in ramp mode (large build)
     - ``test_tap.test_tap_pair_partner_reset``,
       ``test_tap.test_tap_pair_partner_disabled``,
       ``test_tap.test_tap_pair_ramp``
     - ``c_partner_missing``
   * - TAP committed while the group calibrates: not offered, and the
       calibrated sets keep the tap loaded at ENABLE. TAP committed together
       with ENABLE: the calibrated sets carry it and the output uses it
     - ``test_tap.test_tap_commit_while_calibrating``,
       ``test_tap.test_tap_committed_with_enable``
     - none, the tests read TAP_ACTIVE and COEF_ACTIVE, and the second
       checks channel 0's output against its active set
   * - Bandwidth loop: the images of a multi-tone input through mismatched
       front ends with the loop on and off, single tones with the loop on,
       TAP_EN clear and the loop on against the calibration model window by
       window, the spread gate on one tone near fs/4 in TRACK, CLAMP and
       CAL_IRQ_TAP_RANGE, pair mode, the cut-offs of HOLD and ENABLE, ramp
       beats through a relock and an ADC reset while the loop steps, and the
       enables in TRACK
     - ``test_cal_tap_loop.test_multi_tone_target``,
       ``test_cal_tap_loop.test_single_tone_with_the_loop``,
       ``test_cal_tap_loop.test_multi_tone_loop_off``,
       ``test_cal_tap_loop.test_loop_off_matches_the_model``,
       ``test_cal_tap_loop.test_loop_on_matches_the_model``,
       ``test_cal_tap_loop.test_one_tone_holds_the_taps_in_track``,
       ``test_cal_tap_loop.test_tap_clamp``,
       ``test_cal_tap_loop.test_pair_mode_ignores_the_loop``,
       ``test_cal_tap_loop.test_hold_stops_the_taps``,
       ``test_cal_tap_loop.test_enable_fall_stops_the_taps``,
       ``test_cal_tap_loop.test_ramp_with_the_loop``,
       ``test_cal_tap_loop.test_track_power_with_the_loop``
     - none, the tests read TAP_ACTIVE, CAL_WINDOWS, CAL_STATUS and
       CAL_IRQ_STATUS, count the enables and measure the images
   * - Resets around the bandwidth loop: a core reset while the rule engine
       runs and in a bandwidth window, with the loop's registers back at
       reset, an APB access in the first cycle after it and zero tap terms
       until a commit offers taps. An ADC reset of channel 2g+1 with nonzero
       taps and the tap gear above 0, with no neighbour at the stop and the
       restart, the set's gear and coefficients kept and no update before
       its next qualifier window. TAP_EN clear at the first window start
       after a core reset, and CAL_TAP_CTRL written in the copy cycle of the
       first boundary after it
     - ``test_tap_resets.test_core_reset_in_the_loop``,
       ``test_tap_resets.test_adc_reset_in_the_loop``,
       ``test_tap_resets.test_tap_enable_at_the_first_window_after_reset``,
       ``test_tap_resets.test_tap_ctrl_on_the_boundary_after_reset``
     - none, the tests read the registers and compare the samples at the
       resets with the model
   * - Output stream: hold and drop, drop counters, TUSER
     - ``test_datapath.test_random_tready_drops``,
       ``test_regs.test_channel_irqs_and_counters``
     - ``c_drop``, ``c_replace_on_take``, ``cg_drop`` (channel against mode)
   * - Pair-mode merge and the merged index (large build)
     - ``test_pair_mode.test_pair_merge``, ``test_pair_mode.test_pair_mode_off_again``,
       ``test_pair_mode.test_pair_index_25_bits``,
       ``test_pair_corners.test_pair_drop_every_port``
     - ``c_pair_index_wrap``, ``cg_drop`` pair bins
   * - Calibration loops, spur target, bit-exact coefficients
     - ``test_cal_spurs.test_spur_target``, ``test_cal_spurs.test_loop_bit_exact``,
       ``test_cal_qualifier.test_large_convergence``
     - ``cg_cal_state``, ``cg_irq`` bin ``converged``
   * - Qualifier: overload, low power, tone near k fs/(2M)
     - ``test_cal_spurs.test_spur_clipping``,
       ``test_cal_qualifier.test_band_centre_inside_outside``,
       ``test_cal_qualifier.test_one_channel_in_band``,
       ``test_cal_qualifier.test_low_power``
     - ``cg_freeze`` (reason against on and off), ``c_tone_pass_near_even``,
       ``c_tone_pass_near_odd``, ``cg_irq`` bins ``freeze_on``, ``freeze_off``
   * - Drift test near even multiples of fs/(2M): RAMP_k, the drift unit's
       totals and flags, the filed cases on the model and at the top level
     - ``test_cal_even.test_even_tone`` (five runs on the small build and
       three on the large, every case of the matrix with ``RSL_LONG=1``),
       ``stats_engine/test_stats_engine.test_drift_flags``,
       ``test_drift_floor`` and every squares window of that unit test,
       ``test_cal_model.test_even_tone_off_the_multiple``,
       ``test_cal_model.test_even_tone_on_the_multiple``
     - ``c_drift_set``, ``c_drift_clear``, ``c_drift_pair``
   * - Planned curvature term of the drift test, model only (not yet in
       the RTL)
     - ``test_cal_model.test_even_tone_off_the_multiple_with_curvature``,
       ``test_curvature_against_loops``,
       ``test_curvature_closes_the_blind_spot``,
       ``test_curvature_passes_a_lone_tone_across_the_band``,
       ``test_curvature_reaches_four_bins_out``, ``test_with_curvature``,
       ``test_even_bench_runs_with_curvature``, and in ``test_cal_drift``
       the tones it misses near fs/2, its range from 0.4 bin, its misses at
       w = 14 and 16, lone tones beside the fs/2 band and the residual of a
       constant
     - none, the model has no coverage points
   * - Lone tones beside the images of the held taper for w > 10, model
       only
     - ``test_cal_drift.test_lone_tone_beside_a_hold_image``,
       ``test_lone_tone_beside_a_hold_image_in_track``,
       ``test_lone_tone_on_a_hold_image``,
       ``test_lone_tone_away_from_the_hold_images``
     - none, the model has no coverage points
   * - Tracking a slow skew drift (trim moves and image level), duty cycle,
       HOLD and disable
     - ``test_cal_track.test_track_power``,
       ``test_cal_corners.test_states_and_trim_limits``
     - ``cg_cal_state`` bins ``track_to_hold``, ``hold_to_track``, ``to_idle``
   * - Trim controller: step limit, clamp, re-centering, load bus, timeout
     - ``test_cal_spurs.test_spur_target``,
       ``test_cal_corners.test_states_and_trim_limits``,
       ``test_corners.test_trim_ack_timeout``
     - ``c_load_at_min``, ``c_load_at_max``, ``c_ack_timeout``,
       ``cg_irq`` bins ``trim_range``, ``trim_timeout``
   * - Gear-3 trim stop: holds, releases, the hold limit, and the clears on a
       new window length or SKEW_AVERAGE
     - ``test_cal_sequencer.trims_near_the_range``,
       ``test_cal_sequencer.stop_hold_limit_and_rescale`` (both builds,
       with and without pair mode)
     - ``c_hold``, ``c_release``, ``c_hold_limit``, ``c_rescale_clear``

The tap tests of ``test_tap_collisions`` work out every output sample
from the correction formula with the tap term, in sample order, with lane 0
of a run's first beat and lane L-1 of its last beat taking a zero second
difference. A run that a core reset cuts is checked up to its last beat on
the port, whose successor had already entered the correction, so that beat
keeps its right neighbour. We check this calculation against ``correct_tap``
of the bandwidth model in ``test_expected_against_model``. The tests keep
TREADY high, so every beat reaches the port.

Tap corrector tests
-------------------

The tap tests drive random codes, so that the second differences cover the
whole 14-bit range, and compare every beat on the port with
``corrected_beats()`` of the reference model. The model is given the beat
links, so a beat after a break takes no left neighbour, and it runs one beat
past the end of a check so that lane L-1 of the last beat keeps its right
neighbour. The head beat of a run is found among the presented words by the
model itself.

The ramp tests use the ramp rule. A ramp whose neighbours are consecutive has
d_r = 0 and passes unchanged, so a correct design shows a clean ramp in every
run. The tap product is added to a ramp sample unshifted, and we draw every
gain and s so that h is odd, so h d_r is never a multiple of 4096 and a
sample that reads a wrong neighbour at a break always leaves the ramp. Note
that g = 65535 gives h = 4s, so the gain is drawn as well. For example, lane
0 of the first beat after a flush that wrongly took the last sample before
it (say 1000) as its left neighbour, with x = 0 and x[n+1] = 1, has
d_r = 1001 and moves by 1001 h modulo 4096. The checks split each port into
runs at the cycles without TVALID, with TREADY held high, and require
consecutive values and an INDEX step of L inside every run. A run after a
flush or an ADC reset in free mode must start at ramp value 0.

``test_tap_ramp_switch`` sets and clears RAMP_EN in mid-run on random codes.
A beat whose ramp flag differs from the previous beat's is not linked, so the
last data beat before a switch and the first ramp beat after it take no tap
term across the switch. The test checks every beat against the model. The
word at which the ramp flag changes is not timed by the test. It is taken
from the beats, by trying the flag changes next to the first and last beats
that match a ramp.

Pair mode is checked on the merged order A0 B0 A1 B1 ... of ports 0 and 1.
The model takes both channels' raw beats, and channel 1's first word after
its ADC reset is searched for, because it restarts in free mode. While
channel 1 is in reset both ports must stay quiet, and the last pair beat
before it has no right neighbour for lane L-1 of channel 1. With channel 1
left out of CH_ENABLE the ports carry the unaligned merge, which the test
checks in the same way, with TUSER.ALIGN clear.

Pair mode is the one place where a correct design gives ramp samples a tap
term without any break. Both channels restart together, so the merged order
reads v, v, v+1, v+1, ... and every sample has d_r = +1 or -1.
``test_tap_pair_ramp`` runs it with odd h and compares every merged sample
with the ramp rule of the model. The ramp values of the two channels are
found from lane 1 of channel 2g, whose d_r follows from the step between the
two ramps. The partner tests also realign the pair with every channel
enabled at the end and check a stretch bit-exact.

Correction unit tests
---------------------

The unit testbench drives ``rsl_correction`` alone, with four lanes and no
pair mode for the small build, and with eight lanes as the lower and as the
upper channel of a pair for the large build. Its cycle model applies the swap
rule, the neighbour rules and the correction formula, with h from
``folded_tap()`` of the bandwidth model. Every cycle it compares the output
beat with its side band and OVR, the active set, and the pending and swapped
flags. The partner's beat comes in on a port of its own, so the pair cases
need no framer. The tests are in ``correction/test_correction`` and run on
both builds.

================================= =============================================
test                              what it drives
================================= =============================================
``test_random_values``            random samples and sets with taps and
                                  extremes, gaps and offers, with saturation
``test_saturation``               full-scale samples with the largest gains
                                  and offsets, and OVR
``test_swap_every_lane``          one swap at each marker lane
``test_offer_on_marker``          an offer in the swap cycle, and a marker
                                  on an invalid beat
``test_double_offer``             a second offer that replaces the pending set
``test_ramp_bypass``              a continuous ramp, whose second differences
                                  are zero, through swaps of random sets
``test_reset_mid_traffic``        resets of one, two and five cycles with
                                  beats and offers in flight
``test_tap_against_reference``    runs with gaps and swaps of nonzero taps,
                                  also compared with ``correct_tap()`` in
                                  sample order
``test_continuity``               runs of one to five beats, gaps of one to
                                  three cycles and resets, with nonzero taps
``test_pair_partner_beats``       neighbours from the partner's beat, with the
                                  partner missing at times, and the pair pin
                                  ignored without ``PAIR_EN``
``test_ramp_tap_rule``            the ramp rule through the wrap, at jumps,
                                  gaps and swaps, with no saturation
``test_stale_operands``           nonzero taps at the first marker after 400
                                  cycles of zero taps
``test_swap_large_gain_change``   swaps between gains of 0x2000 and 0xF000
                                  with nonzero taps at every marker lane
``test_ramp_switch_unlinks``      the ramp flag changed in mid-run, where
                                  only the switches unlink beats
``test_pair_partner_ramp``        pair mode with the two channels' ramp flags
                                  switched independently
``test_pair_mode_change_unlinks`` the pair mode changed in mid-run, in both
                                  directions
================================= =============================================

Corner cases of the requirements
--------------------------------

.. list-table::
   :header-rows: 1
   :widths: 35 35 30

   * - case
     - cover point
     - test
   * - SYSREF edge whose early and late copies disagree, on each side and with
       each MARGIN_SIDE
     - ``cg_margin.x_moved_side``, four bins
     - ``test_align_corners.test_margin_both_copies_both_sides``,
       ``test_align.test_margin_every_edge_late``,
       ``test_align.test_margin_every_edge_early``
   * - SYSREF gap and period mismatch after lock, under alarm and relock
     - ``cg_locked_fault.x_fault_policy``, four bins
     - ``test_align.test_gap_and_period_error_after_lock``
   * - Tone just outside an exclusion band
     - ``c_tone_pass_near_even``, ``c_tone_pass_near_odd``
     - ``test_cal_qualifier.test_band_centre_inside_outside``
   * - Clipping during acquisition
     - ``cg_freeze.cp_clip_in_acquire``
     - ``test_cal_spurs.test_spur_clipping``
   * - Shadow-register write in the local frame boundary cycle, and the commit
       command in that cycle
     - ``c_shadow_write_on_boundary``, ``c_commit_on_boundary``
     - ``test_regs.test_commit_boundaries``
   * - Each reset alone in mid-traffic, and an APB access in the first cycle
       after it
     - ``c_core_reset_alone_in_traffic``, ``c_apb_after_core_reset``,
       ``cg_adc_reset``
     - ``test_datapath.test_core_reset_mid_traffic``,
       ``test_corners.test_apb_after_adc_reset``,
       ``test_regs.test_access_after_core_reset``
   * - TREADY low on every stream with a drop counted, alone and in pair mode
     - ``cg_drop.x_channel_mode``
     - ``test_datapath.test_random_tready_drops``,
       ``test_pair_corners.test_pair_drop_every_port``
   * - Coefficient swap at every marker lane
     - ``cg_swap_lane``
     - ``test_datapath.test_coef_swap_any_lane``
   * - Lane 0 without a left neighbour and lane L-1 without a right one,
       with the tap on
     - ``c_first_lane_no_left``, ``c_last_lane_no_right``
     - the correction's unit test ``test_continuity``
   * - Swap to a set with a nonzero tap
     - ``c_swap_nonzero_tap``
     - the correction's unit test ``test_swap_large_gain_change``
   * - Tap enable of lane 0 and of lane L-1 rising and falling
     - ``c_tap_enable_rise``, ``c_tap_enable_fall``,
       ``c_last_tap_enable_rise``, ``c_last_tap_enable_fall``
     - the correction's unit test ``test_stale_operands``
   * - Pair mode with the tap on and the partner's beat missing (large
       build)
     - ``c_partner_missing``
     - the correction's unit test ``test_pair_partner_beats``
   * - Pair mode with the tap on and the partner's ramp flag differing
       from the own (large build)
     - ``c_partner_ramp_differs``
     - the correction's unit test ``test_pair_partner_ramp``
   * - Pair mode changed between two valid beats with the tap on (large
       build)
     - ``c_pair_mode_change``
     - the correction's unit test ``test_pair_mode_change_unlinks``
   * - A lane's own tap with a missing neighbour, in ramp mode, and a swap
       from a zero to a nonzero h and back
     - ``c_missing_neighbour``, ``c_ramp_with_tap``, ``c_swap_to_tap``,
       ``c_swap_from_tap`` (lane checker)
     - ``test_tap`` on the small build hits all four
   * - Timeout of each alignment state
     - ``cg_align`` bins ``search_timeout``, ``ack_timeout``, ``start_late``
     - ``test_align.test_search_timeout``, ``test_align.test_ack_timeout``,
       ``test_align.test_start_late``
   * - Every interrupt source
     - ``cg_irq``
     - see the features above
   * - Each calibration state change and each freeze reason on and off
     - ``cg_cal_state``, ``cg_freeze.x_reason_on``
     - ``test_cal_corners.test_states_and_trim_limits``, ``test_cal_spurs``,
       ``test_cal_track``, ``test_cal_qualifier``
   * - CAL_CTRL.ENABLE applied while a correction still holds an offered set
     - ``c_enable_change_offer_pending``
     - ``test_cal_corners.test_enable_with_offer_pending``, and with the
       channel in ADC reset the sequencer's unit test
       ``manual_set_pending_on_stopped_channel``
   * - A trim at each range limit, and a trim acknowledge timeout
     - ``c_load_at_min``, ``c_load_at_max``, ``c_ack_timeout``
     - ``test_cal_corners.test_states_and_trim_limits``,
       ``test_corners.test_trim_ack_timeout``, and the trim controller's unit
       test ``step_and_clamp``
   * - Bandwidth loop with the spread gate open and shut, a tap held by the
       clamp, a tap gear shift, and a bandwidth window dropped by ENABLE
       falling
     - ``c_spread_gate_open``, ``c_spread_gate_shut``, ``c_tap_clamp_hit``,
       ``c_tap_gear_shift``, ``c_bandwidth_window_dropped``
     - the sequencer's unit tests ``test_cal_tap_rule`` (the gate with the
       real rule engine), ``test_cal_tap_steps.steps_recentre_clamp_and_gears``
       and ``test_cal_tap_steps.enable_falls_during_the_rule``

The cover points of ``rsl_top_chk`` sit in a checker bound to ``rsl_top``,
because most of them need signals of several units. The alignment causes are
in ``rsl_align_chk`` and the trim limits and timeout in ``rsl_trim_ctrl_chk``,
so the unit testbenches count as well. The tone cover points are in
``rsl_qualifier_chk``. A pass near the threshold means the window passed
the tone test but would have been frozen with twice the margin 1 - c, so its
ratio lies within one margin of the threshold. The swap-lane covergroup and
the tap cover points are in ``rsl_correction_chk``, and the two boundary
cover points in ``rsl_apb_regs_chk``. The tap cover points look at lane 0
and lane L-1 only. The two pair cover points exist only with ``PAIR_EN``, so
the small build has none. ``rsl_corr_lane_chk`` holds assertions only.

Formal proofs
-------------

Each proof runs on the RTL at the size given, with the environment stated as
assumptions in its harness. Every property is also a concurrent assertion of a
checker that runs in every simulation, with two exceptions. The trim
controller's unit test checks the timeout event and update handshake
properties of the trim proof against its own expectations in the cases it
drives. The value of the correction's second difference has no concurrent
form, and the correction's unit tests compare it, through every output
sample, with their model.

.. list-table::
   :header-rows: 1
   :widths: 20 44 20 16

   * - task
     - property
     - size
     - result
   * - ``framer:single``, ``framer:pair_lower``, ``framer:pair_upper``
     - hold and drop of one port: the held beat stays, every beat is taken,
       dropped or reported once, in order
     - two lanes
     - unbounded (k-induction, depth 12)
   * - ``ingress:bmc``, ``ingress:bmc_no_midrun_reset``
     - elastic buffer order, no loss or duplication, Gray pointers
     - two lanes
     - bounded, depth 32 with resets, 52 without
   * - ``align:bmc``
     - divider reset handshake and its progress bound, and a request that
       rises only after the restart arm has been high for six cycles
     - small build
     - bounded, depth 56
   * - ``pair:prove``
     - the two ports of a pair carry the merged stream in order, each merged
       group once on each port, and the merged index is 2i or 2i + L modulo
       exactly 2P for a symbolic channel index i and every legal P (a multiple
       of L from 32L to 2^24)
     - eight lanes
     - unbounded (k-induction, depth 6)
   * - ``correction:prove``
     - a reference model of the active and pending sets matches the RTL, a
       pending set becomes active only behind a marker beat, and every lane's
       first stage takes offset, gain and h from the one set the model names
       (pending from the marker lane up in the marker beat, active otherwise).
       A lane's tap registers are enabled exactly when either of its sets has
       a nonzero s, and its second difference is the one the model forms from
       the raw samples of the beat and of the beats before and after it. It
       is zero where a neighbour is missing or the ramp flag changes, and
       taken modulo 2^12 in a ramp beat
     - four lanes, no pair mode, h free
     - unbounded (k-induction, depth 8)
   * - ``trim:bmc``
     - at the trim bus ports: codes placed a cycle ahead of ``trim_load`` and
       stable while it is high, a rise only with the acknowledge low, a fall
       only after the acknowledge or the timeout, and at most 16T cycles high.
       CAL_IRQ_TRIM_TIMEOUT is raised exactly where a load times out and 16T
       cycles after a fall with the acknowledge still high. The controller is
       busy from taking an update until it reports it applied, applied comes
       once for every update taken, and loaded is high exactly when a load
       rose for that update
     - two lanes, T up to 2, moves up to 15 codes
     - bounded, depth 72
   * - ``offer:prove``
     - the sequencer offers coefficients only while ENABLE is set, apart from
       the cycle in which ENABLE falls, where the commit's own offer takes the
       correction
     - four lanes, update datapath cut
     - unbounded (k-induction, depth 4)

Each task also has a cover task that reaches a load, a swap or a wrap, so a
proof cannot pass on an empty environment. The trim proof is written against
the port contract of the interface specification (Trim load handshake), not
against the controller's internals. The frame-boundary rule of that contract
is checked in simulation only, by ``a_rise_on_boundary``. In the trim proof
the sequencer holds an update and its data until a cycle with busy low takes
it, and withdraws it only while ENABLE is clear. Every move from -15 to 15
codes is allowed. The DAC raises its acknowledge once for a load it has seen,
while the load is high or, for a load that timed out, later inside the
watch window and at least three cycles before it ends, as the contract
allows. An acknowledge rising after the window is outside the contract and
is not explored. The trim cover task also reaches a held update, an update
with a move beyond 8 codes that loads the bus, one that loads nothing, and a
late acknowledge that raises the timeout event again. The offer proof
replaces every net of the update datapath by a free value, so it holds for any
update result, and frees the settle counter too, so that its covers reach RUN
within their depth. The top-level select of ``rsl_top`` that passes the owner's
offer is not in a proof. It is checked in simulation by ``rsl_top_chk``, whose
``a_offer_from_sequencer`` and ``a_offer_from_registers`` require every offer
that reaches a correction to come from the sequencer while its group's
ENABLE is applied and from the commit otherwise, in every cycle, and whose
``a_enable_applied_at_offer`` places each change of the applied ENABLE in the
cycle of its commit's offer. A commit that clears ENABLE therefore offers the
manual set, and the manual set of one that sets it is not offered.

The correction proof cuts the fold of the pending set (``pending_h``), so h
is any value that the pending set carries, and the model follows it into the
active set. The fold itself is checked in simulation, where the unit tests
take h from ``folded_tap()`` of the bandwidth model. The harness builds one
channel without pair mode, so the partner's samples are not in the proof
either. The proof took 20 s in ``make formal FORMAL_TASKS=correction:prove``
on a loaded machine.

The concurrent forms are ``a_pair_merge_order`` and ``a_pair_index_wraps`` for
the merge, ``a_active_at_marker`` and ``a_swap_from_marker_lane`` for the
swap, ``a_tap_enable``, ``a_tap_loaded``, ``a_missing_neighbour``,
``a_left_linked``, ``a_right_linked`` and ``a_partner_ramp`` for the tap
operands, ``a_pair_follows_beat`` and ``a_pair_flags_agree`` for the beat's
pair mode,
``a_codes_stable``, ``a_fall_after_ack`` and ``a_load_within_window`` for the
trim bus, and ``a_offer_only_while_owned`` for the offers.

Mutants
-------

A mutant is a one-line fault planted in a copy of the repository, never in
the RTL itself. It shows that a test fails when the logic under it is wrong.
The faults are listed in ``dv/mutants/mutants.tsv``, one row each, with the
file, line, old and new text, the test that kills the fault and a status.
``dv/mutants/run.sh`` copies the repository to ``build/mutants/<id>``,
replaces the line, builds the model of the named test and runs that one test
in one process (``dv/run.py --no-split``), so a failed bound assertion stops
the simulation at once. A row therefore costs one model build and one test.

The test column is a ``dv/run.py`` filter with its build, for example
``small:cal/test_cal_sequencer::reset_mid_update``, and it must select
exactly one test. We name the cheapest test that fails on the mutant rather
than its module. A module run in one process goes on after a failed Python
check, and a long module can then hold a row for many minutes
(``trims_near_the_range`` of the sequencer's unit module alone takes 147 s in
``dv/test_times.txt``).

========== ================================================================
verdict    meaning
========== ================================================================
KILLED     the named test failed, on a model comparison, a bound assertion
           or a bounded wait of the testbench
SURVIVED   the named test passed
TIMEOUT    the wall-clock guard ran out
NOBUILD    the mutated copy did not build
ERROR      the filter selected no test or several, the test is listed in
           ``dv/known_issues.txt``, or the simulator stopped without results
GONE       the line no longer holds the old text
========== ================================================================

Only KILLED counts, and ``make mutants-ci`` fails on any other verdict of a
row marked ``ci``. The wall-clock limit is a guard against a hang, not a way
to kill a mutant. The test gets ten times its time in ``dv/test_times.txt``
and at least 300 s, and the copy and model build get another 1800 s. Every
named test takes under 2 s there, so a machine many times slower than ours
gives the same verdicts and only the run time grows. ``MUTANT_JOBS`` rows run
side by side (half the cores by default), and each model is built with
``MUTANT_BUILD_JOBS`` compile jobs (2 by default).

=============================================  ===============================================
command                                        what it does
=============================================  ===============================================
``make mutants-ci``                            every row marked ``ci``
``dv/mutants/run.sh id...``                    the named rows, whatever their status
``dv/mutants/run.sh --find id``                the mutant against the tests of the row's
                                               module one at a time, cheapest first by
                                               ``dv/test_times.txt``, until one fails
``dv/mutants/run.sh --where``                  where the old text of every row stands now
``dv/mutants/draw.sh -n count -s seed unit``   new rows for the named units
=============================================  ===============================================

New rows come from ``draw.sh`` with the test ``-`` and the status ``new``.
We write the module to search into the test column
(``small:stats_engine/test_stats_engine``), let ``--find`` pick the cheapest
test that kills the mutant, write that test into the row, run the row once
with ``run.sh id`` and mark it ``ci``. A mutant that no test kills gets a new
test or is shown to be equivalent to the RTL.

Line numbers move when the RTL changes. ``run.sh --where`` prints one of
these for every row and never edits the table:

- OK when the old text still stands at its line,
- MOVED with the new line when the text stands at exactly one other line,
- RESPACED with the new line and text when only the spacing inside the line
  changed,
- AMBIGUOUS with every matching line, the nearest one and, in a git clone,
  the line that ``git diff`` against the table's last commit maps the old
  line to,
- GONE when the text is nowhere in the file.

Lines such as ``if (!rst_n) begin`` occur many times in a file, so an
AMBIGUOUS row must be placed by reading the code. When ``git diff`` gives no
line, the old line itself was changed and the nearest match is only a guess.
We correct the table by hand and run the moved rows once. The id keeps the
line the row was drawn at. A row leaves the table only when it no longer
builds or its line is gone, and later draws only add rows.

The last check ran every row once with its named test. No mutant survived
and none is waived.

==================================================  ===========
measurement (``make mutants-ci`` in ``.ci/run``)    result
==================================================  ===========
rows killed by their named test                     32 of 32
longest named test on its mutant                    1.0 s
longest row (copy, model build and test)            25 s
wall time, four rows at a time                      162 s
==================================================  ===========

The machine had eight cores, and two syntheses ran beside the CI run. Nearly
all of the time goes into the model builds. An earlier check of the first 30
rows, with seven other jobs on the machine (load average 13 to 19), took
420 s and at most 84 s a row.

Open items
----------

An earlier form of the trim proof let a late acknowledge rise at any time
after its load and failed at step 25: the acknowledge of a timed-out load
rose in the cycle in which the next load rose. The controller now completes a
timed-out load only after the 16T-cycle watch window, so no load can start
inside it, and the contract places a late acknowledge inside that window.

The tap cover points were measured with the correction's unit testbench,
one test at a time on both builds, and the tests named in the table above
hit them. At the top level only ``test_tap`` was run with coverage. The
whole module on the small build hit the six points that the small build
has, and its three pair tests on the large build hit ``c_partner_missing``
but not ``c_pair_mode_change``. A pair-mode change between two valid beats
needs a channel that runs free across the change, which none of those tests
sets up. The other top-level modules have not been run with coverage since
the tap cover points were added.

A few cover points are reached only by a unit testbench:

- ``cg_align`` bin ``head_word`` is reached only by the alignment FSM's unit
  test. No top-level test makes the head word at release differ from the
  first word after the flush.
- ``c_tone_pass_near_even`` and ``c_tone_pass_near_odd`` are reached only by
  the calibration unit test on four lanes. The tone of
  ``test_cal_qualifier.test_band_centre_inside_outside`` that lies outside the
  band passes with more than one margin to spare.
- ``c_load_at_min`` and ``c_load_at_max`` are reached only by the trim
  controller's unit test. At the top level
  ``test_cal_corners.test_states_and_trim_limits`` clamps every move at a
  one-code range, which raises CAL_IRQ_TRIM_RANGE but leaves the codes as
  they were, so no load follows.
- ``c_trim_wait_left_by_enable`` is reached only by the calibration unit
  test with the real trim controller (``test_cal_trim``), which copies a
  commit clearing ENABLE in each cycle around a skew update. No top-level
  test times a commit that closely.

The figures of the last run are in the Coverage document.
