// Assertions for the set state of a calibration group
module rsl_cal_sets_chk #(
    parameter int unsigned LATE_W = 10
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic [1:0] set_track,
    input logic [1:0][LATE_W-1:0] late_count
);

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  a_sets_kept_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !enable |=> $stable(
      {set_track, late_count}
  ));

endmodule
