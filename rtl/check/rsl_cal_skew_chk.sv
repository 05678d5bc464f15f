// Assertions for the skew estimate of the calibration update
module rsl_cal_skew_chk (
    input logic clk,
    input logic rst_n,

    input logic cross_saturated
);

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  a_cross_term_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !cross_saturated);

endmodule
