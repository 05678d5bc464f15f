// Attach the calibration sequencer checker
bind rsl_cal_sequencer rsl_cal_chk #(
    .NUM_LANES(NUM_LANES),
    .STEP_W   (STEP_W),
    // State widths of the gear, trim stop and skew sum units. Lint reports a
    // width change in those units that is not followed here.
    .GEARS_W  (16 + 80 * NUM_LANES),
    .STOP_W   (16 + 72 * NUM_LANES),
    .AVERAGE_W(8 + 168 * NUM_LANES)
) u_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .window_state(window_q),
    .processing(window_q == W_QUALIFY || window_q == W_UPDATE_START || window_q == W_UPDATE_WAIT ||
                window_q == W_RULE || window_q == W_RULE_WAIT),
    .between_windows(window_q == W_OFF || window_q == W_WAIT),
    .trim_wait(window_q == W_TRIM_WAIT),
    .trim_applied(trim.applied),
    .window_open(window_q == W_REQUEST || window_q == W_RUN),
    .qual_start(qual_start),
    .update_en(update_en),
    .qual_arith_request(qual_arith.request),
    .update_arith_request(update_arith.request),
    .coef_update({coef_b.update, coef_a.update}),
    .request(stats.request),
    .started(stats.started),
    .kind(stats.kind),
    .trim_update(trim.update),
    .trim_busy(trim.busy),
    .trim_update_ch(trim.update_ch),
    .trim_step(trim.step),
    .gear_skew(window_cfg_q.gear_skew),
    .cal_idle(group_q == G_IDLE),
    .gap_done(gap_done),
    .settle_done(settle_q == '0),
    .cal_enable(cal_cfg.enable),
    .pair_mode(pair_mode),
    .window_pair(window_pair_q),
    .window_tap_en(window_cfg_q.tap_en),
    .tap_clamp(window_cfg_q.tap_clamp),
    .count_cycle(window_q == W_FINISH && !dropping),
    .rule_clear(rule.clear),
    .rule_start(rule.start),
    .rule_busy(rule.busy),
    .rule_done(rule.done),
    .rule_gated(rule.gated),
    .rule_lag(rule.lag),
    .step_valid(step_valid_q),
    .tap_pass(u_update.u_apply.quantity == 2'd3 &&
              (u_update.u_apply.propose || u_update.u_apply.apply || u_update.u_apply.apply_q)),
    .tap_set(u_update.set_q),
    .update_init(update_init),
    .tap_range(evt_q[CAL_IRQ_TAP_RANGE]),
    .gears({gear, u_update.u_gears.last_sign_q, u_update.u_gears.reversal_q}),
    .offset(offset),
    .gain(gain),
    .tap(tap),
    .coef_changed(coef_changed),
    .trim_moves(trim_step),
    .skew_updated(skew_updated),
    .stop_state({
      u_update.u_stop.scale_q,
      u_update.u_stop.direction_q,
      u_update.u_stop.last_size_q,
      u_update.u_stop.hold_q,
      u_update.u_stop.hold_count_q
    }),
    .average_state({
      u_update.u_skew.skew_sum_q, u_update.u_skew.skew_count_q[0], u_update.u_skew.skew_count_q[1]
    })
);

bind rsl_cal_sets rsl_cal_sets_chk #(
    .LATE_W(LATE_W)
) u_cal_sets_chk (
    .clk(clk),
    .rst_n(rst_n),
    .enable(enable),
    .set_track(set_track_q),
    .late_count(acquire_count_q)
);

bind rsl_cal_skew rsl_cal_skew_chk u_cal_skew_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cross_saturated(bus.cross_saturated)
);

bind rsl_cal_apply rsl_cal_apply_chk u_cal_apply_chk (
    .clk(clk),
    .rst_n(rst_n),
    .apply(apply),
    .quantity(quantity),
    .recenter_step(recenter_step_q),
    .at_min(at_min_q),
    .at_max(at_max_q)
);
