// Assertions of the tap in rsl_corr_lane
module rsl_corr_lane_chk
  import rsl_pkg::*;
(
    input logic                       clk,
    input logic [                1:0] stage_enable,
    input logic                       swap,
    input logic                       bypass,
    input logic                       neighbours_ok,
    input logic                       tap_enable,
    input logic [        TAP_H_W-1:0] active_h,
    input logic [        TAP_H_W-1:0] pending_h,
    input logic [        TAP_D_W-1:0] second,
    input logic [        TAP_D_W-1:0] second_ramp,
    input logic [        TAP_D_W-1:0] second_q,
    input logic [        TAP_H_W-1:0] h_q,
    input logic [                1:0] tap_on_q,
    input logic [TAP_H_W+TAP_D_W-2:0] product_q,
    input logic                       tap_term_zero
);

  // The lane has no reset and these checks hold from any state, so they only
  // wait for two edges of history
  logic past_valid;

  rsl_chk_start #(
      .DELAY(2)
  ) u_start (
      .clk   (clk),
      .rst_n (1'b0),
      .active(past_valid)
  );

  logic signed [TAP_H_W+TAP_D_W-2:0] product;

  assign product = $signed(h_q) * $signed(second_q);

  // A missing neighbour gives a zero second difference
  a_missing_neighbour :
  assert property (@(posedge clk) disable iff (!past_valid)
    stage_enable[0] && tap_enable && !neighbours_ok |=> second_q == '0);

  // With the tap on, the lane takes its operands with the beat
  a_tap_loaded :
  assert property (@(posedge clk) disable iff (!past_valid)
    stage_enable[0] && tap_enable |=> h_q == $past(
      swap ? pending_h : active_h
  ) && (!$past(
      neighbours_ok
  ) || second_q == $past(
      bypass ? second_ramp : second
  )));

  a_product_loaded :
  assert property (@(posedge clk) disable iff (!past_valid)
    stage_enable[1] && tap_on_q[0] |=> product_q == $past(
      product
  ));

  // With the tap off, the tap registers hold and the term is zero
  a_tap_held :
  assert property (@(posedge clk) disable iff (!past_valid) !tap_enable |=> $stable(
      second_q
  ) && $stable(
      h_q
  ));

  a_term_forced_zero :
  assert property (@(posedge clk) disable iff (!past_valid) !tap_on_q[1] |-> tap_term_zero);

  // Tap cases
  c_missing_neighbour :
  cover property (@(posedge clk) disable iff (!past_valid)
    stage_enable[0] && tap_enable && !neighbours_ok);

  c_ramp_with_tap :
  cover property (@(posedge clk) disable iff (!past_valid)
    stage_enable[0] && tap_enable && bypass && neighbours_ok);

  c_swap_to_tap :
  cover property (@(posedge clk) disable iff (!past_valid)
    stage_enable[0] && swap && pending_h != '0 && active_h == '0);

  c_swap_from_tap :
  cover property (@(posedge clk) disable iff (!past_valid)
    stage_enable[0] && swap && pending_h == '0 && active_h != '0);

endmodule
