// Attach the top-level cover points
bind rsl_top rsl_top_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_LANES(NUM_LANES)
) u_top_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_rst_n     (adc_rst_n),
    .ch_running    (csr.ch_running),
    .m_axis_tvalid (m_axis_tvalid),
    .psel          (psel),
    .pair_mode     (pair_mode),
    .evt_drop      (csr.evt_drop),
    .commit_applied(csr.commit_applied),
    .evt_global    (csr.evt_global),
    .evt_ingress   (csr.evt_ingress),
    .evt_drift     (csr.evt_drift),
    .evt_cal       (csr.evt_cal),
    .align_state   (csr.align_status.state),
    .policy        (u_align.cfg_q.policy),
    .sysref_found  (u_sysref.found),
    .early_at_lane (u_sysref.early_at_lane),
    .late_at_lane  (u_sysref.late_at_lane),
    .margin_side   (sysref_bus.margin_side),
    .cal_status    (csr.cal_status),
    .cal_cfg       (csr.cal_cfg),
    .manual_offset (csr.coef_offset),
    .manual_gain   (csr.coef_gain),
    .manual_tap    (csr.coef_tap)
);
