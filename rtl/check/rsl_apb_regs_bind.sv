// Attaches the register block checker
bind rsl_apb_regs rsl_apb_regs_chk #(
    .NUM_CH   (NUM_CH),
    .NUM_LANES(NUM_LANES)
) u_rsl_apb_regs_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .paddr          (paddr),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .pwdata         (pwdata),
    .pstrb          (pstrb),
    .pready         (pready),
    .prdata         (prdata),
    .pslverr        (pslverr),
    .irq            (irq),
    .frame_boundary (u_config.frame_boundary),
    .shadow_write   (write_done && (bank_q[BANK_COEF] || bank_q[BANK_TAP] || bank_q[BANK_TRIM] ||
                     bank_q[BANK_CAL])),
    .commit_request (write_done && commit_request),
    .commit_pending (commit_pending),
    .commit_apply   (commit_apply),
    .irq_status     (irq_status),
    .irq_enable     (irq_enable),
    .ch_irq_status  (ch_irq_status),
    .ch_irq_enable  (ch_irq_enable),
    .cal_irq_status (cal_irq_status),
    .cal_irq_enable (cal_irq_enable),
    .cmd_align_start(cmd_align_start_q),
    .cmd_align_stop (cmd_align_stop_q),
    .cmd_relock     (cmd_relock_q),
    .ramp_committed (u_config.dp_ctrl_committed_q),
    .skew_committed (u_config.skew_cfg_committed_q),
    .coef_committed (u_config.coef_committed_q),
    .tap_committed  (u_config.tap_committed_q),
    .trim_committed (u_config.trim_committed_q),
    .cal_committed  (u_config.cal_committed_q)
);
