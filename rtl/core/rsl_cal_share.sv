// Adder and multiplier of a calibration group, shared by the qualifier and the
// update datapath. The qualifier owns them while its busy flop is set, and the
// update only starts after the qualifier's done, so the two never ask for them
// in the same cycle.
module rsl_cal_share #(
    parameter int unsigned WIDE_W   = 84,
    parameter int unsigned MULT_A_W = 20,
    parameter int unsigned MULT_B_W = 27
) (
    input logic clk,
    input logic rst_n,

    input logic qual_busy,

    rsl_cal_arith_if.owner qual_arith,
    rsl_cal_arith_if.owner update_arith
);

  logic arith_enable;
  logic arith_operate, arith_load, arith_negate_x, arith_negate_y;
  logic [WIDE_W-1:0] arith_base, arith_x, arith_y, arith_result;
  logic signed [MULT_A_W-1:0] arith_mult_a;
  logic signed [MULT_B_W-1:0] arith_mult_b;
  logic signed [MULT_A_W+MULT_B_W-1:0] arith_product;

  assign arith_enable = qual_busy ? qual_arith.request : update_arith.request;
  assign arith_operate = qual_busy ? qual_arith.operate : update_arith.operate;
  assign arith_load = qual_busy ? qual_arith.load : update_arith.load;
  assign arith_base = qual_busy ? qual_arith.base : update_arith.base;
  assign arith_x = qual_busy ? qual_arith.x : update_arith.x;
  assign arith_negate_x = qual_busy ? qual_arith.negate_x : update_arith.negate_x;
  assign arith_y = qual_busy ? qual_arith.y : update_arith.y;
  assign arith_negate_y = qual_busy ? qual_arith.negate_y : update_arith.negate_y;
  assign arith_mult_a = qual_busy ? qual_arith.mult_a : update_arith.mult_a;
  assign arith_mult_b = qual_busy ? qual_arith.mult_b : update_arith.mult_b;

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

  assign qual_arith.result = arith_result;
  assign qual_arith.product = arith_product;
  assign update_arith.result = arith_result;
  assign update_arith.product = arith_product;

endmodule
