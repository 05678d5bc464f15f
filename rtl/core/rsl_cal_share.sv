// One wide adder and one multiplier shared by two users. The first user owns
// them while first_owns is set and the second otherwise, so the users must
// never ask for them in the same cycle.
module rsl_cal_share #(
    parameter int unsigned WIDE_W       = 84,
    parameter int unsigned MULT_A_W     = 20,
    parameter int unsigned MULT_B_W     = 27,
    parameter int unsigned MULT_LATENCY = 4
) (
    input logic clk,
    input logic rst_n,

    input logic first_owns,

    rsl_cal_arith_if.owner first,
    rsl_cal_arith_if.owner second
);

  logic arith_enable;
  logic arith_operate, arith_load, arith_negate_x, arith_negate_y;
  logic [WIDE_W-1:0] arith_base, arith_x, arith_y, arith_result;
  logic signed [MULT_A_W-1:0] arith_mult_a;
  logic signed [MULT_B_W-1:0] arith_mult_b;
  logic signed [MULT_A_W+MULT_B_W-1:0] arith_product;

  assign arith_enable = first_owns ? first.request : second.request;
  assign arith_operate = first_owns ? first.operate : second.operate;
  assign arith_load = first_owns ? first.load : second.load;
  assign arith_base = first_owns ? first.base : second.base;
  assign arith_x = first_owns ? first.x : second.x;
  assign arith_negate_x = first_owns ? first.negate_x : second.negate_x;
  assign arith_y = first_owns ? first.y : second.y;
  assign arith_negate_y = first_owns ? first.negate_y : second.negate_y;
  assign arith_mult_a = first_owns ? first.mult_a : second.mult_a;
  assign arith_mult_b = first_owns ? first.mult_b : second.mult_b;

  rsl_cal_wide #(
      .WIDTH(WIDE_W)
  ) u_wide (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (arith_enable),
      .operate (arith_operate),
      .load    (arith_load),
      .base    (arith_base),
      .x       (arith_x),
      .negate_x(arith_negate_x),
      .y       (arith_y),
      .negate_y(arith_negate_y),
      .result  (arith_result)
  );

  // The rule engine takes the six-stage multiplier, the sequencer the four-stage one
  if (MULT_LATENCY == 6) begin : g_mult_six
    rsl_cal_bw_mult #(
        .A_W(MULT_A_W),
        .B_W(MULT_B_W)
    ) u_mult (
        .clk    (clk),
        .rst_n  (rst_n),
        .enable (arith_enable),
        .a      (arith_mult_a),
        .b      (arith_mult_b),
        .product(arith_product)
    );
  end else begin : g_mult_four
    if (MULT_LATENCY != 4) begin : g_latency_check
      $error("rsl_cal_share: MULT_LATENCY must be 4 or 6");
    end

    rsl_cal_mult #(
        .A_W(MULT_A_W),
        .B_W(MULT_B_W)
    ) u_mult (
        .clk    (clk),
        .rst_n  (rst_n),
        .enable (arith_enable),
        .a      (arith_mult_a),
        .b      (arith_mult_b),
        .product(arith_product)
    );
  end

  assign first.result   = arith_result;
  assign first.product  = arith_product;
  assign second.result  = arith_result;
  assign second.product = arith_product;

endmodule
