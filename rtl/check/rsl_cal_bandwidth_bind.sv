// Attach the bandwidth rule engine checker
bind rsl_cal_bandwidth rsl_cal_bandwidth_chk #(
    .NUM_LANES(NUM_LANES)
) u_bandwidth_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .clear        (tap.clear),
    .start        (tap.start),
    .busy         (tap.busy),
    .done         (tap.done),
    .step_valid   (tap.step_valid),
    .step         (tap.step),
    .gated        (tap.gated),
    .front_busy   (front_busy),
    .front_held   (front_held),
    .back_busy    (back_busy),
    .front_request(front_arith.request),
    .back_request (back_arith.request),
    .back_issue   (u_back.issue_valid),
    .back_wide    (u_back.wide_operate),
    .state_write  (state_write),
    .gate_open    (gate_open),
    .mode_step    (mode_step)
);
