// Attach the rsl_stats_engine assertions
bind rsl_stats_engine rsl_stats_engine_chk #(
    .NUM_LANES(NUM_LANES),
    .GROUP    (GROUP)
) u_rsl_stats_engine_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .enable            (stats.enable),
    .busy              (stats.busy),
    .started           (stats.started),
    .done              (stats.done),
    .discarded         (stats.discarded),
    .finished          (stats.finished),
    .pair_mode         (pair_q),
    .window_log2_m10   (stats.window_log2_m10),
    .squares_kind      (kind_q == stats.KIND_SQUARES),
    .adjacent_kind     (adjacent_mode),
    .window_consume    (window_consume),
    .window_capture    (window_capture),
    .lane_take         (lane_take),
    .lane_clear        (lane_clear),
    .lane_update       (lane_update),
    .lane_active       (lane_active),
    .lane_square_update(lane_square_update),
    .lane_square_active(lane_square_active),
    .lane_sq           (lane_sq),
    .lane_adj          (lane_adj),
    .lane_sum          (lane_sum),
    .lane_ovr          (lane_ovr)
);
