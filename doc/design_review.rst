Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each row is a fault they could show with a concrete
case, the fix now in the design, and the test or run that covers it. A second
reading of the plan against the requirements gave the rows marked R2.

.. list-table::
   :header-rows: 1
   :widths: 4 32 8 32 24

   * - #
     - failing case
     - severity
     - fix
     - covered by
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
       ``RSL_LONG=1``) takes about an hour and has not completed
