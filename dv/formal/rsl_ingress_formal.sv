// Formal harness of one rsl_ingress channel on two free-running clocks
module rsl_ingress_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES     = 2,
    parameter bit          MIDRUN_RESETS = 1'b1
) (
    input logic                               clk,
    input logic                               adc_clk,
    input logic                               rst_n_in,
    input logic                               adc_rst_n_in,
    input logic                               adc_valid_in,
    input logic [NUM_LANES-1:0][SAMPLE_W-1:0] adc_data_in,
    input logic [NUM_LANES-1:0]               adc_ovr_in,
    input logic                               ramp_en_in,
    input logic                               align_mode_in,
    input logic                               ch_enable_in,
    input logic                               flush_in,
    input logic                               restart_arm_in,
    input logic                               start_valid_in,
    input logic                               release_in,
    input logic [  START_W-1:0]               start_point_in,
    input logic [  FRAME_W-1:0]               frame_len_m1_in,
    input logic [ MFRAME_W-1:0]               mframe_len_m1_in
);

  // Every input changes only at an edge of its own clock. At power-up both
  // domains start in reset, and neither leaves it before the other domain has
  // clocked its own reset, because the flops of an unclocked domain hold
  // random values. After that each reset is free when MIDRUN_RESETS is set.
  logic                               rst_n = 1'b0;
  logic                               adc_rst_n = 1'b0;
  logic                               core_reset_done = 1'b0;
  logic                               adc_reset_done = 1'b0;

  // A reset, once low, stays low for four cycles of each clock, as the
  // interface specification requires of every reset
  logic [2:0] adc_low_adc = '0;
  logic [2:0] adc_low_core = '0;
  logic [2:0] core_low_core = '0;
  logic [2:0] core_low_adc = '0;
  logic       adc_hold;
  logic       core_hold;

  assign adc_hold  = !adc_rst_n && (adc_low_adc < 3'd4 || adc_low_core < 3'd4);
  assign core_hold = !rst_n && (core_low_core < 3'd4 || core_low_adc < 3'd4);

  always_ff @(posedge adc_clk) begin
    adc_low_adc  <= adc_rst_n ? '0 : (adc_low_adc == 3'd7 ? adc_low_adc : adc_low_adc + 1'b1);
    core_low_adc <= rst_n ? '0 : (core_low_adc == 3'd7 ? core_low_adc : core_low_adc + 1'b1);
  end

  always_ff @(posedge clk) begin
    core_low_core <= rst_n ? '0 : (core_low_core == 3'd7 ? core_low_core : core_low_core + 1'b1);
    adc_low_core  <= adc_rst_n ? '0 : (adc_low_core == 3'd7 ? adc_low_core : adc_low_core + 1'b1);
  end
  logic                               adc_valid;
  logic [NUM_LANES-1:0][SAMPLE_W-1:0] adc_data;
  logic [NUM_LANES-1:0]               adc_ovr;
  logic                               ramp_en;

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) adc_reset_done <= 1'b1;
    if (!MIDRUN_RESETS && adc_reset_done && adc_rst_n) begin
      adc_rst_n <= 1'b1;
    end else if (adc_hold) begin
      adc_rst_n <= 1'b0;
    end else begin
      adc_rst_n <= adc_rst_n_in && core_reset_done;
    end
    adc_valid <= adc_valid_in;
    adc_data  <= adc_data_in;
    adc_ovr   <= adc_ovr_in;
  end

  rsl_align_if #(.NUM_CH(1)) ctrl ();

  rsl_beat_if #(.NUM_LANES(NUM_LANES)) beat ();

  always_ff @(posedge clk) begin
    if (!rst_n) core_reset_done <= 1'b1;
    if (!MIDRUN_RESETS && core_reset_done && rst_n) begin
      rst_n <= 1'b1;
    end else if (core_hold) begin
      rst_n <= 1'b0;
    end else begin
      rst_n <= rst_n_in && adc_reset_done;
    end
    ramp_en            <= ramp_en_in;
    ctrl.align_mode    <= align_mode_in;
    ctrl.ch_enable     <= ch_enable_in;
    ctrl.flush         <= flush_in;
    ctrl.restart_arm   <= restart_arm_in;
    ctrl.start_valid   <= start_valid_in;
    ctrl.release_pulse <= release_in;
    ctrl.aligned       <= 1'b0;
    ctrl.lock_event    <= 1'b0;
    ctrl.start_point   <= start_point_in;
    ctrl.frame_len_m1  <= frame_len_m1_in;
    ctrl.mframe_len_m1 <= mframe_len_m1_in;
  end

  rsl_ingress #(
      .CH       (0),
      .NUM_CH   (1),
      .NUM_LANES(NUM_LANES)
  ) u_ingress (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_clk  (adc_clk),
      .adc_rst_n(adc_rst_n),
      .adc_valid(adc_valid),
      .adc_data (adc_data),
      .adc_ovr  (adc_ovr),
      .ramp_en  (ramp_en),
      .pair_mode(1'b0),
      .ctrl     (ctrl),
      .beat     (beat)
  );

endmodule

bind rsl_ingress rsl_ingress_formal_chk u_formal_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .adc_clk           (adc_clk),
    .adc_rst_n         (adc_rst_n),
    .ram_we            (ram_we),
    .ram_waddr         (ram_waddr),
    .ram_raddr         (ram_raddr),
    .rd_pop            (rd_pop),
    .rd_equalize       (rd_equalize),
    .wr_gray           (wr_gray),
    .rd_gray           (rd_gray),
    .wr_ptr            (u_wr.wr_ptr_q),
    .rd_ptr            (u_rd.rd_ptr_q),
    .wr_gray_seen_first(u_rd.u_sync_wr_ptr.stage_q[0]),
    .wr_gray_seen      (u_rd.u_sync_wr_ptr.stage_q[1]),
    .rd_gray_seen_first(u_wr.u_sync_rd_ptr.stage_q[0]),
    .rd_gray_seen      (u_wr.u_sync_rd_ptr.stage_q[1]),
    .take_step         (take_step),
    .head_mark         (ram_rdata[WORD_W-4]),
    .check_step        (rd_mark_epoch_new ? rd_offer_step : rd_step),
    .step_switch       (rd_mark_epoch_new)
);
