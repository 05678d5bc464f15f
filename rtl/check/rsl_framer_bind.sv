// Attach the rsl_framer assertions
bind rsl_framer rsl_framer_chk #(
    .NUM_LANES(NUM_LANES)
) u_rsl_framer_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (beat_valid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .evt_drop     (evt_drop)
);
