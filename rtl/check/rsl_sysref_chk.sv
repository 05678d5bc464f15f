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

  // Checks start after a reset at a real clock edge. Edges at time zero are
  // skipped, because random initial values can give single flops a false edge
  // there. A checker is never synthesized, so it may start from a declared
  // value.
  /* verilator lint_off PROCASSINIT */
  logic reset_seen = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n && $time > 0) reset_seen <= 1'b1;
  end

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
