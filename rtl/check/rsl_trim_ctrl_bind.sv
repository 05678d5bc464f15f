// Attach the trim controller checker
bind rsl_trim_ctrl rsl_trim_ctrl_chk #(
    .NUM_LANES(NUM_LANES)
) u_trim_ctrl_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .frame_boundary      (csr.frame_boundary),
    .frame_boundary_ahead(frame_boundary_ahead),
    .ack_timeout         (csr.cal_cfg[GROUP].trim_ack_timeout),
    .trim_min            (csr.cal_cfg[GROUP].trim_min),
    .trim_max            (csr.cal_cfg[GROUP].trim_max),
    .pair_mode           (pair_q),
    .update              (seq.update),
    .busy                (seq.busy),
    .step                (seq.step),
    .trim_load           (trim_load),
    .trim_code           (trim_code),
    .ack_sync            (ack_sync),
    .commit_applied      (csr.commit_applied),
    .cal_enable          (csr.cal_cfg[GROUP].enable),
    .manual_code         (csr.trim_code[FIRST_CH+:GROUP_CH]),
    .take_manual         (take_manual)
);
