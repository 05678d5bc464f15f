Design review
=============

Each row below is a fault in the design or its specifications, shown with a
concrete case, together with the fix now in the design and the test or run
that checks the fix. Where no test checks it, the last column says none and
why, and a named test that still fails is marked so and listed in the known
issues.

Rows 1 to 10 were found by reading the written design against the
requirements before design work, and a second such reading gave the rows
marked R2. The calibration as built (tapered windows, one-window tone test,
position-based skew update, re-centering in the sequencer, duty-cycled
TRACK) was read again against the requirements, which gave the rows marked
R3. The fixes of R3 changed the calibration specification, and a further
reading of those changes gave the rows marked R4. The skew rule was changed
once more for pair mode (squares of the adjacent window, and a stop rule at
gear 3 in place of the band), and a reading of that change gave the rows
marked R5. A code review of the calibration RTL and a black-box audit of the
interface specification's collisions before release gave the rows marked R6.
Their fixes changed the RTL, and R6-3 and R6-7 also changed the
specification. Rows R6-8 to R6-18 come from a fresh reading of the changed
calibration specification (States, Collisions and the trim load handshake).
Most of them changed the specifications only. R6-11 also changed the
sequencer, and R6-16 to R6-18 the trim controller. A fresh reading of the
drift test for weak tones near even multiples (the Drift part of the
calibration specification) and of the table of arithmetic widths gave the
rows marked R7. R7-1 and R7-2 changed the model, the RTL and the
specification, the others the specification only. A code review of the
changed calibration and alignment RTL and an audit of the collisions that
the interface specification left open gave the rows marked R8. A reading of
the planned curvature term of the drift test, with the window, qualifier,
band and drift text around it, gave the rows marked R9. R9-3 concerns the
taper as built, the others the planned change. Their fixes are proposed and
not yet adopted, so the specification only had its claims narrowed or
corrected and the tests that show the faults fail.

A fresh reading of the bandwidth rule, its hardware plan and the tap
interface draft gave the rows marked R10, numbered as the cases of that
reading. The rows for the rule and its plan changed the model and the
calibration specification (Bandwidth mismatch) only.

Rows 16 to 20 come from a reading of the written design of the
bandwidth-mismatch corrector before any of its RTL. The tap and its loop are
now in the RTL, and each of these rows names its top-level tests.

