// Attach the formal properties to the ingress, framer and alignment units
bind rsl_ingress rsl_formal_ingress_props u_formal_ingress_props (
    .clk        (clk),
    .rst_n      (rst_n),
    .adc_clk    (adc_clk),
    .adc_rst_n  (adc_rst_n),
    .ram_we     (ram_we),
    .ram_waddr  (ram_waddr),
    .ram_raddr  (ram_raddr),
    .rd_pop     (rd_pop),
    .rd_equalize(rd_equalize),
    .wr_gray    (wr_gray),
    .rd_gray    (rd_gray),
    .take_step  (take_step),
    .head_mark  (ram_rdata[WORD_W-4]),
    .check_step (rd_mark_epoch_new ? rd_offer_step : rd_step)
);

bind rsl_framer rsl_formal_framer_props #(
    .DATA_W(NUM_LANES * rsl_pkg::OUT_W)
) u_formal_framer_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .beat_valid   (beat_valid),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tuser (m_axis_tuser),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .evt_drop     (evt_drop)
);

bind rsl_framer rsl_formal_pair_props #(
    .NUM_LANES(NUM_LANES),
    .PAIR_EN  (PAIR_EN),
    .UPPER    (UPPER)
) u_formal_pair_props (
    .clk           (clk),
    .rst_n         (rst_n),
    .pair_mode     (own.pair),
    .load          (load),
    .own_sample    (own.sample),
    .partner_sample(partner.sample),
    .m_axis_tdata  (m_axis_tdata)
);

bind rsl_align_fsm rsl_formal_align_props u_formal_align_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .div_reset_req(div_reset_req),
    .div_reset_ack(div_reset_ack),
    .ack_sync     (ack_sync),
    .command      (csr.cmd_align_start || csr.cmd_align_stop || csr.cmd_relock),
    .edge_valid   (sysref.edge_valid),
    .restart_arm  (ingress.restart_arm),
    .state        (csr.align_status.state),
    .ack_timeout  (cfg_q.ack_timeout)
);
