// Assertions of the SYSREF capture edge reports
module rsl_sysref_chk #(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                edge_valid,
    input logic signed [$clog2(NUM_LANES)+1:0] edge_offset,
    input logic        [$clog2(NUM_LANES)-1:0] nominal_lane,
    input logic        [$clog2(NUM_LANES)-1:0] resolved_lane,
    input logic signed [                  1:0] delta,
    input logic                                margin,
    input logic                                period_ok,
    input logic                                period_error,
    input logic                                gap
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);

  // Checks start at a reset at a real clock edge, without the usual extra edge
  logic reset_seen;

  rsl_chk_start #(
      .DELAY(0)
  ) u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(reset_seen)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !reset_seen); a_error_with_edge :
  assert property (period_error |-> edge_valid && !period_ok);

  a_ok_with_edge :
  assert property (period_ok |-> edge_valid);

  a_gap_with_late_edge :
  assert property (gap && edge_valid |-> period_error);

  a_delta_flagged :
  assert property (edge_valid && delta != 2'sd0 |-> margin);

  a_delta_range :
  assert property (edge_valid |-> delta != -2'sd2);

  a_offset :
  assert property (edge_valid |-> edge_offset == $signed(
      {2'b00, nominal_lane}
  ) + $signed(
      {{LANE_W{delta[1]}}, delta}
  ) && resolved_lane == LANE_W'(edge_offset));

endmodule
