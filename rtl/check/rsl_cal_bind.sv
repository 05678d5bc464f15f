// Attach the calibration sequencer checker
bind rsl_cal_sequencer rsl_cal_chk #(
    .NUM_LANES(NUM_LANES),
    .STEP_W   (STEP_W)
) u_cal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .window_state(window_q),
    .processing(window_q == W_QUALIFY || window_q == W_UPDATE_START || window_q == W_UPDATE_WAIT),
    .trim_wait(window_q == W_TRIM_WAIT),
    .trim_applied(trim.applied),
    .window_open(window_q == W_REQUEST || window_q == W_RUN),
    .qual_start(qual_start),
    .update_en(update_en),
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
    .cal_enable(cal_cfg.enable)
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
