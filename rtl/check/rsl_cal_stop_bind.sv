// Attach the trim stop checker
bind rsl_cal_stop rsl_cal_stop_chk #(
    .NUM_SUBADC  (NUM_SUBADC),
    .SIZE_W      (SIZE_W),
    .HOLD_COUNT_W(HOLD_COUNT_W),
    .MAX_LENGTH  (VALUE_W)
) u_cal_stop_chk (
    .clk(clk),
    .rst_n(rst_n),
    .clear_all(clear_all),
    .clear_set(clear_set),
    .rescale(rescale),
    .in_set(in_set),
    .write(rule_tag.valid && rule_tag.stop),
    .value_sign(size_sign_q),
    .size(size_q),
    .direction(direction),
    .last_size(last_size),
    .hold(hold),
    .hold_count(hold_count),
    .hold_count_next(hold_count_next),
    .sign(stop_sign),
    .direction_q(direction_q),
    .last_size_q(last_size_q),
    .hold_q(hold_q),
    .hold_count_q(hold_count_q)
);
