// Unit testbench top: one ingress channel and the skew monitor, flat ports
module rsl_ingress_tb
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_LANES = 4
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          adc_clk,
    input  logic                          adc_rst_n,
    input  logic                          adc_valid,
    input  logic [NUM_LANES*SAMPLE_W-1:0] adc_data,
    input  logic [         NUM_LANES-1:0] adc_ovr,
    input  logic                          ramp_en,
    // Alignment side
    input  logic [           FRAME_W-1:0] frame_len_m1,
    input  logic [          MFRAME_W-1:0] mframe_len_m1,
    input  logic                          ch_enable,
    input  logic                          align_mode,
    input  logic                          flush,
    input  logic                          restart_arm,
    input  logic [           START_W-1:0] start_point,
    input  logic                          start_valid,
    input  logic                          release_pulse,
    input  logic                          aligned,
    input  logic                          lock_event,
    output logic                          wr_running,
    output logic                          wr_flushed,
    output logic                          wr_restarted,
    output logic                          wr_writing,
    output logic                          wr_late,
    output logic                          rd_released,
    output logic                          rd_head_first,
    output logic [             OCC_W-1:0] rd_occupancy,
    output logic                          rd_mark_pop,
    output logic [     OCC_SAMPLES_W-1:0] rd_occ_samples,
    output logic                          evt_slip,
    output logic                          evt_overflow,
    output logic                          evt_underflow,
    output logic                          evt_lost,
    // Beat
    output logic                          beat_valid,
    output logic [NUM_LANES*SAMPLE_W-1:0] beat_sample,
    output logic [         NUM_LANES-1:0] beat_ovr,
    output logic                          beat_mark,
    output logic [                   2:0] beat_mark_lane,
    output logic                          beat_first,
    output logic                          beat_ramp,
    output logic [           INDEX_W-1:0] beat_index,
    output logic                          beat_aligned,
    // Skew monitor
    input  logic [                  15:0] window_frames,
    input  logic [     OCC_SAMPLES_W-1:0] drift_max,
    input  logic [     OCC_SAMPLES_W-1:0] occ_low,
    input  logic [     OCC_SAMPLES_W-1:0] occ_high,
    output logic [     OCC_SAMPLES_W-1:0] skew_min,
    output logic [     OCC_SAMPLES_W-1:0] skew_max,
    output logic [     OCC_SAMPLES_W-1:0] skew_lock_ref,
    output logic [     OCC_SAMPLES_W-1:0] skew_last,
    output logic                          evt_drift
);

  localparam int unsigned CH = NUM_CH - 1;

  rsl_align_if #(.NUM_CH(NUM_CH)) align_bus ();
  rsl_beat_if #(.NUM_LANES(NUM_LANES)) beat_bus ();
  rsl_csr_if #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES)
  ) csr_bus ();

  assign align_bus.frame_len_m1  = frame_len_m1;
  assign align_bus.mframe_len_m1 = mframe_len_m1;
  assign align_bus.ch_enable     = NUM_CH'(ch_enable) << CH;
  assign align_bus.align_mode    = align_mode;
  assign align_bus.flush         = NUM_CH'(flush) << CH;
  assign align_bus.restart_arm   = restart_arm;
  assign align_bus.start_point   = start_point;
  assign align_bus.start_valid   = start_valid;
  assign align_bus.release_pulse = release_pulse;
  assign align_bus.aligned       = aligned;
  assign align_bus.lock_event    = lock_event;

  // Channels other than CH have no ingress here
  for (genvar other = 0; other < NUM_CH; other++) begin : g_idle
    if (other != CH) begin : g_tie
      assign align_bus.rd_mark_pop[other]    = 1'b0;
      assign align_bus.rd_occ_samples[other] = '0;
      assign align_bus.rd_released[other]    = 1'b0;
      assign align_bus.rd_aligned[other]     = 1'b0;
    end
  end

  assign csr_bus.skew_cfg.window_frames = window_frames;
  assign csr_bus.skew_cfg.drift_max     = drift_max;
  assign csr_bus.skew_cfg.occ_low       = occ_low;
  assign csr_bus.skew_cfg.occ_high      = occ_high;

  rsl_ingress #(
      .CH       (CH),
      .NUM_CH   (NUM_CH),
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
      .ctrl     (align_bus.ingress),
      .beat     (beat_bus.tx)
  );

  rsl_skew_monitor #(
      .NUM_CH(NUM_CH)
  ) u_skew (
      .clk  (clk),
      .rst_n(rst_n),
      .mon  (align_bus.monitor),
      .csr  (csr_bus.skew)
  );

  assign wr_running     = align_bus.wr_running[CH];
  assign wr_flushed     = align_bus.wr_flushed[CH];
  assign wr_restarted   = align_bus.wr_restarted[CH];
  assign wr_writing     = align_bus.wr_writing[CH];
  assign wr_late        = align_bus.wr_late[CH];
  assign rd_released    = align_bus.rd_released[CH];
  assign rd_head_first  = align_bus.rd_head_first[CH];
  assign rd_occupancy   = align_bus.rd_occupancy[CH];
  assign rd_mark_pop    = align_bus.rd_mark_pop[CH];
  assign rd_occ_samples = align_bus.rd_occ_samples[CH];
  assign evt_slip       = align_bus.evt_slip[CH];
  assign evt_overflow   = align_bus.evt_overflow[CH];
  assign evt_underflow  = align_bus.evt_underflow[CH];
  assign evt_lost       = align_bus.evt_lost[CH];

  assign beat_valid     = beat_bus.valid;
  assign beat_sample    = beat_bus.sample;
  assign beat_ovr       = beat_bus.ovr;
  assign beat_mark      = beat_bus.mark;
  assign beat_mark_lane = beat_bus.mark_lane;
  assign beat_first     = beat_bus.first;
  assign beat_ramp      = beat_bus.ramp;
  assign beat_index     = beat_bus.index;
  assign beat_aligned   = beat_bus.aligned;

  assign skew_min       = csr_bus.skew_stat[CH].min;
  assign skew_max       = csr_bus.skew_stat[CH].max;
  assign skew_lock_ref  = csr_bus.skew_stat[CH].lock_ref;
  assign skew_last      = csr_bus.skew_stat[CH].last;
  assign evt_drift      = csr_bus.evt_drift[CH];

endmodule
