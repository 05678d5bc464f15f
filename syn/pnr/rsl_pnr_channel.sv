// Layout wrapper: one channel's ingress, correction and framer with flat ports
module rsl_pnr_channel
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    // ADC words
    input logic                          adc_clk,
    input logic                          adc_rst_n,
    input logic                          adc_valid,
    input logic [NUM_LANES*SAMPLE_W-1:0] adc_data,
    input logic [         NUM_LANES-1:0] adc_ovr,
    input logic                          ramp_en,

    // Alignment control
    input  logic [      FRAME_W-1:0] frame_len_m1,
    input  logic [     MFRAME_W-1:0] mframe_len_m1,
    input  logic                     ch_enable,
    input  logic                     align_mode,
    input  logic                     flush,
    input  logic                     restart_arm,
    input  logic [      START_W-1:0] start_point,
    input  logic                     start_valid,
    input  logic                     release_pulse,
    input  logic                     aligned,
    output logic                     wr_running,
    output logic                     wr_flushed,
    output logic                     wr_restarted,
    output logic                     wr_writing,
    output logic                     wr_late,
    output logic                     rd_released,
    output logic                     rd_head_first,
    output logic [        OCC_W-1:0] rd_occupancy,
    output logic                     rd_mark_pop,
    output logic [OCC_SAMPLES_W-1:0] rd_occ_samples,
    output logic                     evt_slip,
    output logic                     evt_overflow,
    output logic                     evt_underflow,
    output logic                     evt_lost,

    // Coefficients
    input  logic                          coef_update,
    input  logic [NUM_LANES*OFFSET_W-1:0] coef_offset,
    input  logic [  NUM_LANES*GAIN_W-1:0] coef_gain,
    input  logic [   NUM_LANES*TAP_W-1:0] coef_tap,
    output logic [NUM_LANES*OFFSET_W-1:0] coef_active_offset,
    output logic [  NUM_LANES*GAIN_W-1:0] coef_active_gain,
    output logic [   NUM_LANES*TAP_W-1:0] coef_active_tap,
    output logic                          coef_pending,
    output logic                          coef_swapped,

    // Raw beat of the pair partner
    input  logic                          pair_mode,
    input  logic                          partner_valid,
    input  logic [NUM_LANES*SAMPLE_W-1:0] partner_sample,
    input  logic                          partner_ramp,

    // Output stream
    output logic [NUM_LANES*OUT_W-1:0] m_axis_tdata,
    output logic [      TUSER_W-1:0]   m_axis_tuser,
    output logic                       m_axis_tvalid,
    input  logic                       m_axis_tready,
    output logic                       evt_drop
);

  rsl_align_if #(.NUM_CH(1)) align_bus ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) raw_beat ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) out_beat ();

  // Without pair mode the framer never reads its partner
  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) partner_beat ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) partner_raw ();

  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef_bus ();

  // Alignment bus
  assign align_bus.frame_len_m1  = frame_len_m1;
  assign align_bus.mframe_len_m1 = mframe_len_m1;
  assign align_bus.ch_enable     = ch_enable;
  assign align_bus.align_mode    = align_mode;
  assign align_bus.flush         = flush;
  assign align_bus.restart_arm   = restart_arm;
  assign align_bus.start_point   = start_point;
  assign align_bus.start_valid   = start_valid;
  assign align_bus.release_pulse = release_pulse;
  assign align_bus.aligned       = aligned;
  assign align_bus.lock_event    = 1'b0;

  assign wr_running     = align_bus.wr_running;
  assign wr_flushed     = align_bus.wr_flushed;
  assign wr_restarted   = align_bus.wr_restarted;
  assign wr_writing     = align_bus.wr_writing;
  assign wr_late        = align_bus.wr_late;
  assign rd_released    = align_bus.rd_released;
  assign rd_head_first  = align_bus.rd_head_first;
  assign rd_occupancy   = align_bus.rd_occupancy;
  assign rd_mark_pop    = align_bus.rd_mark_pop;
  assign rd_occ_samples = align_bus.rd_occ_samples;
  assign evt_slip       = align_bus.evt_slip;
  assign evt_overflow   = align_bus.evt_overflow;
  assign evt_underflow  = align_bus.evt_underflow;
  assign evt_lost       = align_bus.evt_lost;

  // Coefficient bus
  assign coef_bus.update    = coef_update;
  assign coef_bus.offset    = coef_offset;
  assign coef_bus.gain      = coef_gain;
  assign coef_bus.tap       = coef_tap;
  assign coef_active_offset = coef_bus.active_offset;
  assign coef_active_gain   = coef_bus.active_gain;
  assign coef_active_tap    = coef_bus.active_tap;
  assign coef_pending       = coef_bus.pending;
  assign coef_swapped       = coef_bus.swapped;

  assign partner_beat.valid     = 1'b0;
  assign partner_beat.sample    = '0;
  assign partner_beat.ovr       = '0;
  assign partner_beat.mark      = 1'b0;
  assign partner_beat.mark_lane = '0;
  assign partner_beat.first     = 1'b0;
  assign partner_beat.ramp      = 1'b0;
  assign partner_beat.index     = '0;
  assign partner_beat.mframe_end = 1'b0;
  assign partner_beat.aligned   = 1'b0;
  assign partner_beat.pair      = 1'b0;

  // The correction reads only the partner's valid, samples and ramp flag
  assign partner_raw.valid      = partner_valid;
  assign partner_raw.sample     = partner_sample;
  assign partner_raw.ovr        = '0;
  assign partner_raw.mark       = 1'b0;
  assign partner_raw.mark_lane  = '0;
  assign partner_raw.first      = 1'b0;
  assign partner_raw.ramp       = partner_ramp;
  assign partner_raw.index      = '0;
  assign partner_raw.mframe_end = 1'b0;
  assign partner_raw.aligned    = 1'b0;
  assign partner_raw.pair       = pair_mode;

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
      .pair_mode(pair_mode),
      .ctrl     (align_bus.ingress),
      .beat     (raw_beat.tx)
  );

  // The correction keeps its pair inputs, so that the partner registers and
  // the pair-mode neighbour selects of channel A are laid out too
  rsl_correction #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (1'b1),
      .UPPER    (1'b0)
  ) u_correction (
      .clk      (clk),
      .rst_n    (rst_n),
      .din      (raw_beat.rx),
      .partner  (partner_raw.rx),
      .dout     (out_beat.tx),
      .coef     (coef_bus.dst)
  );

  rsl_framer #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (1'b0),
      .UPPER    (1'b0)
  ) u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .own          (out_beat.rx),
      .partner      (partner_beat.rx),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .evt_drop     (evt_drop)
  );

endmodule
