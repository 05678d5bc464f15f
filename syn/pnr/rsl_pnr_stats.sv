// Layout wrapper: statistics engine of one calibration group with flat ports
module rsl_pnr_stats
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    // Corrected beats of the group's two channels
    input logic [1:0]                           beat_valid,
    input logic [1:0][NUM_LANES-1:0][OUT_W-1:0] beat_sample,
    input logic [1:0][NUM_LANES-1:0]            beat_ovr,
    input logic [1:0]                           beat_mark,
    input logic [1:0][          2:0]            beat_mark_lane,
    input logic [1:0]                           beat_first,
    input logic [1:0]                           beat_ramp,
    input logic [1:0][  INDEX_W-1:0]            beat_index,
    input logic [1:0]                           beat_aligned,
    input logic [1:0]                           beat_pair,
    input logic [1:0]                           coef_pending,
    input logic [1:0]                           coef_swapped,

    // Window control and result bank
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

    // Drift test for the qualifier
    output logic       drift_busy,
    output logic [1:0] drift
);

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) beat[2] ();

  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef[2] ();

  rsl_stats_if #(.NUM_LANES(NUM_LANES)) stats_bus ();

  for (genvar side = 0; side < 2; side++) begin : g_side
    assign beat[side].valid         = beat_valid[side];
    assign beat[side].sample        = beat_sample[side];
    assign beat[side].ovr           = beat_ovr[side];
    assign beat[side].mark          = beat_mark[side];
    assign beat[side].mark_lane     = beat_mark_lane[side];
    assign beat[side].first         = beat_first[side];
    assign beat[side].ramp          = beat_ramp[side];
    assign beat[side].index         = beat_index[side];
    assign beat[side].aligned       = beat_aligned[side];
    assign beat[side].pair          = beat_pair[side];

    // The engine reads only the swap status of each correction
    assign coef[side].update        = 1'b0;
    assign coef[side].offset        = '0;
    assign coef[side].gain          = '0;
    assign coef[side].tap           = '0;
    assign coef[side].active_offset = '0;
    assign coef[side].active_gain   = '0;
    assign coef[side].active_tap    = '0;
    assign coef[side].pending       = coef_pending[side];
    assign coef[side].swapped       = coef_swapped[side];
  end

  assign stats_bus.enable          = enable;
  assign stats_bus.request         = request;
  assign stats_bus.kind            = kind;
  assign stats_bus.lag             = lag;
  assign stats_bus.window_log2_m10 = window_log2_m10;
  assign stats_bus.pair_mode       = pair_mode;
  assign stats_bus.take            = take;
  assign busy                      = stats_bus.busy;
  assign started                   = stats_bus.started;
  assign done                      = stats_bus.done;
  assign discarded                 = stats_bus.discarded;
  assign finished                  = stats_bus.finished;
  assign stats_bus.read_en         = read_en;
  assign stats_bus.read_subadc     = read_subadc;
  assign stats_bus.read_quantity   = read_quantity;
  assign read_data                 = stats_bus.read_data;
  assign drift_busy                = stats_bus.drift_busy;
  assign drift                     = stats_bus.drift;

  rsl_stats_engine #(
      .NUM_LANES(NUM_LANES),
      .GROUP    (0)
  ) u_stats (
      .clk   (clk),
      .rst_n (rst_n),
      .beat_a(beat[0].rx),
      .beat_b(beat[1].rx),
      .coef_a(coef[0].mon),
      .coef_b(coef[1].mon),
      .stats (stats_bus.engine)
  );

endmodule
