// Checker attachment for the alignment FSM
bind rsl_align_fsm rsl_align_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_LANES(NUM_LANES)
) u_align_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .div_reset_req (div_reset_req),
    .ack_sync      (ack_sync),
    .check_active  (check_active_q),
    .leaving_align (leaving_align),
    .divider_edge  (divider_edge),
    .off_grid_edge (divider_edge && cfg_q.mode != SYSREF_ONE_SHOT && !edge_on_grid),
    .in_release    (state_q == S_RELEASE),
    .in_start      (state_q == S_START),
    .align_mode    (ingress.align_mode),
    .restart_arm   (ingress.restart_arm),
    .start_valid   (ingress.start_valid),
    .release_pulse (ingress.release_pulse),
    .lock_event    (ingress.lock_event),
    .in_locked     (state_q == S_LOCKED),
    .flush         (ingress.flush),
    .wr_flushed    (ingress.wr_flushed),
    .wr_running    (ingress.wr_running),
    .ch_enable     (enabled),
    .frame_boundary(frame_boundary),
    .frame_len     (u_timebase.frame_step_q + 17'(NUM_LANES)),
    .frame_left    (u_timebase.frame_left_q),
    .frame_restart (cmd_stop && stop_legal),
    .frame_rephase (rephase),
    .cause         (cause_q),
    .begin_align   (begin_align),
    .taken_mode    (csr.align_cfg.mode),
    .taken_side    (csr.align_cfg.margin_side),
    .held_mode     (cfg_q.mode),
    .held_side     (cfg_q.margin_side),
    .capture_mode  (sysref.mode),
    .capture_side  (sysref.margin_side),
    .edge_valid    (sysref.edge_valid),
    .gap           (sysref.gap)
);

bind rsl_sysref_capture rsl_sysref_chk #(
    .NUM_LANES(NUM_LANES)
) u_sysref_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .edge_valid   (sysref.edge_valid),
    .edge_offset  (sysref.edge_offset),
    .nominal_lane (sysref.nominal_lane),
    .resolved_lane(sysref.resolved_lane),
    .delta        (sysref.delta),
    .margin       (sysref.margin),
    .period_ok    (sysref.period_ok),
    .period_error (sysref.period_error),
    .gap          (sysref.gap)
);
