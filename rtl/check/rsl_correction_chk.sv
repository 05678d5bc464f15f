// Assertions of rsl_correction
module rsl_correction_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               din_valid,
    input logic                               din_mark,
    input logic [          2:0]               din_mark_lane,
    input logic                               dout_valid,
    input logic                               coef_update,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    input logic                               pending,
    input logic                               swapped,
    input logic [NUM_LANES-1:0]               swap_lanes
);

  localparam int unsigned STAGES = 4;

  logic [STAGES-1:0] valid_history_q;
  logic              out_of_reset_q;
  logic              marker_beat;

  // Checks start one edge after a reset at a real clock edge
  logic              past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  assign marker_beat = din_valid & din_mark;

  // Reference delay line
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_history_q <= '0;
      out_of_reset_q  <= 1'b0;
    end else begin
      valid_history_q <= {valid_history_q[STAGES-2:0], din_valid};
      out_of_reset_q  <= 1'b1;
    end
  end

  // Latency, and nothing in flight survives a reset
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dout_valid == valid_history_q[STAGES-1]);

  // Active set changes only behind a marker beat with a pending set
  a_active_at_marker :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) out_of_reset_q && !$stable(
      {active_offset, active_gain}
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
      marker_beat && pending ? {NUM_LANES{1'b1}} << din_mark_lane : '0));

  // Swaps seen
  c_swap_same_cycle_update :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) marker_beat && pending && coef_update);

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
    if (rst_n && past_valid && marker_beat && pending) swap_lane_cov.sample(int'(din_mark_lane));
  end

endmodule
