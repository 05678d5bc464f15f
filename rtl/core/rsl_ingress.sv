// One channel of ADC ingress: write side on adc_clk, 16-word elastic buffer,
// read side on clk. Only Gray pointers, the flush handshake, the frame length
// offer toggle and status levels cross between the two halves, each through
// rsl_sync. The offered F is quasi-static under that toggle.
module rsl_ingress
  import rsl_pkg::*;
#(
    parameter int unsigned CH = 0,
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               adc_clk,
    input logic                               adc_rst_n,
    input logic                               adc_valid,
    input logic [NUM_LANES-1:0][SAMPLE_W-1:0] adc_data,
    input logic [NUM_LANES-1:0]               adc_ovr,
    input logic                               ramp_en,
    input logic                               pair_mode,

    rsl_align_if.ingress ctrl,
    rsl_beat_if.tx       beat
);

  localparam int unsigned WORD_W = NUM_LANES * (SAMPLE_W + 1) + 7;
  localparam int unsigned ADDR_W = EB_PTR_W - 1;

  // Buffer ports
  logic                ram_we;
  logic [  ADDR_W-1:0] ram_waddr;
  logic [  WORD_W-1:0] ram_wdata;
  logic [  ADDR_W-1:0] ram_raddr;
  logic [  WORD_W-1:0] ram_rdata;

  // Crossing flops
  logic                flush_req;
  logic                align_mode_req;
  logic                ramp_en_req;
  logic                restart_arm_req;
  logic                start_valid_req;
  logic [EB_PTR_W-1:0] rd_gray;
  logic [EB_PTR_W-1:0] wr_gray;
  logic [ FRAME_W-1:0] offer_len_m1;
  logic                offer_epoch;
  logic                take_epoch;
  logic                wr_running_raw;
  logic                wr_flush_ack_raw;
  logic                wr_restarted_raw;
  logic                wr_writing_raw;
  logic                wr_late_raw;
  logic                wr_overflow_toggle_raw;

  // Checker taps, read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  logic                wr_full;
  logic                wr_flushed_adc;
  logic                rd_pop;
  logic                rd_release_now;
  logic                rd_equalize;
  logic [ FRAME_W+1:0] take_step;
  logic                rd_offer_acked;
  logic                rd_flushing;
  logic                rd_streaming;
  logic                rd_mark_epoch_new;
  logic                rd_epoch;
  logic [ FRAME_W+1:0] rd_offer_step;
  logic [ FRAME_W+1:0] rd_step;
  /* verilator lint_on UNUSEDSIGNAL */

  if (CH >= NUM_CH) begin : g_bad_channel
    $error("rsl_ingress: CH must be below NUM_CH");
  end

  rsl_ingress_wr #(
      .NUM_LANES(NUM_LANES),
      .WORD_W   (WORD_W)
  ) u_wr (
      .adc_clk        (adc_clk),
      .adc_rst_n      (adc_rst_n),
      .adc_valid      (adc_valid),
      .adc_data       (adc_data),
      .adc_ovr        (adc_ovr),
      .flush_req      (flush_req),
      .align_mode     (align_mode_req),
      .ramp_en        (ramp_en_req),
      .restart_arm    (restart_arm_req),
      .start_valid    (start_valid_req),
      .rd_gray        (rd_gray),
      .offer_epoch    (offer_epoch),
      .start_point    (ctrl.start_point),
      .offer_len_m1   (offer_len_m1),
      .ram_we         (ram_we),
      .ram_waddr      (ram_waddr),
      .ram_wdata      (ram_wdata),
      .wr_gray        (wr_gray),
      .running        (wr_running_raw),
      .flush_ack      (wr_flush_ack_raw),
      .restarted      (wr_restarted_raw),
      .writing        (wr_writing_raw),
      .late           (wr_late_raw),
      .overflow_toggle(wr_overflow_toggle_raw),
      .take_epoch     (take_epoch),
      .wr_full        (wr_full),
      .wr_flushed     (wr_flushed_adc),
      .take_step      (take_step)
  );

  rsl_dc_ram #(
      .WIDTH (WORD_W),
      .DEPTH (EB_DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .wclk (adc_clk),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata),
      .raddr(ram_raddr),
      .rdata(ram_rdata)
  );

  // Per-channel slices of the shared interface
  logic                     wr_running;
  logic                     wr_flushed;
  logic                     wr_restarted;
  logic                     wr_writing;
  logic                     wr_late;
  logic                     rd_released;
  logic                     rd_aligned;
  logic                     rd_head_first;
  logic [        OCC_W-1:0] rd_occupancy;
  logic                     rd_mark_pop;
  logic [OCC_SAMPLES_W-1:0] rd_occ_samples;
  logic                     evt_slip;
  logic                     evt_overflow;
  logic                     evt_underflow;
  logic                     evt_lost;

  rsl_ingress_rd #(
      .NUM_LANES(NUM_LANES),
      .WORD_W   (WORD_W)
  ) u_rd (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .align_mode            (ctrl.align_mode),
      .ch_enable             (ctrl.ch_enable[CH]),
      .flush                 (ctrl.flush[CH]),
      .restart_arm           (ctrl.restart_arm),
      .start_valid           (ctrl.start_valid),
      .release_pulse         (ctrl.release_pulse),
      .aligned               (ctrl.aligned),
      .ramp_en               (ramp_en),
      .frame_len_m1          (ctrl.frame_len_m1),
      .mframe_len_m1         (ctrl.mframe_len_m1),
      .wr_gray               (wr_gray),
      .wr_running_raw        (wr_running_raw),
      .wr_flush_ack_raw      (wr_flush_ack_raw),
      .wr_restarted_raw      (wr_restarted_raw),
      .wr_writing_raw        (wr_writing_raw),
      .wr_late_raw           (wr_late_raw),
      .wr_overflow_toggle_raw(wr_overflow_toggle_raw),
      .take_epoch_raw        (take_epoch),
      .flush_req             (flush_req),
      .align_mode_req        (align_mode_req),
      .ramp_en_req           (ramp_en_req),
      .restart_arm_req       (restart_arm_req),
      .start_valid_req       (start_valid_req),
      .rd_gray               (rd_gray),
      .offer_len_m1          (offer_len_m1),
      .offer_epoch           (offer_epoch),
      .ram_raddr             (ram_raddr),
      .ram_rdata             (ram_rdata),
      .wr_running            (wr_running),
      .wr_flushed            (wr_flushed),
      .wr_restarted          (wr_restarted),
      .wr_writing            (wr_writing),
      .wr_late               (wr_late),
      .rd_released           (rd_released),
      .rd_aligned            (rd_aligned),
      .rd_head_first         (rd_head_first),
      .rd_occupancy          (rd_occupancy),
      .rd_mark_pop           (rd_mark_pop),
      .rd_occ_samples        (rd_occ_samples),
      .evt_slip              (evt_slip),
      .evt_overflow          (evt_overflow),
      .evt_underflow         (evt_underflow),
      .evt_lost              (evt_lost),
      .beat_valid            (beat.valid),
      .beat_sample           (beat.sample),
      .beat_ovr              (beat.ovr),
      .beat_mark             (beat.mark),
      .beat_mark_lane        (beat.mark_lane),
      .beat_first            (beat.first),
      .beat_ramp             (beat.ramp),
      .beat_index            (beat.index),
      .beat_mframe_end       (beat.mframe_end),
      .beat_aligned          (beat.aligned),
      .rd_pop                (rd_pop),
      .rd_release_now        (rd_release_now),
      .rd_equalize           (rd_equalize),
      .rd_offer_acked        (rd_offer_acked),
      .rd_flushing           (rd_flushing),
      .rd_streaming          (rd_streaming),
      .rd_mark_epoch_new     (rd_mark_epoch_new),
      .rd_epoch              (rd_epoch),
      .rd_offer_step         (rd_offer_step),
      .rd_step               (rd_step)
  );

  assign ctrl.wr_running[CH]     = wr_running;
  assign ctrl.wr_flushed[CH]     = wr_flushed;
  assign ctrl.wr_restarted[CH]   = wr_restarted;
  assign ctrl.wr_writing[CH]     = wr_writing;
  assign ctrl.wr_late[CH]        = wr_late;
  assign ctrl.rd_released[CH]    = rd_released;
  assign ctrl.rd_aligned[CH]     = rd_aligned;
  assign ctrl.rd_head_first[CH]  = rd_head_first;
  assign ctrl.rd_occupancy[CH]   = rd_occupancy;
  assign ctrl.rd_mark_pop[CH]    = rd_mark_pop;
  assign ctrl.rd_occ_samples[CH] = rd_occ_samples;
  assign ctrl.evt_slip[CH]       = evt_slip;
  assign ctrl.evt_overflow[CH]   = evt_overflow;
  assign ctrl.evt_underflow[CH]  = evt_underflow;
  assign ctrl.evt_lost[CH]       = evt_lost;

  // Pair mode of the group, carried by every raw beat into the correction
  assign beat.pair = pair_mode;

endmodule
