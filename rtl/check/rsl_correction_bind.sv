// Attach the rsl_correction assertions
bind rsl_correction rsl_correction_chk #(
    .NUM_LANES(NUM_LANES)
) u_rsl_correction_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .din_valid    (din.valid),
    .din_mark     (din.mark),
    .din_mark_lane(din.mark_lane),
    .dout_valid   (dout.valid),
    .coef_update  (coef.update),
    .active_offset(coef.active_offset),
    .active_gain  (coef.active_gain),
    .pending      (coef.pending),
    .swapped      (coef.swapped),
    .swap_lanes   (swap_lanes)
);
