// Attach the rsl_correction and rsl_corr_lane assertions
bind rsl_correction rsl_correction_chk #(
    .NUM_LANES(NUM_LANES),
    .PAIR_EN  (PAIR_EN),
    .UPPER    (UPPER)
) u_rsl_correction_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .din_valid       (din.valid),
    .din_ramp        (din.ramp),
    .partner_in_valid(partner.valid),
    .partner_in_ramp (partner.ramp),
    .held_valid      (side_q[0].valid),
    .held_mark       (side_q[0].mark),
    .held_ramp       (side_q[0].ramp),
    .held_mark_lane  (side_q[0].mark_lane),
    .dout_valid      (dout.valid),
    .coef_update     (coef.update),
    .active_offset   (coef.active_offset),
    .active_gain     (coef.active_gain),
    .active_tap      (coef.active_tap),
    .pending_tap     (pending_tap_q),
    .pending         (coef.pending),
    .swapped         (coef.swapped),
    .swap_lanes      (swap_lanes),
    .tap_enable      (tap_enable),
    .pair_in         (pair_in),
    .pair_on         (pair_on),
    .partner_valid   (partner_valid_q),
    .partner_ramp    (partner_ramp_q),
    .dout_pair       (dout.pair),
    .left_ok         (left_ok),
    .right_ok        (right_ok)
);

bind rsl_corr_lane rsl_corr_lane_chk u_rsl_corr_lane_chk (
    .clk          (clk),
    .stage_enable (stage_enable[1:0]),
    .swap         (swap),
    .bypass       (bypass),
    .neighbours_ok(neighbours_ok),
    .tap_enable   (tap_enable),
    .active_h     (active_h),
    .pending_h    (pending_h),
    .second       (second),
    .second_ramp  (second_ramp),
    .second_q     (second_q),
    .h_q          (h_q),
    .tap_on_q     (tap_on_q),
    .product_q    (product_q),
    .tap_term_zero(tap_term == '0)
);
