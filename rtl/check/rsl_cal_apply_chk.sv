// Assertions for the coefficient and trim side of the calibration update
module rsl_cal_apply_chk #(
    parameter int unsigned VALUE_W = 18
) (
    input logic clk,
    input logic rst_n,

    input logic                      apply,
    input logic        [        1:0] quantity,
    input logic signed [VALUE_W-1:0] recenter_step,
    input logic                      at_min,
    input logic                      at_max
);

  localparam logic [1:0] Q_SKEW = 2'd2;

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // A positive step lowers every trim
  a_recenter_off_held_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) apply && quantity == Q_SKEW |->
      !(recenter_step > 0 && at_min) && !(recenter_step < 0 && at_max));

  a_recenter_one_code :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) apply && quantity == Q_SKEW |->
      recenter_step >= -1 && recenter_step <= 1);

endmodule
