// Layout wrapper: bandwidth rule engine of one calibration group with flat ports
module rsl_pnr_rule #(
    parameter int unsigned NUM_LANES = 4
) (
    input logic clk,
    input logic rst_n,

    // Request
    input logic                              clear,
    input logic                              start,
    input logic                              set,
    input logic        [          3:0]       lag,
    input logic signed [NUM_LANES-1:0][11:0] taps,
    input logic        [          7:0]       spread,

    // Completion
    output logic                             busy,
    output logic                             done,
    output logic                             step_valid,
    output logic signed [NUM_LANES-1:0][1:0] step,
    output logic                             gated,

    // Result reads
    output logic                                  read_en,
    output logic        [$clog2(2*NUM_LANES)-1:0] read_subadc,
    output logic        [                    2:0] read_quantity,
    input  logic signed [                   53:0] read_data
);

  rsl_cal_tap_if #(.NUM_LANES(NUM_LANES)) tap_bus ();

  assign tap_bus.clear     = clear;
  assign tap_bus.start     = start;
  assign tap_bus.set       = set;
  assign tap_bus.lag       = lag;
  assign tap_bus.taps      = taps;
  assign tap_bus.spread    = spread;
  assign busy              = tap_bus.busy;
  assign done              = tap_bus.done;
  assign step_valid        = tap_bus.step_valid;
  assign step              = tap_bus.step;
  assign gated             = tap_bus.gated;
  assign read_en           = tap_bus.read_en;
  assign read_subadc       = tap_bus.read_subadc;
  assign read_quantity     = tap_bus.read_quantity;
  assign tap_bus.read_data = read_data;

  rsl_cal_bandwidth #(
      .NUM_LANES(NUM_LANES)
  ) u_rule (
      .clk  (clk),
      .rst_n(rst_n),
      .tap  (tap_bus.rule)
  );

endmodule
