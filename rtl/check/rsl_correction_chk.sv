// Assertions of rsl_correction
module rsl_correction_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1,
    parameter bit          UPPER     = 1'b0
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               din_valid,
    input logic                               din_ramp,
    input logic                               partner_in_valid,
    input logic                               partner_in_ramp,
    input logic                               held_valid,
    input logic                               held_mark,
    input logic                               held_ramp,
    input logic [          2:0]               held_mark_lane,
    input logic                               dout_valid,
    input logic                               coef_update,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    input logic [NUM_LANES-1:0][   TAP_W-1:0] active_tap,
    input logic [NUM_LANES-1:0][   TAP_W-1:0] pending_tap,
    input logic                               pending,
    input logic                               swapped,
    input logic [NUM_LANES-1:0]               swap_lanes,
    input logic [NUM_LANES-1:0]               tap_enable,
    input logic                               pair_in,
    input logic                               pair_on,
    input logic                               partner_valid,
    input logic                               partner_ramp,
    input logic                               dout_pair,
    input logic [NUM_LANES-1:0]               left_ok,
    input logic [NUM_LANES-1:0]               right_ok
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned LAST = NUM_LANES - 1;

  logic [   STAGES-1:0] valid_history_q;
  logic [   STAGES-1:0] pair_history_q;
  logic                 out_of_reset_q;
  logic                 marker_beat;
  logic [NUM_LANES-1:0] tap_nonzero;
  logic                 tap_swap;

  // Checks start one edge after a reset at a real clock edge
  logic                 past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  assign marker_beat = held_valid & held_mark;

  always_comb begin
    tap_swap = 1'b0;
    for (int k = 0; k < NUM_LANES; k++) begin
      tap_nonzero[k] = (active_tap[k] != '0) || (pending_tap[k] != '0);
      tap_swap |= swap_lanes[k] && (pending_tap[k] != '0);
    end
  end

  // Reference delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history_q <= '0;
      pair_history_q  <= '0;
      out_of_reset_q  <= 1'b0;
    end else begin
      valid_history_q <= {valid_history_q[STAGES-2:0], din_valid};
      pair_history_q  <= {pair_history_q[STAGES-2:0], pair_in};
      out_of_reset_q  <= 1'b1;
    end
  end

  // Latency, and nothing in flight survives a reset
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dout_valid == valid_history_q[STAGES-1]);

  a_held_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) held_valid == valid_history_q[0]);

  // A beat leaves with the pair mode of the cycle it arrived in
  a_pair_follows_beat :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    dout_valid |-> dout_pair == pair_history_q[STAGES-1]);

  // Active set changes only behind a held marker beat with a pending set
  a_active_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_of_reset_q && !$stable(
      {active_offset, active_gain, active_tap}
  ) |-> $past(
      marker_beat && pending
  ));

  a_swapped_pulse :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_of_reset_q |-> swapped == $past(
      marker_beat && pending
  ));

  // Pending flag
  a_pending_set :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) coef_update |=> pending);

  a_pending_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    pending && !coef_update && !marker_beat |=> pending);

  a_pending_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) marker_beat && !coef_update |=> !pending);

  // In the marker beat the lanes from the marker lane up take the pending set
  a_swap_from_marker_lane :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) swap_lanes == (
      marker_beat && pending ? {NUM_LANES{1'b1}} << held_mark_lane : '0));

  // Tap registers run whenever either set of the lane has a nonzero tap
  a_tap_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) tap_enable == tap_nonzero);

  // Neighbours across beats need the beat of the cycle before or after, in
  // pair mode only on lane 0 of channel A and lane L-1 of channel B. The
  // neighbour's beat carries our ramp flag, the partner's in pair mode.
  a_left_linked :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    held_valid && left_ok[0] && !(pair_on && UPPER) |-> $past(
      held_valid
  ) && $past(
      pair_on ? partner_ramp : held_ramp
  ) == held_ramp && $past(
      pair_on
  ) == pair_on && (!pair_on || partner_valid && $past(
      partner_valid
  )));

  a_right_linked :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    held_valid && right_ok[LAST] && !(pair_on && !UPPER) |-> din_valid
      && (pair_on ? partner_in_ramp : din_ramp) == held_ramp
      && pair_in == pair_on && (!pair_on || partner_valid && partner_in_valid));

  // Every pair-mode neighbour comes from a partner beat with our ramp flag
  a_partner_missing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    pair_on && !partner_valid |-> (left_ok & right_ok) == '0);

  a_partner_ramp :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    held_valid && pair_on && partner_ramp != held_ramp |-> (left_ok & right_ok) == '0);

  // Discontinuities and swaps seen
  c_swap_same_cycle_update :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) marker_beat && pending && coef_update);

  c_first_lane_no_left :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) held_valid && tap_enable[0] && !left_ok[0]);

  c_last_lane_no_right :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
    held_valid && tap_enable[LAST] && !right_ok[LAST]);

  c_swap_nonzero_tap :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) tap_swap);

  c_tap_enable_rise :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(tap_enable[0]));

  c_tap_enable_fall :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $fell(tap_enable[0]));

  c_last_tap_enable_rise :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(tap_enable[LAST]));

  c_last_tap_enable_fall :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $fell(tap_enable[LAST]));

  if (PAIR_EN) begin : g_pair
    c_partner_missing :
    cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
      pair_on && held_valid && !partner_valid && tap_enable[0]);

    c_partner_ramp_differs :
    cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
      pair_on && held_valid && partner_valid && partner_ramp != held_ramp && tap_enable[0]);

    c_pair_mode_change :
    cover property (@(posedge clk) disable iff (!rst_n || !past_valid) held_valid && $past(
        held_valid
    ) && pair_on != $past(
        pair_on
    ) && tap_enable[0]);
  end

  // The covergroup expansion declares members that are never read
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_swap_lane with function sample (int unsigned lane);
    cp_lane: coverpoint lane {bins lane[] = {[0 : NUM_LANES - 1]};}
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  cg_swap_lane swap_lane_cov = new;

  always_ff @(posedge clk) begin
    if (rst_n && past_valid && marker_beat && pending) swap_lane_cov.sample(int'(held_mark_lane));
  end

endmodule
