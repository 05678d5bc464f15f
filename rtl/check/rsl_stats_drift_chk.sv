// Assertions and cover points of the drift test
module rsl_stats_drift_chk #(
    parameter int unsigned NUM_SUBADC = 16,
    parameter int unsigned SUM_W = 38,
    parameter int unsigned RAMP_W = 54,
    parameter int unsigned SQ_W = 52
) (
    input logic clk,
    input logic rst_n,

    input logic                              start,
    input logic                              pair,
    input logic [NUM_SUBADC-1:0][ SUM_W-1:0] lane_sum,
    input logic [NUM_SUBADC-1:0][RAMP_W-1:0] lane_ramp,
    input logic [NUM_SUBADC-1:0][  SQ_W-1:0] lane_sq,
    input logic                              busy,
    input logic                              done,
    input logic [           1:0]             drift,

    // Totals and their carries where the test reads them
    input logic mean_used,
    input logic mean_carry,
    input logic totals_used,
    input logic power_carry,
    input logic spread_carry
);

  // Two passes of at most NUM_SUBADC reads and their tails, the test and the next
  // step, for each of two sets
  localparam int unsigned MAX_CYCLES = 4 * NUM_SUBADC + 64;

  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // Handshake with the engine
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) start |-> !busy);

  a_busy_follows_start :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) start |=> busy);

  a_busy_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      busy
  ) |-> ##[1:MAX_CYCLES] !busy);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) done |-> !busy && $past(
      busy
  ));

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $fell(busy) |-> done);

  // The lane accumulators hold while the test reads them
  a_lanes_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) busy && $past(
      busy
  ) |-> $stable(
      lane_sum
  ) && $stable(
      lane_ramp
  ) && $stable(
      lane_sq
  ));

  // Flags only change at the end of a test, and a pair has one set
  a_flags_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !busy && !start |=> $stable(
      drift
  ));

  a_pair_one_set :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !busy && pair |-> !drift[1]);

  // Every total is exact where it is read
  a_mean_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mean_used |-> !mean_carry);

  a_totals_settled :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      totals_used |-> !mean_carry && !power_carry && !spread_carry);

  c_drift_set :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) done && drift != '0);

  c_drift_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) done && drift == '0);

  c_drift_pair :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) done && pair && drift[0]);

endmodule