A fresh reading of the bandwidth loop's control (the Bandwidth loop part of
the calibration specification, with the registers) before its RTL gave the
rows marked R11. R11-10 to R11-17 are cases the reading found
underspecified, and R11-18 to R11-21 came up while the reference model was
written from the same text. A code review of the rule engine, the lag window
and the loop's registers gave the rows marked R12.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - 1
     - The offset loop moved against sign(sum - mean). A sub-ADC reading
       +32 LSB got a smaller offset each window and ran to -128 LSB, leaving
       spurs near -30 dBc.
     - high
     - offset_k += step * sign(sum_k - mean), because the correction
       subtracts the offset.
     - ``test_cal_spurs.test_loop_bit_exact`` (every offset checked
       against the model window by window), ``test_cal_spurs.test_spur_target``,
       model test ``test_cal_model.test_offset_moves_with_a_high_sub_adc``
   * - 2
     - Snapshots every D cycles see a tone at j*fs/(D*L) at one phase. On the
       small build with D = 6, tones at fs/24 and 5fs/24 drove the offsets to
       their limits.
     - high
     - Every window takes every beat. The MAC bank is time-multiplexed
       across product types, one type per window.
     - ``test_cal_spurs.test_spur_target`` (5fs/24),
       ``test_cal_spurs.test_loop_bit_exact`` (fs/24), model test
       ``test_cal_model.test_acquire_spurs``
   * - 3
     - The raw tone test abs(sum lag) >= c * sum sq gets +o^2 on both sides. A
       tone at fs/8 with +24 LSB offsets gave 0.99931 < c and was not frozen.
     - high
     - Mean-removed moments for odd multiples, raw moments for even ones
       (refined by R2-3).
     - ``test_cal_qualifier.test_band_centre_inside_outside`` (k = 1 and 2
       with +-32 LSB offsets), model test
       ``test_cal_model.test_qualifier_freezes_at_multiples``
   * - 4
     - A group-wide freeze coupled channels. Channel 0 at fs/16 and channel 1
       at 0.2 fs gave a group ratio of 0.905, so channel 0 was not frozen.
     - medium
     - Each channel is qualified alone without pair mode, the pair as one
       with it.
     - ``test_cal_qualifier.test_one_channel_in_band``, model test
       ``test_cal_model.test_channels_qualified_apart``
   * - 5
     - Writing began at the first word after the divider restart, so any
       settle time above about 10 cycles overflowed the 16-word buffer and
       every alignment ended in ERROR.
     - high
     - Write sides count from the restart but write nothing until a start
       point m SYSREF periods after the divider edge.
     - ``test_align.test_longest_settle_and_ack``
   * - 6
     - With the relock policy, one ADC domain held in reset looped the whole
       chip through SEARCH, DIVRESET and RELEASE every N+2 periods.
     - high
     - Relock waits in SEARCH, with no divider reset, until every enabled
       write side runs. ERROR retries only once its cause has cleared.
     - ``test_align.test_adc_reset_hold_alarm``,
       ``test_align.test_adc_reset_hold_relock``
   * - 7
     - A periodic SYSREF keeps its sub-sample phase, so a marginal phase
       flagged every edge and SEARCH never completed, or a flagged reference
       edge put a chip one sample off.
     - high
     - Flagged edges resolve by a fixed rule, the start point absorbs the
       resolved minus nominal difference, and SEARCH has a timeout.
       Refined by R2-1.
     - ``test_align.test_margin_every_edge_late``,
       ``test_align.test_margin_every_edge_early``,
       ``test_align.test_search_timeout``,
       ``test_latency.test_latency_four_chips``
   * - 8
     - The release happens in the cycle holding sample reference + R, so an
       index taken from the local timebase varied by up to 7 samples with the
       reference lane.
     - high
     - The index comes from a data-side counter loaded at release.
     - ``test_latency.test_latency_four_chips`` (every reference lane)
   * - 9
     - Sign-sign updates against a mean never see the mean, so the common
       offset and gain random-walk into a limit during long tracking.
     - medium
     - The mean offset and mean gain are re-centered after each update, as
       the trims are.
     - unit test ``test_cal_sequencer`` (re-centering checked against the
       model after every window), ``test_cal_track.test_track_power``, model
       test ``test_cal_model.test_recentering_keeps_the_mean``
   * - 10
     - Switching pair mode while locked changed the frame length at a
       core-timed boundary that the ADC domain cannot follow, causing a slip.
     - medium
     - F and P count channel samples in every mode. Pair mode is an alignment
       register that changes only at the next alignment start.
     - ``test_align.test_align_registers_while_locked``,
       ``test_pair_mode.test_pair_mode_off_again`` (large build)
   * - R2-1
     - The copy on the far side of the disagreement always equals the nominal
       copy. An edge just before sample 100 resolves to 100 and one just after
       to 101, so the same instant gets indexes one apart across resets and
       chips.
     - high
     - Software selects one copy (late by default) for every flagged edge,
       whichever copy disagrees. The resolved position is then the same on
       every edge inside the early/late window.
     - ``test_align.test_margin_every_edge_late``,
       ``test_latency.test_latency_four_chips`` (SYSREF phase swept across
       the early/late window)
   * - R2-2
     - With w = 10 and F = 8192 a tone at 1228.5/4096 fs leaves 3 LSB of
       leakage in every window mean, the same in every window because windows
       start on frame markers. The offset loop settles near -56 dBc.
     - high
     - Every window is weighted by a four-term Blackman-Harris taper from
       a constant table, at one more multiplier per sub-ADC. With it the
       same tone reaches -75.7 dBc or better in the model.
     - model tests ``test_cal_model.test_frame_locked_tone_needs_the_taper``,
       ``test_cal_model.test_acquire_spurs``; RTL bit-exact to the model in
       ``test_cal_spurs.test_loop_bit_exact``
   * - R2-3
     - The tone test compares a lag window with the squares window before
       it to 0.05 %, so a 0.1 % power change lets a tone at fs/4 through and
       a 1 % rise freezes a legal tone.
     - high
     - The qualifier window measures the small quantity directly, squares
       of x[n+1]-x[n] for even multiples and of mean-removed x[n+1]+x[n] for
       odd ones, against the power of the same window.
     - ``test_cal_qualifier.test_band_centre_inside_outside``, model tests
       ``test_cal_model.test_qualifier_ignores_power_change``,
       ``test_cal_model.test_qualifier_freezes_at_multiples``
   * - R2-4
     - A chip locked at a marginal phase flags every edge. After a real slip
       of one sample every edge is still flagged and was classed as a margin
       violation, so no phase move was ever raised.
     - high
     - MOVE_CONFIRM consecutive edges off the grid by the same amount are a
       phase move, flagged or not, and a clean edge off the grid is one at
       once.
     - ``test_align.test_phase_move_alarm``,
       ``test_align.test_phase_move_relock``, unit test
       ``test_align_fsm.test_phase_move_flagged``
   * - R2-5
     - In pair mode the merged index reaches 2P - 1, which does not fit 24
       bits when P = 2^24, so instants half a period apart shared an index.
     - medium
     - The TUSER index field is 25 bits in every build.
     - ``test_pair_mode.test_pair_merge`` (merged index and its wrap at 2P);
       the run to P = 2^24 (``test_pair_mode.test_pair_index_25_bits``,
       ``RSL_LONG=1``) takes about two hours and has not passed yet (see the
       known issues)
   * - R3-1
     - The power test counted DC. An idle input with 0.5 LSB rms noise and
       offsets of +30, +25, +12 and +13 LSB kept about 20 LSB of common DC
       after re-centering, passed the raw power test (460 LSB^2 against 256)
       and let gains and trims random-walk in TRACK.
     - high
     - The power test uses the mean-removed power D + S - V of the qualifier
       window.
     - ``test_cal_review.test_idle_offsets``,
       ``test_cal_qualifier.test_idle_with_offsets``, model test
       ``test_cal_model.test_idle_input_with_offsets_freezes_on_power``
   * - R3-2
     - A -1 dBFS tone at 0.2 fs with a -31 dBFS tone exactly at fs/8 passed
       both ratio tests, and the weak tone parked gains and trims at -65 dBc.
     - high
     - A band test in every squares window measures ALT_k, the tapered sum of
       (-1)^n y_k[n], and freezes when more than 2^-17 of the window power
       lies at an odd band centre. The freeze holds until a clean squares
       window.
     - ``test_cal_review.test_two_tones``,
       ``test_cal_qualifier.test_weak_tone_in_band``, unit tests
       ``test_cal_sequencer.band_freeze`` and ``band_freeze_pair``, model
       tests ``test_cal_model.test_weak_odd_tone_in_acquire`` and
       ``test_weak_odd_tone_in_track``
   * - R3-3
     - One channel held back its partner. With channel 1 idle the group never
       left ACQUIRE (enables high 87% of cycles), and with channel 1's ADC in
       reset no window ever started.
     - high
     - Each reference set has its own ACQUIRE or TRACK state and converges
       alone. Windows take only running sets, and the tracking rate follows
       the sets that took part.
     - ``test_cal_sets.test_idle_partner``, ``test_disabled_partner``,
       ``test_partner_in_reset`` (both builds),
       ``test_cal_review.test_idle_partner``,
       ``test_cal_review.test_stopped_partner``, model tests
       ``test_cal_model.test_idle_partner_does_not_hold_back_track`` and
       ``test_stopped_partner_keeps_tracking``
   * - R3-4
     - Gear-3 trims dithered on noise at 0.48 fs. One code alternating is
       -75.2 dBc there, and with 1 LSB rms noise 11 of 40 model seeds missed
       -75 dBc over windows 129 to 144.
     - medium
     - At gear 3 each trim stops on the nearer of the two codes around its
       target, judged by the size of the summed error on either side (the
       stop rule). A band on the error, used first, still left 3 of 40
       seeds short by up to 0.4 dB. With the stop rule every seed passes.
     - ``test_cal_review.test_noise_dither``, model tests
       ``test_cal_model.test_gear_3_dither_over_consecutive_windows``,
       ``test_gear_3_dither_in_acquire_over_seeds``,
       ``test_stop_rule_holds_the_nearer_code``, unit test
       ``test_cal_sequencer.trims_near_the_range``
   * - R3-5
     - Skews of (+2, -2, ..., -2) ps on one large-build channel clamp one
       trim at 0, and re-centering cancelled the other trims' moves, leaving
       them about 9 codes off (-66.5 dBc at 0.48 fs).
     - medium
     - Re-centering never moves toward a limit that a trim sits at, and turns
       away from a limit that a move would push a trim past.
     - ``test_cal_review.test_trim_limit`` (large build), model tests
       ``test_cal_model.test_recentering_yields_at_a_limit``,
       ``test_trim_spread_near_the_range``,
       ``test_random_skews_on_the_large_build``, unit test
       ``test_cal_sequencer.trims_near_the_range``
   * - R4-1
     - A fixed band threshold of 2^-13 let a tone 39 dB down at fs/8 through,
       which at 0.48 or 0.02 fs leaves -64.5 dBc because the skew estimate is
       17.6 dB more sensitive to it there.
     - high
     - The threshold is 2^-17. Every model run that passes the test ends at
       -74.8 dBc or better from 0.02 to 0.48 fs.
     - model test ``test_cal_model.test_band_test_finds_weak_odd_tones``
   * - R4-2
     - White broadband input at w = 10 fails the band test in almost every
       squares window, so gains and skews never update.
     - medium
     - No fix. One window cannot separate a broadband floor from a tone 51 dB
       down. The limit is stated in the calibration specification and listed
       as a known issue.
     - model test
       ``test_cal_model.test_band_test_freezes_white_input_at_short_windows``
   * - R4-3
     - A set frozen by the band test counted as running for the tracking
       rate, so windows ran back to back for ever.
     - high
     - A band freeze counts as frozen for the tracking rate.
     - unit test ``test_cal_sequencer.band_freeze`` (gap checked against the
       model)
   * - R4-4
     - Under a steady band freeze FROZEN and the freeze interrupts toggled on
       every rotation.
     - low
     - The band result holds until the next clean squares window, so a freeze
       gives one FREEZE_ON and one FREEZE_OFF.
     - unit test ``test_cal_sequencer.band_freeze`` (events against the model
       every window)
   * - R4-5
     - A partner that can never converge (a trim clamped at its limit, or a
       band-frozen channel) kept a converged set at the back-to-back rate for
       ever.
     - high
     - A set that has finished 512 windows in ACQUIRE without converging is
       late. A late set counts toward the tracking rate and shows in
       CAL_STATUS.SET_LATE.
     - ``test_cal_sets.test_stuck_partner``, model test
       ``test_cal_model.test_late_set_releases_its_partner``
   * - R4-6
     - A window was discarded for both sets when one channel missed a beat,
       so a channel underflowing once per window stopped its partner.
     - medium
     - Only the set of the channel that missed the beat is dropped from the
       window.
     - ``test_cal_sets.test_faulty_partner``, unit test
       ``test_stats_engine.test_missing_beat``, model test
       ``test_cal_model.test_dropped_set_keeps_partner_updating``
   * - R4-7
     - A taking channel that stopped between the window request and its own
       start marker left the group waiting for it.
     - low
     - Its set is dropped from the window, and the collision table gives the
       outcome.
     - unit test ``test_stats_engine.test_take_bits``
   * - R4-8
     - STATE and CONVERGED read TRACK and 1 while an enabled channel held in
       reset had never converged.
     - low
     - STATE and CONVERGED are taken over the enabled sets.
     - ``test_cal_sets.test_partner_in_reset``,
       ``test_cal_sets.test_disabled_partner``
   * - R4-9
     - The gear-3 band spanned 12 to 17 codes at 0.02 fs, so an 11-code drift
       went uncorrected and gave -60 dBc when the tone moved to 0.48 fs.
     - high
     - The band was scaled by p - c, and later replaced by the stop rule,
       which has no band. With the stop rule and the squares of the
       adjacent window the drift case passes (-72 dBc or lower after the
       step).
     - model test ``test_cal_model.test_drift_at_a_low_tone_then_a_step_up``
   * - R4-10
     - The band came from the last window of the skew sum only, so a 6 dB
       power step made it 0.31 to 2.3 times its width.
     - low
     - Every window of the sum added its own band share. The band is gone
       with the stop rule, whose own scale problem is row R5-1.
     - row R5-1
   * - R4-11
     - A trim outside MIN..MAX (a manual load, or MIN raised) was never
       brought back into range.
     - low
     - Every trim of the set is clamped at each skew update, moved or not,
       with the range interrupt.
     - model test ``test_cal_model.test_recentering_yields_at_a_limit``
   * - R5-1
     - The stop rule keeps sizes of past sums, whose scale follows the
       window length, the number of windows summed, the input power and the
       estimator's sensitivity. After WINDOW_LOG2 went from 10 to 0 in
       TRACK, every held size stood for hundreds of codes, and a trim under
       a drift of 0.03 code per window ended about 22 codes off (about
       -60 dBc).
     - high
     - A held trim forgets its state after 16 held updates. A skew update
       with another w or n drops the partial sum and the stop state, and
       leaving HOLD drops both.
     - model tests ``test_cal_model.test_stop_state_clears_after_sixteen_held_updates``,
       ``test_stop_state_clears_on_a_new_window_length_or_average``,
       ``test_release_from_hold_clears_the_stop_state``,
       ``test_tracking_with_skew_drift``, unit test
       ``test_cal_sequencer.stop_hold_limit_and_rescale``
   * - R5-2
     - The multiplier count of the large build was given per chip where the
       text meant per group.
     - low
     - 6L per group, 48 per group and 96 in all on the large build.
     - none, because the row corrects a count in the text and changes
       nothing in the design
   * - R5-3
     - The results under Results did not cover the new rules, pair mode near
       0.48 of the merged rate or tracking under drift.
     - low
     - The model sweeps were run again with the new rules and their rows
       added.
     - model tests ``test_cal_model.test_large_build_spurs_over_seeds``,
       ``test_tracking_with_skew_drift``, ``test_pair_cal.test_pair_spur_target``
   * - R5-4
     - Whether the turns inside a sum count as settle events was open. With
       SKEW_AVERAGE 9 or more, counting them would converge a set before its
       first gear-3 move.
     - medium
     - Settle events count the stop rule's sign once per sum.
     - model test ``test_cal_model.test_stop_rule_over_summed_windows``,
       unit test ``test_cal_sequencer.random_scenarios`` (bit-exact against
       the model)
   * - R5-5
     - Whether re-centering or the clamp changes the stop state was open.
     - low
     - The state follows the rule's sign alone.
     - unit tests of ``test_cal_sequencer`` (bit-exact against the model)
   * - R5-6
     - A change of SKEW_AVERAGE during a partial sum could end that sum with
       either count.
     - low
     - A skew update with another n drops the partial sum first (row R5-1).
     - model test ``test_cal_model.test_stop_state_clears_on_a_new_window_length_or_average``
   * - R5-7
     - The reading of the gain and skew skip after a squares window that
       made no update was unclear once gains no longer read that window.
     - low
     - Kept as before: the gain and skew updates are skipped when the
       squares window made no update, frozen or overloaded. The rationale
       clause was removed.
     - model test ``test_cal_model.test_clipping_during_acquisition``
   * - R6-1
     - Skew steps above 15 entered the trim moves and the re-centering sum
       raw and were cut to 15 only afterwards. With CAL_GEAR_SKEW (40, 32,
       24, 20), trims (131, 127, 124, 135) and signs (+, +, +, -) the cut
       swallowed the re-centering code: trims (146, 142, 139, 120) against
       (145, 141, 138, 120).
     - medium
     - The skew step is limited to 15 where it enters, before the moves and
       the sum.
     - unit test ``test_cal_sequencer.skew_step_above_fifteen``
   * - R6-2
     - HOLD set and cleared while a window was processed wiped the verdicts
       before the second set's update, and the rotation then went on to a
       squares window.
     - medium
     - Leaving HOLD waits until the window in hand is done, then clears the
       verdicts and starts with a qualifier window.
     - unit test ``test_cal_sequencer.hold_pulse_during_update``
   * - R6-3
     - ENABLE cleared and set again, or the pair mode changed, while a
       window was processed: the window was still counted and offered, and
       the restart reloaded the loops' starting coefficients under a running
       update. The loops also started from the active set while a manual set
       from an earlier commit was still pending.
     - medium
     - The window is dropped. The loops restart as the next window finishes,
       from the coefficients the correction used in that window.
     - unit tests ``test_cal_sequencer.enable_pulse_during_update``,
       ``pair_change_during_update`` and ``enable_with_manual_offer``
   * - R6-4
     - A trim load that only clamped codes into MIN..MAX, or reloaded a
       channel after an acknowledge timeout, was followed by a window about
       20 cycles later instead of 256 cycles after the acknowledge fell.
     - medium
     - The trim controller reports whether an update loaded the bus, and the
       settle wait follows that report.
     - unit tests ``test_cal_sequencer.clamp_only_load_settles`` and
       ``test_trim_ctrl.loaded_follows_the_bus``
   * - R6-5
     - A commit clearing ENABLE, copied in the one cycle in which the
       sequencer had its trim update ready with the controller idle, made
       the controller busy with the manual trims as the update arrived. The
       update was dropped, no applied came, and the sequencer waited for it
       until a core reset, so no window ran after ENABLE rose again.
     - high
     - The update is held until the controller takes it, and is withdrawn
       when ENABLE falls.
     - unit test ``test_cal_trim.enable_cleared_around_trim_update`` (the
       commit swept across that cycle, sequencer with the real trim
       controller)
   * - R6-6
     - With no set running, FREEZE_REASON fell back to every set and kept
       the band flag of a stopped set.
     - low
     - FREEZE_REASON is the OR over the running sets, 0 when none runs.
     - unit test ``test_cal_sequencer.freeze_reason_without_running_set``
   * - R6-7
     - A trim acknowledge that rose after its load had timed out and stayed
       high raised no second CAL_IRQ_TRIM_TIMEOUT, although it blocked the
       channel's next load.
     - medium
     - Such an acknowledge is timed from the same cycle as an answered one
       and reported once more if it is still high after 16T cycles.
     - ``test_collisions.test_trim_ack_outlasts_timeout``
   * - R6-8
     - The start rules did not make the first window after ENABLE rises
       wait for the manual trim load of the commit that set ENABLE, so a
       window could have started on trims still settling.
     - medium
     - States gives the wait. The first window is requested no earlier
       than 256 cycles after the trim controller has finished that load,
       which the RTL already did.
     - ``test_cal_windows.test_enable_trim_wait``
   * - R6-9
     - HOLD set and cleared while a window was processed. The
       specification did not say whether the clears of leaving HOLD came
       before or after that window's updates, nor which verdicts the
       window used.
     - low
     - The clears are made at the end of the window's count cycle, and the
       window uses the verdicts its sets had when its results came in, as
       the RTL does.
     - unit test ``test_cal_sequencer.hold_pulse_during_update`` (offers
       of both sets and the next window's kind), the cycle of the clears
       specification text only
   * - R6-10
     - A commit clearing ENABLE while an offered set was pending: the
       collision table had the pending set still taken at the next marker,
       against the interface specification, where the commit's manual
       offer replaces it.
     - medium
     - The row follows the interface specification and the RTL. A window
       counted in the copy cycle or the cycle after it has its own row.
     - unit test ``correction/test_correction.test_double_offer`` (a second
       offer before the marker replaces the pending set),
       ``test_cal_tap_loop.test_enable_fall_stops_the_taps`` (TAP_ACTIVE
       takes the commit's manual taps after ENABLE falls with the loop
       stepping) and the assertions ``a_offer_from_sequencer`` and
       ``a_offer_from_registers`` of ``rsl_top_chk`` in every simulation. No
       test places the commit while a calibrated set is known to be
       pending.
   * - R6-11
     - Channel 2g+1 in ADC reset with a manual set pending for it as
       ENABLE rose. The specification had the loops start from the
       coefficients the correction holds when the first window starts.
       The RTL loads both channels' active sets when the results of the
       first window are in, so set 1 starts from its old active set, and
       its first offer after the channel runs again replaces the manual
       set that its correction took.
     - medium
     - Each set's loop loads its own correction's active set when the set
       first finishes a window after ENABLE rises or the pair mode changes,
       and States gives that rule. The gears still restart for both sets
       with the first window's results, so the CAL_STATUS gear fields keep
       their group-wide rule.
     - unit test ``test_cal_sequencer.manual_set_pending_on_stopped_channel``
   * - R6-12
     - The pair-mode restart did not say when it happens, from which
       coefficients and trims, whether it applies in HOLD and IDLE, or how
       it meets a window that completes in HOLD.
     - low
     - States gives the RTL's behaviour. The restart acts in RUN and HOLD
       as the sequencer sees the change, drops a window being processed
       unless it is counted by then, and loads the coefficients as the
       next window's results are in. The trims are kept. In IDLE nothing
       restarts until ENABLE rises.
     - unit test ``test_cal_sequencer.pair_change_during_update`` (change
       in RUN while a window is processed), HOLD and IDLE specification
       text only
   * - R6-13
     - Without pair mode the two channels of a window can finish at
       different cycles, and the specification did not say when the
       window's results are in.
     - low
     - Defined as the statistics engine's done, nine cycles after the last
       taking channel's final beat at the tap. The channel that finished
       first can no longer be dropped.
     - unit tests ``stats_engine/test_stats_engine.test_bandwidth_every_lag``
       and ``test_bandwidth_missing_beat`` (done nine cycles after the later
       channel's last beat with the two markers apart, and a missing beat
       after a channel's last read beat does not drop it). The done cycle is
       checked for bandwidth windows only.
   * - R6-14
     - The interface specification kept the set states in HOLD, but a
       window whose results were in before HOLD still completes there and
       can converge a set, make it late or shift a gear.
     - low
     - Both specifications say that the set states change only as a
       window is counted or the loops restart, and are kept in IDLE.
     - unit test ``test_cal_sequencer.hold_pulse_during_update`` (a window
       whose results were in before HOLD completes with its updates and
       offers) and the set-state checker's assertion
       ``a_sets_kept_in_idle`` in every simulation. No test converges a set
       or makes it late in HOLD.
   * - R6-15
     - The specification did not say whether a window's offers, count and
       events come together after both sets' updates, nor when a window
       stops being processed.
     - low
     - They come together in the count cycle, two cycles after the last
       set's update, with the new set states and FROZEN, and processing
       ends there. Only the gear fields move earlier.
     - ``test_cal_windows.test_window_count_timing`` (CAL_WINDOWS and the
       window's CAL_IRQ_STATUS bit change in one cycle). No test checks the
       cycle of the offers against the count, or the two cycles after the
       last set's update.
   * - R6-16
     - A trim acknowledge that rose late after a timed-out load, and fell
       again within 16T cycles, raised nothing, and a window could start
       while the trim it finally took was still settling.
     - medium
     - A timed-out load completes only after the 16T watch window, and the
       256-cycle wait of start rule 3 counts from the end of that window.
       A late acknowledge must rise and fall inside it.
     - unit test ``test_trim_ctrl.late_acknowledge_in_watch``, proof
       ``trim:bmc``
   * - R6-17
     - The late acknowledge of a timed-out load, rising just as the next
       load rose, was taken as that load's answer, so TRIM_ACTIVE showed
       codes the DAC never took.
     - medium
     - No load of the group starts before the watch window has passed.
     - proof ``trim:bmc`` (an earlier form of the proof found the case),
       unit test ``test_trim_ctrl.late_acknowledge_in_watch``
   * - R6-18
     - A trim acknowledge stuck high stopped every skew update of the group,
       so the windows of both sets stopped.
     - medium
     - A channel whose acknowledge is high is blocked. Its moves are dropped
       and the other channel loads alone. In a pair one blocked channel
       drops the whole update. Manual loads still wait for both
       acknowledges.
     - unit tests ``test_trim_ctrl.stuck_acknowledge_outside_pair`` and
       ``pair_drop_when_blocked``
   * - 16
     - The planned estimate (ADJ_(k-1) + ADJ_k) / SQ_k is levelled by the
       gain and skew loops, so the bandwidth loop never moves. In a case
       worked by hand (four tones from 0.1 to 0.4 fs, sub-ADC 0 at 0.98 of
       1.5 fs) two trims take a false 50 fs and s_0 stays at zero. The
       estimate is also first-order in skew and gain.
     - high
     - A lag-2 product from a window kind of its own, combined with SQ_k
       so that first-order gain and skew terms cancel (TILT_k), chosen from
       the model's sensitivity table. The model shows that TILT_k cancels
       them on the small build only and that the sign of its tap term
       depends on the input spectrum. On the target input the sign is
       reversed, and a prototype loop ran the taps to the clamp and left
       images at -48.4 dBc. No second-order statistic blind to the front
       end can tell an error at f from one at fs/2 - f, so TILT_k is
       replaced by the model
       rule, which reads u_k through a single-pole front-end model from the
       lag products up to lag 4 and the set's correlations. In the model
       prototype it reaches -77.9 dBc on the target input but misses on
       three of seven runs and on 3 of the 16 random tone sets.
     - model tests ``test_cal_bandwidth.test_tilt_cancels_gain_and_skew``,
       ``test_tilt_keeps_skew_terms_on_the_large_build``,
       ``test_balance_of_the_lag2_loop``,
       ``test_prototype_on_the_target_input``,
       ``test_image_side_is_not_identifiable``,
       ``test_model_rule_in_closed_loop`` and
       ``test_model_rule_over_random_spectra`` (both fail in some cases, in
       the known issues). The built loop follows the hardware plan, and its
       multi-tone runs are ``test_cal_tap_loop.test_multi_tone_target``
       (RTL) and ``test_cal_tap_loop_model.test_target_input_with_the_loop``
       (model). Both miss the target on the small build and are in the
       known issues.
   * - 17
     - A dead zone scaled by the mean correlation is negative for one tone
       at 0.26 fs and tiny near fs/4. Worked by hand, s_k walks to its clamp
       with one tone and the set never converges.
     - high
     - The loop updates only while the spread rho2 - (2 rho1^2 - 1) of the
       set exceeds a threshold (zero for one tone), and any dead zone scales
       with the power.
     - model tests ``test_cal_bandwidth.test_spread_of_one_tone`` (0.02,
       5/24, 0.2475, 0.26 and 0.48 fs), ``test_spread_of_many_tones`` and
       ``test_prototype_holds_the_taps_on_one_tone`` (400 windows of the
       model prototype at 0.2475 and 0.26 fs). With the loop built,
       ``test_cal_tap_loop.test_one_tone_holds_the_taps_in_track`` (0.2475
       and 0.26 fs, taps within two gear-3 steps over 8 TRACK windows, 64
       with ``RSL_LONG=1``), ``test_cal_tap_loop.test_single_tone_with_the_loop``
       and model test
       ``test_cal_tap_loop_model.test_one_tone_in_track_holds_the_taps``
       (1,000 TRACK windows).
   * - 18
     - Bandwidths of 1.5 fs with 2% mismatch are beyond one symmetric tap
       and a delay. The model's best fit leaves the image near 0.48 fs at
       -67.1 dBc in the alternating pattern.
     - high
     - The target corner is 2 fs with 1% mismatch, where the best fit
       leaves -78.1 dBc against -69.0 dBc with gain and delay alone. The
       ideal fit is computed before any loop design.
     - model test ``test_cal_bandwidth.test_ideal_reach_table``. The
       closed-loop figures at this corner are from
       ``test_cal_tap_loop.test_multi_tone_target`` and
       ``test_multi_tone_loop_off`` (-71.3 dBc with the loop and -68.8 dBc
       without, alternating pattern, small build). The first fails and is in
       the known issues.
   * - 19
     - Worked by hand: at a release, relock, underflow or ADC reset, lane 0
       of the first beat would use a sample from before the flush, and tap
       registers held while s was zero would feed stale operands once s
       became nonzero (24 LSB of error).
     - high
     - A continuity flag with every beat, and a zero tap term for a
       sample without both neighbours. The tap registers run from the offer
       of a set with a nonzero s.
     - ``test_tap.test_tap_ramp_breaks`` (flush, ADC reset and underflow)
       and ``test_tap.test_tap_ramp_relock`` (lock, relock and an ADC reset
       while locked), both in ramp mode with odd h and every beat
       checked, ``test_tap.test_tap_after_zero_stretch`` and
       ``test_tap.test_tap_enable_at_swap_edge`` (nonzero s committed after
       zero stretches, also at the first marker after the offer), both
       builds, and model test
       ``test_cal_bandwidth.test_sample_without_a_neighbour_takes_no_tap_term``
   * - 20
     - Worked by hand: with the tap after the gain, the last sample of the
       old frame would use a neighbour corrected with the new set, so a swap
       leaks across the frame boundary.
     - medium
     - The tap works on the raw samples ahead of the offset and gain, so
       each output depends only on its own sub-ADC's set.
     - ``test_tap.test_tap_gain_step`` (eight manual commits alternating
       between gains of 0.3 to 0.55 and 1.7 to 2.0 with nonzero s, markers
       on two or more lanes other than 0, every sample on
       both sides of each marker against the model) and
       ``test_tap.test_tap_single_lanes`` (swaps from nonzero to zero s at
       markers inside a beat), both builds, and model test
       ``test_cal_bandwidth.test_tap_against_plain_integers``
   * - R7-1
     - A lone -1 dBFS tone far from every multiple failed the drift test at
       w = 12 to 18 (0.1875 fs at w = 12 on the small build). The ramp rose
       inside each taper step, so the ramp-times-taper weight carried a
       sawtooth at multiples of 2^(10 - w) of the sub-ADC rate.
     - high
     - RAMP_k adds the running sum once per taper step, so the ramp steps
       with the taper, M_k = 1025 SUM_k - 2 RAMP_k and the scale of the test
       is w + 3 log2 Lr - 8 + h. RAMP_k shrinks from 54 to 44 bits.
     - model test ``test_cal_model.test_drift_test_passes_lone_and_far_tones``,
       unit test ``test_stats_engine.test_drift_flags`` (w = 11 and 12) and
       every squares window at w = 11 in that unit test
   * - R7-2
     - A white input of full power failed the drift test at every window
       length, so software could no longer calibrate a broadband input at
       w = 20 as the band test allows.
     - medium
     - The threshold rises by 2^1 for every two steps of w (h above). In the
       model a white input passes at w = 20, a tone 50 dB down at 1 bin is
       caught up to w = 16 and one 30 dB down at every w.
     - model tests ``test_cal_model.test_drift_test_level_and_white_input``
       and ``test_drift_test_at_longer_windows``
   * - R7-3
     - HOLD stops the statistics engine, but a window whose results are in
       is processed in HOLD and needs the drift flag of its squares window.
     - medium
     - The drift unit has no stop input and always finishes the test of a
       window whose results are in. A dropped window drops its flag. The
       specification says so.
     - checker ``rsl_stats_drift_chk`` (the unit ends within its bound once
       started), no test holds the group during the drift pass
   * - R7-4
     - The enable bound of TRACK did not count the drift unit, which is
       busy for up to 4 Lr + 56 cycles after the results of a squares
       window are in.
     - low
     - The specification gives those cycles and places them within the
       processing of the window, while the qualifier works. The bound of
       the Tracking rate section is not changed.
     - ``test_cal_track.test_track_power``, which counts the drift unit's
       busy span with the other enables (5.18% on the small build)
   * - R7-5
     - The specification did not say what a tone between the multiple and
       0.5 bin off it does. One 30 dB down 0.01 bin off fs/4 is not frozen.
     - low
     - The specification gives the edge of the test (0.02 bin at 30 dB
       down, 0.2 bin at 50 dB down at w = 10) and the lag of the offsets
       inside it, with the model's figures.
     - model test ``test_cal_model.test_drift_edge_near_the_multiple``
   * - R7-6
     - The Statistics section gave the accumulators other widths (SUM_k 36,
       SQ_k 51, PS_k 38 bits) than the width table, which calls a value that
       does not fit its width a design error.
     - low
     - Statistics refers to the width table, and the table says which
       widths belong to the statistics engine's accumulators.
     - model range assertions at every width of the table, run by
       ``test_cal_widths``
   * - R7-7
     - R = W10 * sum SQ_k reaches 2^77.04, but the text said the qualifier
       runs on a 76-bit adder.
     - low
     - The table says that R is never formed whole (the band test compares
       shifted parts) and gives the width of every part.
     - ``test_cal_widths`` and ``test_cal_bands.test_band_freeze``
   * - R7-8
     - The text said that no compare forms a product at full width, but the
       tone tests formed m (D + S) and m (D + S - V) at 73 bits.
     - low
     - The tone products are formed in chunks, and the table lists them.
     - ``test_cal_widths`` and ``test_cal_qualifier.test_band_centre_inside_outside``
   * - R7-9
     - The table left out intermediates that the RTL holds: m (D + S),
       PS_k^2, SUM_k^2, ALT_k^2, step * W and Lr * E_k. Lr * E_k reaches
       2048 Xm (2^78.1) with X_j = +Xm for j < 8 and -Xm for j >= 8 at
       Lr = 16, wider than e_k.
     - low
     - Every intermediate is in the table with its bound (Lr * E_k 81 bits
       signed), inside the update's 84-bit adder.
     - ``test_cal_widths`` (the split-sign pattern at Lr = 16)
   * - R8-1
     - An enabled write side in ADC reset during START (stopped at c_rel - 20
       and running again before c_rel) let the FSM lock with ALIGNED set
       while that channel ran free at a wrong index (221 expected, 213 seen,
       small build, four-chip testbench).
     - high
     - The FSM latches a stop of an enabled write side from the request to
       the release and fails the start with START_LATE.
     - ``test_align_collisions.test_adc_reset_in_flush_and_settle``, unit
       tests ``test_align_fsm.test_stop_before_release``,
       ``test_stop_at_release``, ``test_stop_after_release``
   * - R8-2
     - A stop seen in the very cycle in which ``div_reset_req`` rises gave
       START_LATE in the RTL, while the specification counted stops only
       from the cycle after the rise.
     - low
     - The specification counts the rise cycle, as the FSM does.
     - unit test ``test_align_fsm.test_stop_in_request_rise_cycle``
   * - R8-3
     - After a dropped squares window (HOLD set in its last cycle and
       cleared two cycles later) the engine accepted the next request while
       the drift unit still read the lane accumulators, and the new window
       cleared them (the drift checker's lane-hold assertion fired).
     - medium
     - The engine takes no request and reports busy while the drift unit
       runs.
     - unit test ``test_stats_engine.test_window_waits_for_drift`` and the
       drift checker
   * - R8-4
     - The drift checker sampled the mean one cycle after the drift unit
       reads it, so a carry left in the mean's accumulator in the read cycle
       would not fire it.
     - low
     - The checker looks at the read cycle.
     - ``rsl_stats_drift_chk`` in every drift unit test
   * - R8-5
     - When ENABLE fell or the pair mode changed while a set's update ran,
       the update finished and could shift a gear, so the CAL_STATUS gear
       fields changed in IDLE (from 74 cycles after the copy cycle on the
       small build).
     - medium
     - A dropped window aborts its update at once, with no further change to
       gears, counts, coefficients, trims, stop state or partial sums.
     - ``test_cal_corners.test_gears_kept_after_enable_falls``, unit test
       ``test_cal_sequencer.enable_falls_in_every_pass`` and the sequencer
       checker
   * - R9-1
     - With the curvature term on, a second tone 40 dB down 1/6 bin off
       fs/2 at phase 0 (or 53 dB down 1/3 bin off at 0.1 rad) passes both
       terms (curvature margins -2.1 to -3.9 dB) and hands the offset loop a
       -40.1 dBc (-53.4 dBc) pattern. Arriving in TRACK it passes 20 of 20
       squares windows and channel 0 ends at -40.4 dBc (-48.6 dBc), and on
       the large build channel 1 ends at -41.8 dBc. A tone
       50 dB down 0.5 bin off is missed at 11 of 90 phases at w = 14 and 35
       at w = 16.
     - high
     - Proposed, not adopted: start each squares window a pseudo-random 0
       to 3 markers late and hold a drift freeze for several squares windows
       after the last failing one. The specification now claims the term
       only from 0.4 to 2 bins for w <= 12.
     - model tests ``test_cal_drift.test_blind_spot_tones_with_curvature``,
       ``test_blind_spot_tone_in_track_with_curvature``,
       ``test_curvature_at_longer_windows`` (fail, known issues),
       ``test_curvature_from_0_4_bin`` (passes)
   * - R9-2
     - With the curvature term on, a lone -1 dBFS tone 6.5 or 7.5 bins off
       fs/2, outside the tone test's band, fails the drift test at 6 or 7 of
       18 phases (up to +1.9 dB) on both builds and in pair mode, from the
       near sidelobes of the parabola. In the closed loop a steady tone
       6.5 bins off keeps the small build in ACQUIRE at -34.5 dBc, and one
       6.55 bins off raises CAL_IRQ_FREEZE_ON 16 times in 300 windows.
     - medium
     - Proposed, not adopted: an even weight with the taper's own
       sidelobes, the taper times (cos 2 pi t - k), and a lone-tone sweep up
       to fs/2.
     - model test
       ``test_cal_drift.test_curvature_passes_a_lone_tone_beside_the_half_rate_band``
       and ``test_curvature_lone_tone_beside_the_half_rate_band_in_closed_loop``
       (fail, known issues)
   * - R9-3
     - As built, for w > 10 the held taper leaks a lone tone near
       j fs/Lr +- m fs/(Lr 2^(w-10)) into SUM_k. On the small build a -1 dBFS
       tone at 0.2343903 fs (w = 14) passes the drift test at every phase
       with a -63.1 dBc offset pattern, and in the closed loop it ends at
       -70.1 dBc in TRACK. At w = 12 a tone at 0.1874390 fs ends at
       -62.4 dBc, and one at 0.1876221 fs fails the drift test in every
       squares window and never leaves ACQUIRE (-34.5 dBc). The target in
       TRACK is -72 dBc.
     - high
     - Proposed, not adopted: interpolate the taper linearly between table
       entries for w > 10 and make the ramp and parabola smooth within a
       step. The Taper section now limits its -90 dB claim to w = 10.
     - model tests ``test_cal_drift.test_lone_tone_beside_a_hold_image``
       and ``test_lone_tone_beside_a_hold_image_in_track`` (fail, known
       issues), ``test_lone_tone_on_a_hold_image`` and
       ``test_lone_tone_away_from_the_hold_images`` (pass)
   * - R9-4
     - The plan put one set's test at 2 Lr + 34 cycles against the
       qualifier's 8 Lr + 49, but the sets are tested in series, so the
       second flag is ready after 4 Lr + 68 cycles, 84 against 81 on the
       small build. The qualifier waits for the drift unit at that point,
       so no stale flag is taken, but the claim that the window timing does
       not change and the three 4 Lr + 56 figures are wrong there.
     - medium
     - The Curvature part now gives the wait (3 cycles, or 5 with a shared
       squarer) and the new bound. Proposed, not adopted: overlap the two
       sets' passes (about 4 Lr + 34 cycles).
     - none yet. The wait in ``rsl_qualifier`` was read, not simulated, and
       the timing can only be tested once the RTL has the term.
   * - R9-5
     - The plan said a constant gives C_k = 0 before rounding, but
       32 sum TAPER[j] x_j^2 - 2574877 W10 = 192154, so C_k = 192154 y
       2^(w-26) (2.93 y at w = 10). A bench check written from the sentence
       would fail.
     - low
     - The Curvature part states the residual. The test itself needs no
       change. By hand, with +-32 LSB offsets at w = 10 on the small build
       the residual adds about 24,000 to G, where a window at the floor
       fails from about 1.2 x 10^10.
     - model test ``test_cal_drift.test_curvature_residual_of_a_constant``
   * - R10-1
     - The draft enabled "the tap's own registers of a lane" only while that
       lane's set had a nonzero s. Lane 0's left neighbour (lane L-1 of the
       previous beat) would then sit in a register of lane L-1, which never
       loads when only s_0 is nonzero, so every fourth sample would use a
       stale neighbour (up to 250 output codes). When the enable fell at a
       swap to zero, beats ahead of the marker still in the pipeline would
       lose their tap term.
     - high
     - The raw sample registers (the beat, the previous beat's last lane and
       the partner's beat) load with every valid beat, and only a lane's own
       second difference, h and product are gated. Each beat carries the
       enable it saw through the pipeline, so a beat formed with the tap on
       keeps its term. The interface specification (Tap, Power) says so.
     - ``test_tap.test_tap_single_lanes`` (nonzero s on lane 0 only, on lane
       L-1 only, and swaps to zero with the marker inside a beat),
       ``test_tap_collisions.test_tap_enable``, both builds, and the
       correction checker
   * - R10-2
     - A TAP committed in the same commit as ENABLE would be lost for the
       whole run, because the loops loaded the correction's active tap,
       which the correction had not yet taken from the commit's offer.
     - medium
     - The loops load the committed manual TAP with the offsets and gains.
     - ``test_tap.test_tap_committed_with_enable``,
       ``test_tap_collisions.test_tap_calibration`` and the calibration unit
       test ``test_cal_sequencer.taps_loaded_with_the_coefficients``
   * - R10-3
     - The ramp rule added the rounded tap term (h d_r + 2^13) >>> 14, which
       is zero for |h d_r| up to 8191, so a wrong neighbour at a relock
       (d_r = -16 with h = 31) would not show in the ramp check.
     - medium
     - In ramp mode the product is added unshifted, (x + h d_r) mod 2^12,
       and the ramp tests use an odd h.
     - ``test_tap.test_tap_ramp_breaks``, ``test_tap.test_tap_ramp_relock``
       and ``test_tap.test_tap_pair_ramp``
   * - R10-4
     - The correction and the framer might switch PAIR_MODE on different
       beats, so beats formed under one order would be merged under the
       other.
     - medium
     - Each beat takes the group's mode as it enters the correction and
       carries it to the framer, which merges by the beat's own flag. The
       flush starts with the request, so up to six beats are still in the
       correction when the mode changes, and they leave in the format their
       terms were formed in. A beat whose mode differs from the previous
       beat's is not linked to it.
     - unit test ``test_correction`` (pair mode switched in mid-stream both
       ways, the pair flag of every beat compared), the correction checker
       (``a_pair_follows_beat``) and ``test_pair_mode`` (pair mode changed
       while locked)
   * - R10-9
     - With g = 65535, s = -2048 and an offset of 8191 quarter LSB the
       33-bit sum would overflow.
     - low
     - No fault: OFFSET is 10 bits (-512 to 511 quarter LSB), so the sum
       stays below 2^32 in magnitude. The specification now gives h the
       range -8192 to 8188.
     - ``test_tap.test_tap_random`` (extremes of x, o, g and s) and
       ``test_tap_collisions.test_tap_swap`` (g = 65535 with s = -2048)
   * - R10-11
     - A word dropped on overflow and a phase move under the alarm policy
       lose samples while the read side keeps popping, so the tap links
       across the jump.
     - low
     - The specification states that these do not unlink. Both are lock
       losses and clear the aligned flag, and the data around them is
       already wrong.
     - none. No test drops a word on overflow or moves the phase under the
       alarm policy with nonzero taps, because both are lock losses after
       which the data are already wrong.
   * - R10-15
     - Switching RAMP_EN in mid-run paired the first ramp sample with a data
       sample, so its lane differed from the ramp value.
     - low
     - A beat whose ramp flag differs from the previous beat's is not
       linked.
     - ``test_tap.test_tap_ramp_switch`` and unit test ``test_correction``
   * - R10-5
     - Pair mode has no bandwidth rule. With 16 sub-ADCs at 9.2 GS/s the
       front ends sit at 1 fs of the merged rate, where one tap per sub-ADC
       leaves -66.5 dBc at best, and the rows, kappa and windows are defined
       for 4 and 8 sub-ADCs of one channel only.
     - medium
     - The loop holds its taps in pair mode, and pair mode has no bandwidth
       target. The model confirms -66.5 and -69.5 dBc for the two
       alternating patterns (-58.4 and -61.4 dBc with gain and delay alone).
     - model test ``test_cal_bandwidth.test_pair_mode_ideal_reach``. The
       hold in pair mode: ``test_cal_tap_loop.test_pair_mode_ignores_the_loop``
       (large build), unit test ``test_cal_tap_steps.pair_mode_holds_the_taps``
       and model test ``test_cal_tap_loop_model.test_pair_mode_holds_the_taps``.
   * - R10-6
     - The mode gate admits inputs whose estimate is mostly noise. Two tones
       with the second 10 or 13 dB down and five low-band tones pass both
       gates with mode gains of 1.2e-3 to 2.5e-3, and one window's estimate
       then scatters by about 37 to 77 codes rms.
     - medium
     - A mode sums its numerators and squared gains over the windows since
       its last step and steps once the summed gain reaches (1/256)^2. The
       weak inputs take 7 to 31 product-lag windows per step, the target
       input about one. Their taps stayed within 13 codes in 256 windows.
       With a second tone 13 dB down the images miss -75 dBc, as they do
       with the loop off.
     - model tests ``test_cal_bandwidth.test_weak_inputs_sum_over_windows_before_a_step``
       and ``test_plan_on_weak_inputs`` (the 13 dB case fails, in the
       known issues)
   * - R10-7
     - Bandwidth windows are not budgeted against the 128-window
       acquisition target. One window in four goes to the bandwidth loop
       while the gain and skew loops still acquire, and the tracking rate
       with bandwidth windows is not stated.
     - medium
     - Bandwidth windows run only once the gain and skew loops of every
       running set are at their last gear, so acquisition up to then does
       not change. In TRACK the rotation has four windows, each with the
       tracking gap. On the single tones of the acquisition target the
       images stay at -88.5 dBc or lower after 128 windows. The plan then
       misses -75 dBc on the multi-tone inputs after 128 windows and on
       the target input after 256 windows (-71.5 dBc on average over four
       seeds), because one partner lag per window leaves too few steps.
     - model tests ``test_cal_bandwidth.test_plan_leaves_the_single_tone_target_at_128_windows``,
       ``test_plan_in_closed_loop`` (128 and 256 windows, most rows fail,
       in the known issues), ``test_plan_over_random_spectra`` (fails) and
       ``test_plan_options_on_the_target_input``. The drift test with
       bandwidth windows is not run.
   * - R10-8
     - Starting gain errors of +-2% give X_k(m) a second-order term that the
       rule reads as a bandwidth error of about 1.1% on the low-band set,
       and the large gears move the taps up to 35 codes the wrong way.
     - low
     - As R10-7, the bandwidth windows wait for the last gears of the gain
       and skew loops.
     - model test ``test_cal_tap_loop_model.test_loop_waits_for_gear_3_of_gain_and_skew``
       and unit test ``test_cal_tap_steps.rotation_before_the_last_gears``
       (no bandwidth window before gear 3 of the gain and skew loops). No
       test sets the starting gains alone.
   * - R10-10
     - A bandwidth step computed after the window could land after ENABLE
       falls, after a pair-mode change or after a relock.
     - low
     - The rule engine runs inside the processing of the bandwidth window,
       and the new taps are offered in that window's own count cycle
       (calibration specification, Bandwidth loop, Timing). ENABLE falling
       or a pair-mode change drops the window while the rule runs, so no
       step is offered. The rule's state clears where the gears restart,
       when a window start reads TAP_EN clear and when HOLD clears. A set
       that stops keeps its part of the state, which is a known limit.
     - ``test_cal_tap_loop.test_enable_fall_stops_the_taps``,
       ``test_cal_tap_loop.test_pair_mode_ignores_the_loop`` (pair mode with
       TAP_EN set keeps the manual taps), unit test
       ``test_cal_tap_steps.enable_falls_during_the_rule`` and model test
       ``test_cal_tap_loop_model.test_hold_and_enable_clear_the_rule``.
       ``test_tap_resets.test_adc_reset_in_the_loop`` stops one set with the
       loop running and ``test_cal_tap_loop.test_ramp_with_the_loop``
       relocks with it enabled, but neither looks for a step after the
       stop.
   * - R10-12
     - About 1,600 set-level multiply-adds per bandwidth window on the large
       build do not fit one multiplier within the following window, and the
       window forms 112 products per channel at full rate.
     - low
     - One partner lag per bandwidth window on the existing lane
       multipliers, so no multiplier is added and no set-level product is
       decimated. The bit-exact rule needs 392 multiplies for both sets of a
       large-build group, scheduled in 412 cycles (221 on the small build).
       As built, the rule engine runs inside the processing of the
       bandwidth window, whose own count cycle offers the step, and the
       tracking gap after that window is longer (calibration specification,
       Bandwidth loop).
     - model tests ``test_cal_bandwidth.test_plan_operation_count``,
       ``test_reciprocal_is_exact_for_every_power`` and
       ``test_row_table_matches_its_generator``
   * - R10-13
     - A zero D_k, for example D = (0, 0, -2, +2) from c_1 = e_1 = +1 and
       c_2 = -1, has no defined step.
     - low
     - A sub-ADC with D_k = 0 holds its tap, the zero counts as a settle
       event and the re-centering still runs.
     - model test ``test_cal_bandwidth.test_zero_direction_holds_the_tap``
   * - R10-14
     - The example of the limit of a blind statistic uses 0.1 and 0.4 fs,
       an image pair that the alias-free test sets exclude, so it does not
       explain the failures on those sets.
     - low
     - The specification says so and states the limit for alias-free
       inputs (a few lags give a few moments of the error over the
       spectrum). No alias-free example was found.
     - ``test_cal_bandwidth.test_image_side_is_not_identifiable`` keeps the
       image-pair example. None for the alias-free limit.
   * - R11-1
     - With channel 2g+1 frozen on low power from its first window, its gain
       and skew stay at gear 0, so a loop due only when every running set is at
       gear 3 never runs, and set 0 cannot converge and runs back to back until
       it is late.
     - high
     - The loop is due over the running sets that are neither frozen nor late,
       and only ready sets feed the rule.
     - ``test_cal_tap_steps.frozen_partner_leaves_the_loop_due`` (sequencer
       unit bench), model test ``test_cal_tap_loop_model.test_loop_due_over_the
       _sets_neither_frozen_nor_late``
   * - R11-2
     - With one tone the spread gate stops every bandwidth window, the tap gear
       never shifts, and a convergence that needs the taps at gear 3 never
       comes.
     - high
     - The taps take no part in convergence.
     - ``test_cal_tap_loop.test_one_tone_holds_the_taps_in_track`` (TRACK
       reached with the loop on), ``test_cal_tap_rule.one_tone_shuts_the_gate``
   * - R11-3
     - A weak second tone needs about 440 windows of tap steps before the tap
       gear reaches 3, so a set with nothing stuck turned late at 512 windows.
     - medium
     - As R11-2.
     - model test ``test_cal_tap_loop_model.test_taps_take_no_part_in_convergence``
       (the target input reaches TRACK at window 164 with the loop and 134
       without)
   * - R11-4
     - TAP_EN set after both sets reached TRACK left the taps at gear 0 for
       good, since gears shift only in ACQUIRE.
     - medium
     - The tap gear shifts under SHIFT in TRACK as well, and clears when a
       window start reads TAP_EN clear.
     - ``test_cal_tap_steps.steps_recentre_clamp_and_gears`` and
       ``tap_en_falls_and_rises``
   * - R11-5
     - A set frozen by the band test of its squares window, with a passing
       verdict, still fed the rule.
     - medium
     - A set feeds the rule only when it is not frozen in the sense of Freeze
       (verdict, band test, overload).
     - model test ``test_loop_due_over_the_sets_neither_frozen_nor_late``
   * - R11-6
     - The long tracking gap after every window while TAP_EN is set slowed the
       skew loop's drift tracking by about 2.2 at w = 10.
     - medium
     - The long gap follows only an adjacent window that makes the loop due and
       a bandwidth window. The drift target was not run with the loop on.
     - ``test_cal_tap_loop.test_track_power_with_the_loop`` (enables only)
   * - R11-7
     - The interface specification still said that the loop was not built and
       that taps do not change while the calibration runs.
     - medium
     - Manual and calibrated taps rewritten: bandwidth windows offer the new
       taps, TAP_ACTIVE follows them.
     - ``test_cal_tap_loop.test_loop_on_matches_the_model``
   * - R11-8
     - The spread gate reads the stored rho_2, so after a change from many
       tones to one tone just after a lag-2 window the next product-lag windows
       can step up to twice with old sums.
     - low
     - None. Listed under Known limits in the calibration specification.
     - none. Model test
       ``test_cal_tap_loop_model.test_spread_gate_from_the_stored_correlations``
       checks the gate on stored rho_1 and rho_2, but no test changes the
       input from many tones to one, because the case is left as a known
       limit.
   * - R11-9
     - A set that stops keeps its rule state, so its first product-lag window
       after it runs again can step on sums from before the stop. The same held
       for HOLD.
     - low
     - Leaving HOLD clears the rule's state. A set's stop does not, and that is
       listed under Known limits.
     - ``test_cal_tap_steps.hold_discards_a_bandwidth_window``
   * - R11-10
     - Which values of CLAMP, SPREAD, CAL_GEAR_TAP and TAP_EN a window's
       processing uses, and which gap follows, when a commit lands during it.
     - low
     - The values read at the window's own start. Collisions in the interface
       specification.
     - ``test_cal_tap_steps.tap_en_falls_and_rises``
   * - R11-11
     - Whether a discarded or dropped bandwidth window advances the lag
       schedule, and whose schedule it is.
     - low
     - One schedule per group, advanced by a counted bandwidth window only.
     - ``test_cal_tap_steps.rotation_when_the_loop_is_due``
   * - R11-12
     - When x_k(1) counts as valid.
     - low
     - An adjacent share since the rule's last clear.
     - unit bench ``test_bw_rule`` against FixedRule
   * - R11-13
     - The window kind when a bandwidth window's start reads TAP_EN clear, or
       after HOLD clears.
     - low
     - A qualifier window.
     - ``test_cal_tap_steps.tap_en_falls_and_rises`` and
       ``hold_discards_a_bandwidth_window``
   * - R11-14
     - GEAR_TAP with no set running, in pair mode and with TAP_EN clear.
     - low
     - As the other gear fields, and 0 in pair mode and with TAP_EN clear.
     - ``test_cal_tap_loop.test_pair_mode_ignores_the_loop`` and
       ``test_loop_off_matches_the_model``
   * - R11-15
     - Whether settle events count on sign(D_k) or on the net move, and whether
       a step that changes no tap makes an offer.
     - low
     - On sign(D_k). Only a change is offered.
     - ``test_cal_tap_steps.steps_recentre_clamp_and_gears``
   * - R11-16
     - The cycle of CAL_IRQ_TAP_RANGE, a tap already beyond CLAMP, and the
       width of s_k + step.
     - low
     - The count cycle. Such a tap is pulled in at once and raises the
       interrupt. s_k + step at 13 bits, the total at 16.
     - ``test_cal_tap_loop.test_tap_clamp``, model test
       ``test_tap_sums_fit_their_widths``
   * - R11-17
     - The length and results-in cycle of a bandwidth window, which reads beats
       past its end, and a stop inside those beats.
     - low
     - Given in Windows and States. A missing beat there drops the channel.
     - unit tests ``stats_engine/test_stats_engine.test_bandwidth_every_lag``,
       ``test_bandwidth_back_to_back`` and ``test_bandwidth_missing_beat``
   * - R11-18
     - A set that stops and runs again between the adjacent and the bandwidth
       window has no verdict, so it was not frozen and fed the rule.
     - low
     - A set also needs a passing verdict.
     - none. No test stops and restarts a set between the adjacent and the
       bandwidth window.
   * - R11-19
     - The step's sums at 14 bits could not hold the set's total (down to
       -17,404 on eight sub-ADCs).
     - low
     - s_k + step at 13 bits, the total at 16.
     - model test ``test_tap_sums_fit_their_widths``
   * - R11-20
     - The long gap after an adjacent window in which no share ran was not
       defined.
     - low
     - The long gap follows every adjacent window that makes the loop due.
     - ``test_cal_tap_steps.long_rule_within_the_budget``
   * - R11-21
     - A clear that kept the taps' last nonzero signs could count the first
       step after it as a reversal.
     - low
     - The clear also clears the last signs.
     - unit tests ``test_cal_tap_steps.tap_en_falls_and_rises`` and
       ``hold_discards_a_bandwidth_window`` (GEAR_TAP against the model
       window by window after a clear) and model test
       ``test_cal_tap_loop_model.test_tap_en_clear_at_a_window_start_clears_the_rule``
       (settle counters cleared). No test picks a first step that would
       count as a reversal only with the old signs.
   * - R12-1
     - A clear during the rule engine's front half, or with its start, left
       busy high for good.
     - high
     - A clear aborts the engine at any point with no done or step.
     - ``test_bw_rule`` clear cases, both builds
   * - R12-2
     - A clear during the back half was undone: the back half wrote back sums
       copied before the clear and could offer a step.
     - high
     - The back half takes the clear, and its writes, done and step are
       blocked.
     - ``test_bw_rule`` clear cases and the rule engine's checker
   * - R12-3
     - A set power total below 2^15 gave a wrong reciprocal without a flag.
     - medium
     - Such a set is skipped in the window (specification, Bandwidth window),
       in the RTL and in FixedRule.
     - ``test_bw_rule`` low-power case
   * - R12-4
     - The model's operand check rejected -2^(b-1), the value its own hold
       returns, so saturated windows stopped the model.
     - low
     - Check relaxed. An adversarial case with full-range taps was added.
     - ``test_bw_rule`` adversarial case
   * - R12-5
     - Five one-cycle paths in the back half took 1.9 to 6.6 ns.
     - medium
     - Sums registered before their holds and compares.
     - ``make synth``
   * - R12-6
     - A divide by two on a signal in the direction logic.
     - low
     - A shift.
     - lint and ``test_bw_rule``
   * - R12-7
     - Two front-half registers had no enable and four control registers no
       reset.
     - low
     - Enables and resets added.
     - ``test_bw_front``
   * - R12-8
     - The back half is past the file-length guide and had no checker.
     - low
     - A bound checker with the pairing assertion was added. The file is not
       split yet (known issues).
     - ``test_bw_back`` with the checker bound

Release bound, pair mode and free channels
------------------------------------------

A fresh reading of the specification changes for the release occupancy bound
(11 words), the pair mode of each beat, the ramp-flag linking in pair mode,
a free channel's index under a new P and the frame grid after the START
re-phase gave the rows marked R13. The RTL was left as it is, and every row
was closed in the specifications by stating what the design does.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R13-1
     - OCC_MIN = 12 with OCC_MAX = 15 passes the configuration check
       (OCC_MIN > OCC_MAX), although no occupancy lies in
       12..min(15, 11). Every alignment ends in ERROR with cause OCCUPANCY,
       and IRQ_CONFIG_ERROR never fires.
     - medium
     - The check is kept on the fields as written. The interface
       specification (Alignment) now says that an OCC_MIN above
       min(OCC_MAX, 11) passes it and makes every release fail with cause
       OCCUPANCY.
     - unit tests ``align/test_align_fsm.test_occupancy_floor_above_sustain_bound``
       (OCC_MIN 12, OCC_MAX 15, occupancy 11 and 12, no IRQ_CONFIG_ERROR)
       and ``test_release_occupancy_bound``
   * - R13-2
     - The text kept the old frame phase in the first START cycle s and
       blanked the announcement for s, so the announcement made in s for
       s+1 seemed to come from the old count. With L = 8, F = 24 and the
       divider edge at 10,005, a pending trim load could then rise in a
       cycle off the new grid.
     - medium
     - The first START cycle already holds the re-phased grid, and the last
       SETTLE cycle is the last with the old one. No announcement is made in
       a SETTLE cycle, so a boundary in s is never announced, and the
       announcement made in s for s+1 comes from the re-phased count
       (Alignment timing and Trim load handshake).
     - every lock in ``align/test_align_fsm`` checks the frame boundaries
       from the first START cycle on against the divider edge's grid, and
       ``test_align_limits.test_short_frames_commit_in_settle`` copies a
       commit made in the last SETTLE cycle and loads the trims with the
       trim controller's checker bound (a load rises only in an announced
       boundary cycle). No test holds a trim load pending across s.
   * - R13-3
     - A request high in cycle r alone (ACK_TIMEOUT = 0, or ALIGN_STOP with
       command cycle r) still changes ``afe_pair_mode`` in r+1, against
       "changes only while ``div_reset_req`` is high".
     - medium
     - Pair-mode select gives the exact rule: ``afe_pair_mode`` loads at the
       end of every cycle in which ``div_reset_req`` is high, so the new mode
       shows from r+1 also after a one-cycle request.
     - ``test_pair_mode.test_pair_merge``, ``test_pair_mode_off_again`` and
       ``test_pair_both_groups_drop_lower`` (change in r+1, only with the
       request high). No test ends a request in its first cycle.
   * - R13-4
     - A core reset clears PAIR_MODE, so ``afe_pair_mode`` falls with no
       request.
     - low
     - ``afe_pair_mode`` is listed with the flops that fall at the first
       clock edge of a core reset (Core reset alone).
     - none. No test resets the core while a group is in pair mode.
   * - R13-5
     - CH_ENABLE = 0b01, P 8192 to 256, F 1024 to 64: channel 1 underflows
       and restarts at INDEX 0, and the text did not say whether that
       restart counts as the wrap, nor when the channel takes the new F.
     - medium
     - A read side that restarts after a flush or an underflow takes the
       applied P at once. A running channel takes a new F at one frame
       start and raises no slip (Frame length crossing, see R14-2).
     - ``test_align_limits.test_free_channel_takes_a_smaller_period``
       (periodic case, the restart after the underflow counts modulo the new
       P), ``test_align_limits.test_free_channel_takes_a_new_frame_length``
   * - R13-6
     - Old P 8192, new P 2176: after the wrap the rule gave (d - 8192) mod
       2176, the index definition d mod 2176.
     - low
     - The sample at which the index wraps to 0 becomes the channel's
       reference sample, and the index counts modulo the new P from it.
     - ``test_align_limits.test_free_channel_takes_a_smaller_period``
       (one-shot case, the old P up to its wrap, then modulo 32L)
   * - R13-7
     - In pair mode, with B leaving the ramp at beat n while A keeps
       counting, the rule "a beat whose ramp flag differs from that of the
       previous beat is not linked" would unlink A's lane 0 from B's lane
       L-1 of beat n-1, although both are ramp samples.
     - low
     - That sentence now holds outside pair mode only. In pair mode the
       flag of the beat that holds each neighbour decides.
     - ``test_pair_beats.test_pair_ramp_flags_switch_apart``
   * - R13-8
     - "Beats that reach TDATA in cycle r+7 or later" left TREADY low open,
       because a held old-mode beat is still on TDATA in r+7.
     - low
     - The boundary is stated at the framer output register (r+7 or later
       in the new mode), and a held old-mode beat keeps its mode.
     - ``test_pair_beats.test_pair_mode_change_frames_whole_beats`` with
       TREADY high. No test holds TREADY low across a mode change.
   * - R13-9
     - The local timebase was "re-phased at lock" in one place and in the
       first START cycle in another. They differ by R/L + 1 cycles or more,
       and the re-phase also happens when the alignment then fails.
     - low
     - "In the first START cycle" in both specifications. The multiframe
       phase follows the edges counted in SEARCH and the divider edge, and
       ALIGN_STOP restarts the frame phase only.
     - the frame boundary checks of ``align/test_align_fsm`` (see R13-2). No
       test looks at the frame phase after a failed alignment.
   * - R13-10
     - "The few beats after a RAMP_EN change" gave no bound.
     - low
     - "Few" dropped.
     - none. Wording only.

Restart settings and the frame length crossing
----------------------------------------------

Rows R14-1 and R14-2 are faults found in the RTL after release, each with a
top-level test that failed before the fix. A fresh reading of the changed
specification (the settings of a restart's first edges and the frame length
crossing, with the requirements and the interface and alignment
specifications only) gave rows R14-3 to R14-13.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R14-1
     - ALIGN_START with MARGIN_SIDE changed to early and the first flagged
       edge in word cycle t - 2: the capture resolved that edge with the old
       side, SEARCH ended on it one sample off every later edge, and
       DIVRESET retried for ever (ALIGN_STATUS 0x00800002 after 8 periods).
     - high
     - The capture registers both resolutions and applies the side and
       mode in its second stage, and the FSM drives them from ALIGN_CTRL in
       the cycle that begins an alignment. Each word keeps the mode that
       resolved it for its period and gap checks.
     - ``test_align_restart_edges`` (ALIGN_START, RELOCK, automatic relock
       and mode changes, edges in word t - 3 to t - 1), unit tests
       ``test_restart_side_align_start``, ``test_restart_mode_align_start``,
       ``test_restart_checks_of_word_before``,
       ``test_restart_settings_relock``,
       ``test_restart_settings_automatic_relock``
   * - R14-2
     - A channel left out of CH_ENABLE that streams while F changes (8L to
       6L through a one-shot alignment) raised CH_IRQ_SLIP with no word
       lost, because its write side placed the next frame start with the F
       it held at a marker and its read side checked it with the F it held
       at the pop, up to a buffer depth later.
     - medium
     - F crosses to the write side as an offer on a bus held still under a
       toggle. Every buffer word carries which offer placed its frame
       starts, and the read side checks each frame with that F. A running
       channel offers again only once it has popped a frame start of the
       last offer (Frame length crossing in the interface specification).
     - ``test_free_frame_length`` (the case, F up and down at four ADC
       phases, quick changes, flushes, a free pair),
       ``test_align_limits.test_free_channel_takes_a_new_frame_length``,
       ingress unit tests
   * - R14-3
     - A one-shot ALIGN_START with a periodic edge in word t - 1: the text
       did not say whether that edge, ignored in DIVRESET, used up the arm
       that the real pulse needs, which would leave DIVRESET waiting.
     - high
     - Every nominal edge disarms the capture, and the FSM arms it in the
       cycle it raises the one-shot request, so the edge before the request
       takes nothing from the pulse after it (SYSREF capture, Period check).
     - ``test_align_review_cases.test_one_shot_start_beside_an_edge``. No
       cycle is specified from which SYSREF_STATUS.ARMED reads set, so the
       test reads it four cycles after the arm.
   * - R14-4
     - ALIGN_START with the illegal MODE 3: edges from word t - 2 on are
       judged in mode 3 until the next start, and no rule covered it.
     - medium
     - Mode 3 is judged as gapped mode for as long as the FSM holds it.
     - ``test_align_review_cases.test_illegal_mode_is_judged_as_gapped``
   * - R14-5
     - P changed from 256 to 512 with ALIGN_STOP or RELOCK: the text fixed
       MARGIN_SIDE and the mode per edge but not the P of the period check.
     - medium
     - Edges from word t - 2 on are period-checked against the P that the
       alignment (or a legal ALIGN_STOP) takes.
     - ``test_align_review_cases.test_period_at_a_restart``
   * - R14-6
     - For an automatic relock after an ingress event the cycle t was not
       given at the ports, so the first edge's word cycle and the request
       cycle could not be predicted.
     - low
     - After a lock loss, t is two cycles before the first cycle in which
       IRQ_STATUS.LOCK_LOST reads set (Configuration check).
     - ``test_align_review_cases.test_relock_cycle_after_an_underflow``
   * - R14-7
     - An ADC reset of a free channel after an F change: the text did not
       say whether the reset lost the F, or whether holding the flush for
       the F moved the first word after the reset.
     - medium
     - The write side takes the current offer again while it is flushed,
       and the first-word rule after an ADC reset alone stands.
     - ``test_align_review_cases.test_adc_reset_keeps_the_new_frame_length``
   * - R14-8
     - Three quick F changes on a free channel whose frames are long: the
       text gave no depth for changes waiting behind an offer.
     - medium
     - One offer is on its way at a time, the next one carries the F that
       the ingress holds then, and an F replaced before it could be offered
       is never used.
     - ``test_align_review_cases.test_quick_frame_length_changes_on_a_free_channel``,
       ``test_free_frame_length.test_two_quick_changes_keep_their_order``
   * - R14-9
     - A disabled channel that underflows in a request's gap flushes itself,
       and the text did not say whether that flush counts for the F.
     - medium
     - Every flush of the channel counts, and such a channel can restart
       before or after the ingress applies the new F, then changes F at one
       frame start.
     - ``test_free_frame_length.test_stop_flushes_into_the_new_frame_length``
       covers flushes by the FSM. No test underflows a channel across an F
       change.
   * - R14-10
     - ALIGN_STOP with an illegal F two cycles after a request whose F the
       ingress had not yet taken: "keeps the previous F" could mean either.
     - medium
     - ALIGN_STOP keeps the F, P and CH_ENABLE that the ingress holds and
       drops those of the request (Lengths and ALIGN_STOP).
     - ``test_align_review_cases.test_illegal_stop_during_a_pending_apply``
   * - R14-11
     - The take "three or four adc_clk cycles" after an offer cannot be
       checked, because the offer's cycle is not seen at the ports.
     - low
     - The specification says what the ports show: one frame start at which
       the spacing changes, and no slip.
     - ``test_free_frame_length`` bounds the change from the request cycle
       and the flush handshake.
   * - R14-12
     - "With the F that it holds when it places that frame start" read as a
       live compare that could resize a frame already started.
     - low
     - The text says that a frame's length is fixed when its start is
       placed.
     - none. Wording only.
   * - R14-13
     - Sentences made false by the change: markers "every F-th sample", the
       frame count "loaded at release", the flush request falling "once the
       buffer is drained", MARGIN_SIDE read from ALIGN_CTRL at any time, and
       "ALIGN_STOP takes no ALIGN_CTRL" (it applies CH_ENABLE).
     - low
     - Each sentence was corrected.
     - none. Wording only.

Restart arm
-----------

Row R15-1 is a fault found in the RTL after release, with top-level tests
that failed before the fix. A fresh reading of the changed specification
(the restart arm and the write side's tracking, with the requirements and the
interface and alignment specifications only) gave rows R15-2 to R15-15. Rows
R15-5 and R15-6 describe faults of the divider reset handshake that the
change did not touch. They are not fixed and stand in the known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - test or run
   * - R15-1
     - One-shot alignment with F = 8L, P = 64L and the pulse in the cycle
       after the request: the write sides looked for the gap in
       ``adc_valid`` only once the arm, raised with the request, had crossed
       their synchronizer, about four ADC clock edges later. A gap of one or
       two words was over by then, no write side reached its start point,
       and the release found the buffers empty (ERROR with HEAD_WORD). A
       repeat held back by the acknowledge and a request held back by a
       stopped write side could rise just before an edge in the same way,
       and a write side left in free mode by its loss saw the arm only with
       the request's flush.
     - high
     - The FSM arms restart tracking six cycles before the request can
       first rise, and the request waits until the arm has been high for
       six cycles with every enabled write side running. The write side
       tracks from the arm alone, waits for a valid word and takes the next
       gap (Restart arm in Alignment timing, Ingress in the interface
       specification).
     - ``test_divider_edge_after_request`` (pulse one to three cycles after
       the request on every lane), ``test_divider_request_held``,
       ``test_restart_arm_stale_gaps``, ingress unit tests
       ``test_gap_in_first_request_cycle``, ``test_gap_running_at_arm``,
       ``test_low_word_after_adc_reset_while_armed``,
       ``test_arm_repeat_during_old_gap``, ``test_restart_after_underflow``,
       ``test_restart_after_lost_write_side``, align unit tests
       ``test_arm_one_shot``, ``test_arm_periodic``,
       ``test_request_waits_for_write_side``,
       ``test_stop_after_arm_restarts_count``,
       ``test_arm_low_after_off_grid_divider_edge``,
       ``test_one_shot_ack_hold``, the proof ``align:bmc`` (request only
       after six cycles of arm)
   * - R15-2
     - A restart word that arrives during the request's flush: the text said
       that the ADC ports ignore ``adc_valid`` while the channel is held
       flushed, and also that such a restart word is counted.
     - high
     - A flush stops writing only, and the restart tracking still sees
       ``adc_valid``.
     - ``test_divider_edge_after_request``, whose restart words arrive
       during the flush
   * - R15-3
     - A gap in ``adc_valid`` while the arm is high and before the request
       (six cycles, or longer while the request is held back) is taken as
       the restart gap, and the channel locks a few words off with no event.
       The text did not say that the ADC keeps ``adc_valid`` high outside a
       divider reset.
     - high
     - The ADC words contract now says that, outside an ADC reset,
       ``adc_valid`` is low only in the gap of a divider reset, that a change
       of ``afe_pair_mode`` falls inside that gap, and that a gap while the
       tracking is armed is taken as the restart gap.
     - none, a contract of the analog block. Listed in the known issues.
   * - R15-4
     - A one-shot request dropped by a command before its edge: the text did
       not say when its gap ends, so it could run into the next request's
       gap, and the write side, waiting for a valid word, would never count.
     - high
     - The analog block raises ``adc_valid`` again within four ADC cycles
       after such a request falls, and the arm rises no earlier than t + 7.
     - ``test_restart_arm_stale_gaps.test_one_shot_restart_after_a_dropped_request``,
       ``test_relock_after_an_ack_timeout_with_valid_held`` (holds that end 0
       to 8 cycles after the request falls)
   * - R15-5
     - An off-grid divider edge with an ADC latency near the top of the legal
       range of R (P = 256, R = 360, about 40 cycles): the repeat is due
       half a period after the edge, before that reset's restart word, so
       the two gaps merge, no write side counts, and the off-grid reset's
       acknowledge is taken for the repeat.
     - high
     - Not fixed. The repeat's timing and the acknowledge rule are those of
       the release and were not changed here. Listed in the known issues.
     - none. ``test_restart_arm_stale_gaps.test_off_grid_repeat_stale_word_sweep``
       runs restart words from two cycles before to five after the new arm,
       at latencies that end before the repeat.
   * - R15-6
     - A stale acknowledge: the acknowledge of a request that a command or
       an off-grid edge dropped can rise after the next request rose, and is
       taken as that request's acknowledge.
     - high
     - Not fixed, for the same reason as R15-5. Listed in the known issues.
     - none
   * - R15-7
     - The contract allowed a divider reset whose gap holds no word, and the
       write side then has no gap to take.
     - medium
     - At least one word is low before the restart word.
     - none, a contract of the analog block. The top-level tests check that
       their analog model keeps it.
   * - R15-8
     - A held request that rises in the cycle of a SYSREF edge: the analog
       block reset on the first edge "after it sees the request", which need
       not be the FSM's divider edge.
     - medium
     - The contract names the divider edge by the FSM's rule (the first
       edge whose nominal sample is at or after lane 0 of the first request
       cycle).
     - every alignment test, because the testbench's analog block takes
       the divider edge by this rule
   * - R15-9
     - CH_ENABLE changed by the alignment: the text did not say which
       CH_ENABLE gates the arm. The ingress applies the new one only after
       the flush, so gating by it would arm a newly enabled channel late.
     - medium
     - The arm is one level for every channel, and a channel outside the
       CH_ENABLE that the FSM took runs free and ignores its count.
     - ``test_restart_arm_review_cases``
   * - R15-10
     - "Aligned mode (from DIVRESET) ... writes nothing" could stop the
       free-running streams at DIVRESET entry or at the arm, and underflow
       them before the request.
     - medium
     - The write side keeps writing in free mode until the request's
       flush.
     - ``test_restart_arm_review_cases``
   * - R15-11
     - What a fall of the arm does, whether the tracking follows its level
       or its edge (an ADC reset that spans the rise), and when it falls on
       commands were not given.
     - medium
     - A fall only restarts the tracking, the tracking follows the level,
       and the arm is low from cycle t + 1 after every command that begins
       or ends an alignment and from the first ERROR cycle.
     - ``test_restart_arm_review_cases``, ingress unit test
       ``test_low_word_after_adc_reset_while_armed``
   * - R15-12
     - An ADC reset of one channel that meets the request's flush: if
       CH_RUNNING never read 0, the alignment would end in HEAD_WORD rather
       than START_LATE.
     - medium
     - No change. A reset stays low for at least four cycles of both clocks,
       so CH_RUNNING reads 0 and the alignment ends with START_LATE.
     - ``test_align_collisions.test_adc_reset_in_flush_and_settle``
   * - R15-13
     - The acknowledge timer starts in the due cycle, so in one-shot mode
       ACK_TIMEOUT = 0 ends in ERROR before any request, against the
       Pair-mode select text that such a request is high for one cycle.
     - low
     - The Pair-mode select text now limits that case to periodic and
       gapped mode. The timer is unchanged.
     - none. Wording only.
   * - R15-14
     - The handshake contract listed the reasons for the request to fall
       without the off-grid divider edge.
     - low
     - Added to the list. What the analog block does after that drop is
       part of R15-5 and R15-6.
     - none. Wording only.
   * - R15-15
     - Wording: "six cycles before" where the request can be held longer,
       the antecedent of the acknowledge cycle that starts SETTLE, "13
       cycles after the command", the two meanings of "arm" in the one-shot
       text, "every enabled ingress" in the DIVRESET row against the flush
       table, and "channel 0 stays locked throughout" a RELOCK.
     - low
     - Each sentence was corrected.
     - none. Wording only.
