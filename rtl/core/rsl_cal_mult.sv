// Pipelined signed multiplier of the calibration arithmetic. The operands are
// registered, the next stage forms the products with four slices of b, and two
// more stages add them in pairs, so the product appears four cycles after the
// operands.
module rsl_cal_mult #(
    parameter int unsigned A_W = 18,
    parameter int unsigned B_W = 27
) (
    input logic clk,
    input logic rst_n,

    input  logic                      enable,
    input  logic signed [    A_W-1:0] a,
    input  logic signed [    B_W-1:0] b,
    output logic signed [A_W+B_W-1:0] product
);

  localparam int unsigned SLICE_W = (B_W + 3) / 4;
  localparam int unsigned TOP_W = B_W - 3 * SLICE_W;
  localparam int unsigned PRODUCT_W = A_W + B_W;

  logic signed [A_W-1:0] a_q;
  logic signed [B_W-1:0] b_q;
  logic signed [2:0][A_W+SLICE_W:0] slice_q;
  logic signed [A_W+TOP_W-1:0] top_q;
  logic signed [PRODUCT_W-1:0] lower_q, upper_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_q     <= '0;
      b_q     <= '0;
      slice_q <= '0;
      top_q   <= '0;
      lower_q <= '0;
      upper_q <= '0;
      product <= '0;
    end else if (enable) begin
      a_q <= a;
      b_q <= b;

      // Slice products, the top slice signed
      for (int i = 0; i < 3; i++) begin
        slice_q[i] <= a_q * $signed({1'b0, b_q[i*SLICE_W+:SLICE_W]});
      end
      top_q   <= a_q * $signed(b_q[B_W-1:3*SLICE_W]);

      // Pairs, then the sum
      lower_q <= (PRODUCT_W'($signed(slice_q[1])) <<< SLICE_W) + PRODUCT_W'($signed(slice_q[0]));
      upper_q <= (PRODUCT_W'(top_q) <<< SLICE_W) + PRODUCT_W'($signed(slice_q[2]));
      product <= (upper_q <<< (2 * SLICE_W)) + lower_q;
    end
  end

endmodule
