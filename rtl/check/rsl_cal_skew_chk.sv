// Assertions for the skew estimate of the calibration update
module rsl_cal_skew_chk (
    input logic clk,
    input logic rst_n,

    input logic cross_saturated
);

  // Checks start one edge after a reset at a real clock edge, as in the sequencer checker
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  logic past_valid = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n && $time > 0) reset_seen <= 1'b1;
    past_valid <= reset_seen;
  end

  a_cross_term_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !cross_saturated);

endmodule
