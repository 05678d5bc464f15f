// Roselite-TIADC top level.
// Each channel runs ingress, correction and framer in a row. SYSREF capture
// and the alignment FSM control every ingress, and the register block holds
// the configuration that the units read. Each channel pair has its own
// calibration loops.
module rsl_top
  import rsl_pkg::*;
#(
  parameter int unsigned NUM_CH = 4,
  parameter int unsigned NUM_LANES = 8,
  parameter bit PAIR_EN = 1'b1
) (
  input  logic                            clk,
  input  logic                            rst_n,

  // ADC words
  input  logic [NUM_CH-1:0]               adc_clk,
  input  logic [NUM_CH-1:0]               adc_rst_n,
  input  logic [NUM_CH-1:0]               adc_valid,
  input  logic [NUM_CH*NUM_LANES*SAMPLE_W-1:0] adc_data,
  input  logic [NUM_CH*NUM_LANES-1:0]     adc_ovr,

  // SYSREF capture words
  input  logic [NUM_LANES-1:0]            sysref_phase,
  input  logic [NUM_LANES-1:0]            sysref_early,
  input  logic [NUM_LANES-1:0]            sysref_late,

  // Divider reset handshake
  output logic                            div_reset_req,
  input  logic                            div_reset_ack,

  // Trim load buses
  output logic [NUM_CH-1:0]               trim_load,
  output logic [NUM_CH*NUM_LANES*TRIM_W-1:0] trim_code,
  input  logic [NUM_CH-1:0]               trim_ack,

  // Analog front end
  output logic [NUM_CH/2-1:0]             afe_pair_mode,

  // Output streams
  output logic [NUM_CH*NUM_LANES*OUT_W-1:0] m_axis_tdata,
  output logic [NUM_CH*TUSER_W-1:0]       m_axis_tuser,
  output logic [NUM_CH-1:0]               m_axis_tvalid,
  input  logic [NUM_CH-1:0]               m_axis_tready,

  // APB4
  input  logic [15:0]                     paddr,
  input  logic                            psel,
  input  logic                            penable,
  input  logic                            pwrite,
  input  logic [31:0]                     pwdata,
  input  logic [3:0]                      pstrb,
  input  logic [2:0]                      pprot,
  output logic                            pready,
  output logic [31:0]                     prdata,
  output logic                            pslverr,

  output logic                            irq
);

  localparam int unsigned NUM_GROUPS = NUM_CH / 2;

  // Shared buses
  rsl_csr_if #(
    .NUM_CH(NUM_CH),
    .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_align_if #(
    .NUM_CH(NUM_CH)
  ) align_bus ();

  rsl_sysref_if #(
    .NUM_LANES(NUM_LANES)
  ) sysref_bus ();

  rsl_beat_if #(
    .NUM_LANES(NUM_LANES),
    .SAMPLE_BITS(SAMPLE_W)
  ) raw_beat[NUM_CH] ();

  rsl_beat_if #(
    .NUM_LANES(NUM_LANES),
    .SAMPLE_BITS(OUT_W)
  ) out_beat[NUM_CH] ();

  rsl_coef_if #(
    .NUM_LANES(NUM_LANES)
  ) coef_bus[NUM_CH] ();

  logic [NUM_GROUPS-1:0] pair_mode;
  logic                  frame_boundary_ahead;
  logic                  coef_offer_q;

  // Register block
  rsl_apb_regs #(
    .NUM_CH(NUM_CH),
    .NUM_LANES(NUM_LANES),
    .PAIR_EN(PAIR_EN)
  ) u_regs (
    .clk(clk),
    .rst_n(rst_n),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .pready(pready),
    .prdata(prdata),
    .pslverr(pslverr),
    .irq(irq),
    .csr(csr.regs)
  );

  // SYSREF capture and alignment
  rsl_sysref_capture #(
    .NUM_LANES(NUM_LANES)
  ) u_sysref (
    .clk(clk),
    .rst_n(rst_n),
    .sysref_phase(sysref_phase),
    .sysref_early(sysref_early),
    .sysref_late(sysref_late),
    .sysref(sysref_bus.capture)
  );

  rsl_align_fsm #(
    .NUM_CH(NUM_CH),
    .NUM_LANES(NUM_LANES),
    .PAIR_EN(PAIR_EN)
  ) u_align (
    .clk(clk),
    .rst_n(rst_n),
    .csr(csr.align),
    .ingress(align_bus.fsm),
    .sysref(sysref_bus.fsm),
    .div_reset_req(div_reset_req),
    .div_reset_ack(div_reset_ack),
    .afe_pair_mode(afe_pair_mode),
    .pair_mode(pair_mode),
    .frame_boundary_ahead(frame_boundary_ahead)
  );

  rsl_skew_monitor #(
    .NUM_CH(NUM_CH)
  ) u_skew (
    .clk(clk),
    .rst_n(rst_n),
    .mon(align_bus.monitor),
    .csr(csr.skew)
  );

  // The active manual set is written at the end of the commit cycle, so the
  // offer to the corrections follows one cycle later to carry the new values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef_offer_q <= 1'b0;
    end else begin
      coef_offer_q <= csr.commit_applied;
    end
  end

  // Channel data paths
  for (genvar c = 0; c < NUM_CH; c++) begin : g_ch
    localparam int unsigned PARTNER = c ^ 1;

    rsl_ingress #(
      .CH(c),
      .NUM_CH(NUM_CH),
      .NUM_LANES(NUM_LANES)
    ) u_ingress (
      .clk(clk),
      .rst_n(rst_n),
      .adc_clk(adc_clk[c]),
      .adc_rst_n(adc_rst_n[c]),
      .adc_valid(adc_valid[c]),
      .adc_data(adc_data[c*NUM_LANES*SAMPLE_W+:NUM_LANES*SAMPLE_W]),
      .adc_ovr(adc_ovr[c*NUM_LANES+:NUM_LANES]),
      .ramp_en(csr.ramp_en[c]),
      .pair_mode(pair_mode[c/2]),
      .ctrl(align_bus.ingress),
      .beat(raw_beat[c].tx)
    );

    rsl_correction #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN(PAIR_EN),
      .UPPER(1'(c % 2))
    ) u_correction (
      .clk(clk),
      .rst_n(rst_n),
      .din(raw_beat[c].rx),
      .partner(raw_beat[PARTNER].rx),
      .dout(out_beat[c].tx),
      .coef(coef_bus[c].dst)
    );

    rsl_framer #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN(PAIR_EN),
      .UPPER(1'(c % 2))
    ) u_framer (
      .clk(clk),
      .rst_n(rst_n),
      .own(out_beat[c].rx),
      .partner(out_beat[PARTNER].rx),
      .m_axis_tdata(m_axis_tdata[c*NUM_LANES*OUT_W+:NUM_LANES*OUT_W]),
      .m_axis_tuser(m_axis_tuser[c*TUSER_W+:TUSER_W]),
      .m_axis_tvalid(m_axis_tvalid[c]),
      .m_axis_tready(m_axis_tready[c]),
      .evt_drop(csr.evt_drop[c])
    );

    assign csr.coef_active_offset[c] = coef_bus[c].active_offset;
    assign csr.coef_active_gain[c] = coef_bus[c].active_gain;
    assign csr.coef_active_tap[c] = coef_bus[c].active_tap;

    assign csr.evt_ingress[c] = {
      align_bus.evt_lost[c],
      align_bus.evt_underflow[c],
      align_bus.evt_overflow[c],
      align_bus.evt_slip[c]
    };
  end

  assign csr.ch_running = align_bus.wr_running;

  // Calibration per group: statistics engine, qualifier, sequencer and trim
  // controller. The sequencer owns the correction offers of its two channels
  // while CAL_CTRL.ENABLE is set; the register block's manual set is offered
  // at commits otherwise.
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    localparam int unsigned CH_A = 2 * g;
    localparam int unsigned CH_B = 2 * g + 1;

    rsl_stats_if #(
      .NUM_LANES(NUM_LANES)
    ) stats_bus ();

    rsl_trim_if #(
      .NUM_LANES(NUM_LANES)
    ) trim_bus ();

    rsl_coef_if #(
      .NUM_LANES(NUM_LANES)
    ) seq_coef[2] ();

    rsl_cal_tap_if #(
      .NUM_LANES(NUM_LANES)
    ) rule_bus ();

    logic                                      qual_start;
    logic                                      qual_full;
    logic                                      qual_band;
    logic                                      qual_pair_mode;
    logic [3:0]                                qual_window_log2_m10;
    logic [15:0]                               qual_ovr_thresh;
    logic [31:0]                               qual_power_thresh;
    logic [15:0]                               qual_tone_c;
    logic                                      qual_read_en;
    logic [$clog2(2*NUM_LANES)-1:0]            qual_read_subadc;
    logic [2:0]                                qual_read_quantity;
    logic signed [53:0]                        qual_read_data;
    logic                                      qual_busy;
    logic                                      qual_done;
    logic [1:0][2:0]                           qual_reasons;
    logic [1:0][NUM_LANES-1:0][TRIM_W-1:0]     group_trim_code;
    logic [CAL_IRQ_W-1:0]                      seq_evt_cal;
    logic                                      cal_owned;

    assign group_trim_code = trim_code[2*g*NUM_LANES*TRIM_W+:2*NUM_LANES*TRIM_W];

    rsl_stats_engine #(
      .NUM_LANES(NUM_LANES),
      .GROUP(g)
    ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .beat_a(out_beat[CH_A].rx),
      .beat_b(out_beat[CH_B].rx),
      .coef_a(coef_bus[CH_A].mon),
      .coef_b(coef_bus[CH_B].mon),
      .stats(stats_bus.engine)
    );

    rsl_cal_arith_if qual_arith ();

    rsl_qualifier #(
      .NUM_LANES(NUM_LANES)
    ) u_qualifier (
      .clk(clk),
      .rst_n(rst_n),
      .start(qual_start),
      .full(qual_full),
      .band(qual_band),
      .pair_mode(qual_pair_mode),
      .window_log2_m10(qual_window_log2_m10),
      .qual_ovr_thresh(qual_ovr_thresh),
      .qual_power_thresh(qual_power_thresh),
      .qual_tone_c(qual_tone_c),
      .read_en(qual_read_en),
      .read_subadc(qual_read_subadc),
      .read_quantity(qual_read_quantity),
      .read_data(qual_read_data),
      .drift_busy(stats_bus.drift_busy),
      .drift(stats_bus.drift),
      .arith(qual_arith.user),
      .busy(qual_busy),
      .done(qual_done),
      .reasons(qual_reasons)
    );

    rsl_cal_sequencer #(
      .NUM_LANES(NUM_LANES),
      .GROUP(g)
    ) u_cal_sequencer (
      .clk(clk),
      .rst_n(rst_n),
      .stats(stats_bus.seq),
      .coef_a(seq_coef[0].src),
      .coef_b(seq_coef[1].src),
      .trim(trim_bus.seq),
      .rule(rule_bus.seq),
      .pair_mode(pair_mode[g]),
      .cal_cfg(csr.cal_cfg[g]),
      .trim_code(group_trim_code),
      .manual_tap({csr.coef_tap[CH_B], csr.coef_tap[CH_A]}),
      .ch_enabled(align_bus.ch_enable[CH_B:CH_A]),
      .ch_running(align_bus.wr_running[CH_B:CH_A]),
      .qual_start(qual_start),
      .qual_full(qual_full),
      .qual_band(qual_band),
      .qual_pair_mode(qual_pair_mode),
      .qual_window_log2_m10(qual_window_log2_m10),
      .qual_ovr_thresh(qual_ovr_thresh),
      .qual_power_thresh(qual_power_thresh),
      .qual_tone_c(qual_tone_c),
      .qual_read_en(qual_read_en),
      .qual_read_subadc(qual_read_subadc),
      .qual_read_quantity(qual_read_quantity),
      .qual_read_data(qual_read_data),
      .qual_busy(qual_busy),
      .qual_done(qual_done),
      .qual_reasons(qual_reasons),
      .qual_arith(qual_arith.owner),
      .cal_status(csr.cal_status[g]),
      .evt_cal(seq_evt_cal),
      .evt_window(csr.evt_cal_window[g])
    );

    rsl_cal_bandwidth #(
      .NUM_LANES(NUM_LANES)
    ) u_cal_bandwidth (
      .clk(clk),
      .rst_n(rst_n),
      .tap(rule_bus.rule)
    );

    rsl_trim_ctrl #(
      .NUM_LANES(NUM_LANES),
      .GROUP(g)
    ) u_trim_ctrl (
      .clk(clk),
      .rst_n(rst_n),
      .seq(trim_bus.ctrl),
      .csr(csr.trim),
      .frame_boundary_ahead(frame_boundary_ahead),
      .trim_load(trim_load[2*g+:2]),
      .trim_code(trim_code[2*g*NUM_LANES*TRIM_W+:2*NUM_LANES*TRIM_W]),
      .trim_ack(trim_ack[2*g+:2])
    );

    // Offer ownership follows the committed ENABLE, so a commit that clears it
    // already offers the manual set.
    assign cal_owned = csr.cal_cfg[g].enable;

    for (genvar s = 0; s < 2; s++) begin : g_side
      localparam int unsigned CH = 2 * g + s;

      assign coef_bus[CH].update = cal_owned ? seq_coef[s].update : coef_offer_q;
      assign coef_bus[CH].offset = cal_owned ? seq_coef[s].offset : csr.coef_offset[CH];
      assign coef_bus[CH].gain = cal_owned ? seq_coef[s].gain : csr.coef_gain[CH];
      assign coef_bus[CH].tap = cal_owned ? seq_coef[s].tap : csr.coef_tap[CH];
      assign seq_coef[s].active_offset = coef_bus[CH].active_offset;
      assign seq_coef[s].active_gain = coef_bus[CH].active_gain;
      assign seq_coef[s].active_tap = coef_bus[CH].active_tap;
      assign seq_coef[s].pending = coef_bus[CH].pending;
      assign seq_coef[s].swapped = coef_bus[CH].swapped;
    end

    assign csr.evt_cal[g][CAL_IRQ_CONVERGED] = seq_evt_cal[CAL_IRQ_CONVERGED];
    assign csr.evt_cal[g][CAL_IRQ_FREEZE_ON] = seq_evt_cal[CAL_IRQ_FREEZE_ON];
    assign csr.evt_cal[g][CAL_IRQ_FREEZE_OFF] = seq_evt_cal[CAL_IRQ_FREEZE_OFF];
    assign csr.evt_cal[g][CAL_IRQ_TAP_RANGE] = seq_evt_cal[CAL_IRQ_TAP_RANGE];

  end

endmodule
