// Layout wrapper: qualifier of one calibration group with flat ports. The
// shared adder and multiplier sit in the sequencer and are laid out with the
// seq unit, so their operands and results are ports of this unit.
module rsl_pnr_qual #(
    parameter  int unsigned NUM_LANES = 4,
    localparam int unsigned WIDE_W    = 84,
    localparam int unsigned MULT_A_W  = 20,
    localparam int unsigned MULT_B_W  = 27
) (
    input logic clk,
    input logic rst_n,

    // Sequencer request
    input logic        start,
    input logic        full,
    input logic        band,
    input logic        pair_mode,
    input logic [ 3:0] window_log2_m10,
    input logic [15:0] qual_ovr_thresh,
    input logic [31:0] qual_power_thresh,
    input logic [15:0] qual_tone_c,

    // Result bank
    output logic                           read_en,
    output logic [$clog2(2*NUM_LANES)-1:0] read_subadc,
    output logic [                    2:0] read_quantity,
    input  logic [                   53:0] read_data,

    // Drift test
    input logic       drift_busy,
    input logic [1:0] drift,

    // Shared adder and multiplier
    output logic                                arith_request,
    output logic                                arith_operate,
    output logic                                arith_load,
    output logic        [           WIDE_W-1:0] arith_base,
    output logic        [           WIDE_W-1:0] arith_x,
    output logic                                arith_negate_x,
    output logic        [           WIDE_W-1:0] arith_y,
    output logic                                arith_negate_y,
    output logic signed [         MULT_A_W-1:0] arith_mult_a,
    output logic signed [         MULT_B_W-1:0] arith_mult_b,
    input  logic        [           WIDE_W-1:0] arith_result,
    input  logic signed [MULT_A_W+MULT_B_W-1:0] arith_product,

    // Verdict
    output logic            busy,
    output logic            done,
    output logic [1:0][2:0] reasons
);

  rsl_cal_arith_if #(
      .WIDE_W  (WIDE_W),
      .MULT_A_W(MULT_A_W),
      .MULT_B_W(MULT_B_W)
  ) arith ();

  assign arith_request  = arith.request;
  assign arith_operate  = arith.operate;
  assign arith_load     = arith.load;
  assign arith_base     = arith.base;
  assign arith_x        = arith.x;
  assign arith_negate_x = arith.negate_x;
  assign arith_y        = arith.y;
  assign arith_negate_y = arith.negate_y;
  assign arith_mult_a   = arith.mult_a;
  assign arith_mult_b   = arith.mult_b;
  assign arith.result   = arith_result;
  assign arith.product  = arith_product;

  rsl_qualifier #(
      .NUM_LANES(NUM_LANES)
  ) u_qualifier (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (start),
      .full             (full),
      .band             (band),
      .pair_mode        (pair_mode),
      .window_log2_m10  (window_log2_m10),
      .qual_ovr_thresh  (qual_ovr_thresh),
      .qual_power_thresh(qual_power_thresh),
      .qual_tone_c      (qual_tone_c),
      .read_en          (read_en),
      .read_subadc      (read_subadc),
      .read_quantity    (read_quantity),
      .read_data        (read_data),
      .drift_busy       (drift_busy),
      .drift            (drift),
      .arith            (arith.user),
      .busy             (busy),
      .done             (done),
      .reasons          (reasons)
  );

endmodule
