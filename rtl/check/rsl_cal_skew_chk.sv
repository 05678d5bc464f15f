// Assertions for the skew estimate of the calibration update
module rsl_cal_skew_chk #(
    parameter int unsigned COUNT_W = 7,
    parameter int unsigned WIDE_W  = 96
) (
    input logic clk,
    input logic rst_n,

    input logic               cross_saturated,
    input logic               signs,
    input logic [COUNT_W-1:0] count,
    input logic               last_gear,
    input logic [ WIDE_W-1:0] band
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

  // Below the last gear every nonzero error moves its trim
  a_band_only_at_last_gear :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) signs && count != '0 && !last_gear |->
      band == '0);

endmodule
