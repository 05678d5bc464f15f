// Start-up gate of the bound checkers
module rsl_chk_start #(
    parameter int unsigned DELAY           = 1,
    parameter bit          COUNT_TIME_ZERO = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    output logic active
);

  // A reset at an edge at time zero is ignored, because random initial values
  // can give single flops a false edge there. The formal property modules set
  // COUNT_TIME_ZERO and take that edge as well. A checker is never
  // synthesized, so it may start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic [DELAY:0] seen_q = '0;
  /* verilator lint_on PROCASSINIT */

  // Sticky reset flop, then DELAY more edges
  always_ff @(posedge clk) begin
    if (!rst_n && (COUNT_TIME_ZERO || $time > 0)) seen_q[0] <= 1'b1;
    for (int unsigned k = 1; k <= DELAY; k++) seen_q[k] <= seen_q[k-1];
  end

  assign active = seen_q[DELAY];

endmodule
