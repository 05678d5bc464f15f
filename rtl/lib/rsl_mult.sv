// Signed multiplier in two register stages, split on the low bits of the multiplier
module rsl_mult #(
    parameter int unsigned A_W   = 17,
    parameter int unsigned B_W   = 17,
    parameter int unsigned LOW_W = 9
) (
    input  logic                      clk,
    input  logic        [        1:0] stage_enable,
    input  logic signed [    A_W-1:0] multiplicand,
    input  logic signed [    B_W-1:0] multiplier,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int unsigned PRODUCT_W = A_W + B_W;
  localparam int unsigned HIGH_W = B_W - LOW_W;
  localparam int unsigned PARTIAL_LOW_W = A_W + LOW_W + 1;
  localparam int unsigned PARTIAL_HIGH_W = A_W + HIGH_W;

  logic signed [ PARTIAL_LOW_W-1:0] partial_low_q;
  logic signed [PARTIAL_HIGH_W-1:0] partial_high_q;

  // Stage 1: partial products
  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      partial_low_q  <= multiplicand * $signed({1'b0, multiplier[LOW_W-1:0]});
      partial_high_q <= multiplicand * $signed(multiplier[B_W-1:LOW_W]);
    end
  end

  // Stage 2: sum
  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      product <= (PRODUCT_W'(partial_high_q) <<< LOW_W) + PRODUCT_W'(partial_low_q);
    end
  end

endmodule
