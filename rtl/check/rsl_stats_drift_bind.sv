// Attach the drift test checker
bind rsl_stats_drift rsl_stats_drift_chk #(
    .NUM_SUBADC(NUM_SUBADC),
    .SUM_W     (SUM_W),
    .RAMP_W    (RAMP_W),
    .SQ_W      (SQ_W)
) u_stats_drift_chk (
    .clk(clk),
    .rst_n(rst_n),
    .start(start),
    .pair(pair_q),
    .lane_sum(lane_sum),
    .lane_ramp(lane_ramp),
    .lane_sq(lane_sq),
    .busy(busy),
    .done(done),
    .drift(drift),
    .mean_used(valid_q[3] && phase_q == PH_SPREAD),
    .mean_carry(mean_carry),
    .totals_used(phase_q == PH_TEST && count_q == T_LENGTH),
    .power_carry(power_carry),
    .spread_carry(spread_carry)
);
