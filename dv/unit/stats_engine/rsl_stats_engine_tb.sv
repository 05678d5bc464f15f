// Flat-port wrapper of rsl_stats_engine for the unit test
module rsl_stats_engine_tb
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           a_valid,
    input  logic [    NUM_LANES*OUT_W-1:0] a_sample,
    input  logic [          NUM_LANES-1:0] a_ovr,
    input  logic                           a_mark,
    input  logic [                    2:0] a_mark_lane,
    input  logic                           a_pending,
    input  logic                           b_valid,
    input  logic [    NUM_LANES*OUT_W-1:0] b_sample,
    input  logic [          NUM_LANES-1:0] b_ovr,
    input  logic                           b_mark,
    input  logic [                    2:0] b_mark_lane,
    input  logic                           b_pending,
    input  logic                           enable,
    input  logic                           request,
    input  logic [                    1:0] kind,
    input  logic [                    3:0] lag,
    input  logic [                    3:0] window_log2_m10,
    input  logic                           pair_mode,
    input  logic [                    1:0] take,
    output logic                           busy,
    output logic                           started,
    output logic                           done,
    output logic                           discarded,
    output logic [                    1:0] finished,
    input  logic                           read_en,
    input  logic [$clog2(2*NUM_LANES)-1:0] read_subadc,
    input  logic [                    2:0] read_quantity,
    output logic [                   53:0] read_data,
    output logic                           drift_busy,
    output logic [                    1:0] drift
);

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) beat_a ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) beat_b ();

  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef_a ();
  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef_b ();
  rsl_stats_if #(.NUM_LANES(NUM_LANES)) stats ();

  assign beat_a.valid = a_valid;
  assign beat_a.sample = a_sample;
  assign beat_a.ovr = a_ovr;
  assign beat_a.mark = a_mark;
  assign beat_a.mark_lane = a_mark_lane;
  assign beat_a.first = 1'b0;
  assign beat_a.ramp = 1'b0;
  assign beat_a.index = '0;
  assign beat_a.aligned = 1'b1;
  assign beat_a.pair = pair_mode;

  assign beat_b.valid = b_valid;
  assign beat_b.sample = b_sample;
  assign beat_b.ovr = b_ovr;
  assign beat_b.mark = b_mark;
  assign beat_b.mark_lane = b_mark_lane;
  assign beat_b.first = 1'b0;
  assign beat_b.ramp = 1'b0;
  assign beat_b.index = '0;
  assign beat_b.aligned = 1'b1;
  assign beat_b.pair = pair_mode;

  assign coef_a.pending = a_pending;
  assign coef_a.swapped = 1'b0;
  assign coef_b.pending = b_pending;
  assign coef_b.swapped = 1'b0;

  assign stats.enable = enable;
  assign stats.request = request;
  assign stats.kind = kind;
  assign stats.lag = lag;
  assign stats.window_log2_m10 = window_log2_m10;
  assign stats.pair_mode = pair_mode;
  assign stats.take = take;
  assign stats.read_en = read_en;
  assign stats.read_subadc = read_subadc;
  assign stats.read_quantity = read_quantity;
  assign busy = stats.busy;
  assign started = stats.started;
  assign done = stats.done;
  assign discarded = stats.discarded;
  assign finished = stats.finished;
  assign read_data = stats.read_data;
  assign drift_busy = stats.drift_busy;
  assign drift = stats.drift;

  rsl_stats_engine #(
      .NUM_LANES(NUM_LANES),
      .GROUP    (0)
  ) u_engine (
      .clk   (clk),
      .rst_n (rst_n),
      .beat_a(beat_a.rx),
      .beat_b(beat_b.rx),
      .coef_a(coef_a.mon),
      .coef_b(coef_b.mon),
      .stats (stats.engine)
  );

endmodule
