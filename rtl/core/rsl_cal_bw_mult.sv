// Six-stage signed multiplier of the bandwidth rule engine. The slices
// multiply the operands' low bits as unsigned numbers, and each operand's sign
// adds a row of the other operand's low bits, which keeps the sign bits out of
// the slice adders. Each slice is formed from two half products of a, and the
// last sum is split into a low half with a registered carry and a high half,
// so the product appears six cycles after the operands.
module rsl_cal_bw_mult #(
    parameter int unsigned A_W = 20,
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
  localparam int unsigned UPPER_SHIFT = 2 * SLICE_W;
  localparam int unsigned UPPER_W = PRODUCT_W - UPPER_SHIFT;
  localparam int unsigned SLICE_PRODUCT_W = A_W - 1 + SLICE_W;
  localparam int unsigned TOP_PRODUCT_W = A_W - 1 + TOP_W - 1;

  // Low half of a in a split slice product, and the bits of the product from
  // the low half of a split last sum
  localparam int unsigned HALF_W = A_W / 2;
  localparam int unsigned LOW_W = (PRODUCT_W + UPPER_SHIFT + 1) / 2;
  localparam int unsigned HIGH_W = PRODUCT_W - LOW_W;

  if (TOP_W < 2 || B_W < A_W || A_W - 1 < UPPER_SHIFT) begin : g_width_check
    $error("rsl_cal_bw_mult: operand widths out of range");
  end

  // A sign bit in a slice product drives a long sign extension, with a buffer
  // tree of several levels in front of the adders. So the slices multiply the
  // low bits of a and b as unsigned numbers, and each sign, of weight
  // -2^(W-1), adds a row of the other operand's low bits:
  //   a b = a_low b_low - (a_sign ? b_low : 0) 2^(A_W-1) - (b_sign ? a_low : 0) 2^(B_W-1)
  //         + (a_sign && b_sign) 2^(A_W+B_W-2)
  // The rows are summed beside the slice products and go into the upper pair.
  logic [A_W-2:0] a_low_q;
  logic [B_W-2:0] b_low_q;
  logic [B_W-2:0] a_sign_row_q;
  logic [A_W-2:0] b_sign_row_q;
  logic both_signs_q, both_signs_sum_q;
  logic [2:0][SLICE_PRODUCT_W-1:0] slice_q;
  logic [TOP_PRODUCT_W-1:0] top_q;
  logic [B_W-1:0] sign_rows_q;
  logic [PRODUCT_W-1:0] lower_q;
  logic [UPPER_W-1:0] upper_q;

  // Operands and sign rows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      a_low_q      <= '0;
      b_low_q      <= '0;
      a_sign_row_q <= '0;
      b_sign_row_q <= '0;
      both_signs_q <= 1'b0;
    end else if (enable) begin
      a_low_q      <= a[A_W-2:0];
      b_low_q      <= b[B_W-2:0];
      a_sign_row_q <= a[A_W-1] ? b[B_W-2:0] : '0;
      b_sign_row_q <= b[B_W-1] ? a[A_W-2:0] : '0;
      both_signs_q <= a[A_W-1] && b[B_W-1];
    end
  end

  // Slice products from half products, and the sign rows at the weight of a's
  localparam int unsigned LOW_HALF_W = HALF_W + SLICE_W;
  localparam int unsigned HIGH_HALF_W = A_W - 1 - HALF_W + SLICE_W;

  logic [3:0][LOW_HALF_W-1:0] low_half_q;
  logic [3:0][HIGH_HALF_W-1:0] high_half_q;
  logic [B_W-2:0] a_sign_row_half_q;
  logic [A_W-2:0] b_sign_row_half_q;
  logic both_signs_half_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_half_q        <= '0;
      high_half_q       <= '0;
      a_sign_row_half_q <= '0;
      b_sign_row_half_q <= '0;
      both_signs_half_q <= 1'b0;
      slice_q           <= '0;
      top_q             <= '0;
      sign_rows_q       <= '0;
      both_signs_sum_q  <= 1'b0;
    end else if (enable) begin
      for (int i = 0; i < 3; i++) begin
        low_half_q[i]  <= LOW_HALF_W'(a_low_q[HALF_W-1:0]) * LOW_HALF_W'(b_low_q[i*SLICE_W+:SLICE_W]);
        high_half_q[i] <= HIGH_HALF_W'(a_low_q[A_W-2:HALF_W]) * HIGH_HALF_W'(b_low_q[i*SLICE_W+:SLICE_W]);
      end
      low_half_q[3] <= LOW_HALF_W'(a_low_q[HALF_W-1:0]) * LOW_HALF_W'(b_low_q[B_W-2:3*SLICE_W]);
      high_half_q[3]    <= HIGH_HALF_W'(a_low_q[A_W-2:HALF_W]) * HIGH_HALF_W'(b_low_q[B_W-2:3*SLICE_W]);
      a_sign_row_half_q <= a_sign_row_q;
      b_sign_row_half_q <= b_sign_row_q;
      both_signs_half_q <= both_signs_q;

      for (int i = 0; i < 3; i++) begin
        slice_q[i] <= SLICE_PRODUCT_W'(low_half_q[i]) + (SLICE_PRODUCT_W'(high_half_q[i]) << HALF_W);
      end
      top_q <= TOP_PRODUCT_W'(low_half_q[3]) + (TOP_PRODUCT_W'(high_half_q[3]) << HALF_W);
      sign_rows_q <= B_W'(a_sign_row_half_q) + (B_W'(b_sign_row_half_q) << (B_W - A_W));
      both_signs_sum_q <= both_signs_half_q;
    end
  end

  // Pairs, the upper one with the signs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_q <= '0;
      upper_q <= '0;
    end else if (enable) begin
      lower_q <= (PRODUCT_W'(slice_q[1]) << SLICE_W) + PRODUCT_W'(slice_q[0]);
      upper_q <= UPPER_W'(slice_q[2]) + (UPPER_W'({both_signs_sum_q, top_q}) << SLICE_W) -
          (UPPER_W'(sign_rows_q) << (A_W - 1 - UPPER_SHIFT));
    end
  end

  // Sum of the pairs, low half first
  logic [LOW_W:0] low_q;
  logic [HIGH_W-1:0] lower_high_q, upper_high_q;
  logic [PRODUCT_W-1:0] shifted_upper;

  assign shifted_upper = {upper_q, UPPER_SHIFT'(0)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      low_q        <= '0;
      lower_high_q <= '0;
      upper_high_q <= '0;
      product      <= '0;
    end else if (enable) begin
      low_q        <= {1'b0, lower_q[LOW_W-1:0]} + {1'b0, shifted_upper[LOW_W-1:0]};
      lower_high_q <= lower_q[PRODUCT_W-1:LOW_W];
      upper_high_q <= shifted_upper[PRODUCT_W-1:LOW_W];
      product      <= {lower_high_q + upper_high_q + HIGH_W'(low_q[LOW_W]), low_q[LOW_W-1:0]};
    end
  end

endmodule
