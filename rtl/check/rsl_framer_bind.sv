// Attach the rsl_framer assertions
bind rsl_framer rsl_framer_chk #(
    .NUM_LANES(NUM_LANES),
    .PAIR_EN  (PAIR_EN),
    .UPPER    (UPPER)
) u_rsl_framer_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pair_mode         (own.pair),
    .partner_pair      (partner.pair),
    .own_valid         (own.valid),
    .partner_valid     (partner.valid),
    .own_index         (own.index[INDEX_W-2:0]),
    .partner_index     (partner.index[INDEX_W-2:0]),
    .own_mframe_end    (own.mframe_end),
    .partner_mframe_end(partner.mframe_end),
    .beat_valid        (beat_valid),
    .beat_index        (beat_user[TUSER_INDEX_LSB+:INDEX_W]),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tuser      (m_axis_tuser),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .evt_drop          (evt_drop)
);
