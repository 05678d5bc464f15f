// Back half of the bandwidth rule on its own arithmetic, with the front half's values driven by the test
module rsl_bw_back_tb
  import rsl_pkg::TAP_W;
  import rsl_bw_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_ROWS      = num_rows(NUM_LANES),
    localparam int unsigned NUM_GATE_LAGS = NUM_LANES == 4 ? 3 : 2,
    localparam int unsigned GATE_W        = 41,
    localparam int unsigned GAIN_W        = 42,
    localparam int unsigned SUM_W         = 64
) (
    input logic clk,
    input logic rst_n,

    input logic             start,
    input logic [LAG_W-1:0] lag,
    input logic [      7:0] spread_threshold,

    input rho_t  [ NUM_LAGS-1:0]            rho,
    input mean_t [ NUM_ROWS-1:0]            means,
    input x_t    [NUM_LANES-1:0]            x_now,
    input x_t    [NUM_LANES-1:0]            x_one,
    input logic  [NUM_LANES-1:0][TAP_W-1:0] taps,

    input  logic [NUM_GATE_LAGS-1:0][NUM_MODES-1:0][GATE_W-1:0] gate_parts,
    input  logic [    NUM_MODES-1:0][   GAIN_W-1:0]             summed_gain,
    input  logic [    NUM_MODES-1:0][          1:0][ SUM_W-1:0] summed_numerator,
    output logic                                                state_write,
    output logic [    NUM_MODES-1:0][   GATE_W-1:0]             gate_part_next,
    output logic [    NUM_MODES-1:0][   GAIN_W-1:0]             summed_gain_next,
    output logic [    NUM_MODES-1:0][          1:0][ SUM_W-1:0] summed_numerator_next,

    output logic                      busy,
    output logic                      done,
    output logic                      gated,
    output logic                      step_valid,
    output logic [NUM_LANES-1:0][1:0] step,
    output logic [NUM_MODES-1:0]      gate_open,
    output logic [NUM_MODES-1:0]      mode_step
);

  rsl_cal_arith_if #(
      .WIDE_W  (84),
      .MULT_A_W(20),
      .MULT_B_W(27)
  ) arith ();

  rsl_cal_wide #(
      .WIDTH(84)
  ) u_wide (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (arith.request),
      .operate (arith.operate),
      .load    (arith.load),
      .base    (arith.base),
      .x       (arith.x),
      .negate_x(arith.negate_x),
      .y       (arith.y),
      .negate_y(arith.negate_y),
      .result  (arith.result)
  );

  rsl_cal_bw_mult #(
      .A_W(20),
      .B_W(27)
  ) u_mult (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (arith.request),
      .a      (arith.mult_a),
      .b      (arith.mult_b),
      .product(arith.product)
  );

  rsl_cal_bw_back #(
      .NUM_LANES(NUM_LANES)
  ) u_back (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (1'b0),
      .start                (start),
      .lag                  (lag),
      .spread_threshold     (spread_threshold),
      .rho                  (rho),
      .means                (means),
      .x_now                (x_now),
      .x_one                (x_one),
      .taps                 (taps),
      .gate_parts           (gate_parts),
      .summed_gain          (summed_gain),
      .summed_numerator     (summed_numerator),
      .state_write          (state_write),
      .gate_part_next       (gate_part_next),
      .summed_gain_next     (summed_gain_next),
      .summed_numerator_next(summed_numerator_next),
      .arith                (arith.user),
      .busy                 (busy),
      .done                 (done),
      .gated                (gated),
      .step_valid           (step_valid),
      .step                 (step),
      .gate_open            (gate_open),
      .mode_step            (mode_step)
  );

endmodule
