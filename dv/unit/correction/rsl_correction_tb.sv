// Flat-port wrapper of rsl_correction for the unit test
module rsl_correction_tb
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b0,
    parameter bit          UPPER     = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          din_valid,
    input  logic [NUM_LANES*SAMPLE_W-1:0] din_sample,
    input  logic [         NUM_LANES-1:0] din_ovr,
    input  logic                          din_mark,
    input  logic [                   2:0] din_mark_lane,
    input  logic                          din_first,
    input  logic                          din_ramp,
    input  logic [           INDEX_W-1:0] din_index,
    input  logic                          din_aligned,
    input  logic                          pair_mode,
    input  logic                          partner_valid,
    input  logic [NUM_LANES*SAMPLE_W-1:0] partner_sample,
    input  logic                          partner_ramp,
    output logic                          dout_valid,
    output logic [   NUM_LANES*OUT_W-1:0] dout_sample,
    output logic [         NUM_LANES-1:0] dout_ovr,
    output logic                          dout_mark,
    output logic [                   2:0] dout_mark_lane,
    output logic                          dout_first,
    output logic                          dout_ramp,
    output logic [           INDEX_W-1:0] dout_index,
    output logic                          dout_aligned,
    output logic                          dout_pair,
    input  logic                          coef_update,
    input  logic [NUM_LANES*OFFSET_W-1:0] coef_offset,
    input  logic [  NUM_LANES*GAIN_W-1:0] coef_gain,
    input  logic [   NUM_LANES*TAP_W-1:0] coef_tap,
    output logic [NUM_LANES*OFFSET_W-1:0] active_offset,
    output logic [  NUM_LANES*GAIN_W-1:0] active_gain,
    output logic [   NUM_LANES*TAP_W-1:0] active_tap,
    output logic                          coef_pending,
    output logic                          coef_swapped
);

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) din ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) partner ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) dout ();

  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef ();

  assign din.valid = din_valid;
  assign din.sample = din_sample;
  assign din.ovr = din_ovr;
  assign din.mark = din_mark;
  assign din.mark_lane = din_mark_lane;
  assign din.first = din_first;
  assign din.ramp = din_ramp;
  assign din.index = din_index;
  assign din.mframe_end = 1'b0;
  assign din.aligned = din_aligned;
  assign din.pair = pair_mode;

  // Only the partner's valid, samples and ramp flag reach the correction
  assign partner.valid = partner_valid;
  assign partner.sample = partner_sample;
  assign partner.ovr = '0;
  assign partner.mark = 1'b0;
  assign partner.mark_lane = '0;
  assign partner.first = 1'b0;
  assign partner.ramp = partner_ramp;
  assign partner.index = '0;
  assign partner.mframe_end = 1'b0;
  assign partner.aligned = 1'b0;
  assign partner.pair = pair_mode;

  assign dout_valid = dout.valid;
  assign dout_sample = dout.sample;
  assign dout_ovr = dout.ovr;
  assign dout_mark = dout.mark;
  assign dout_mark_lane = dout.mark_lane;
  assign dout_first = dout.first;
  assign dout_ramp = dout.ramp;
  assign dout_index = dout.index;
  assign dout_aligned = dout.aligned;
  assign dout_pair = dout.pair;

  assign coef.update = coef_update;
  assign coef.offset = coef_offset;
  assign coef.gain = coef_gain;
  assign coef.tap = coef_tap;
  assign active_offset = coef.active_offset;
  assign active_gain = coef.active_gain;
  assign active_tap = coef.active_tap;
  assign coef_pending = coef.pending;
  assign coef_swapped = coef.swapped;

  rsl_correction #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN),
      .UPPER    (UPPER)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .din      (din.rx),
      .partner  (partner.rx),
      .dout     (dout.tx),
      .coef     (coef.dst)
  );

endmodule
