// Attach the bandwidth rule front-half checks
bind rsl_cal_bw_front rsl_cal_bw_front_chk #(
    .NUM_LANES(NUM_LANES)
) u_cal_bw_front_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .start       (start),
    .lag         (lag),
    .busy        (busy),
    .done        (done),
    .held        (held),
    .wide_sources({read_valid_q, mult_done_x, mult_done_mean}),
    .mult_wants  ({want_recip, want_rho, want_w, want_v, want_x, want_mean}),
    .mult_issued (mult_issue.valid),
    .rho         (rho),
    .rho_valid   (rho_valid),
    .means       (means),
    .x_now       (x_now),
    .x_one       (x_one),
    .x_one_valid (x_one_valid),
    .product_lag (product_lag)
);
