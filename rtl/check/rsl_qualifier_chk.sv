// Cover points of the signal qualifier
module rsl_qualifier_chk #(
    parameter int unsigned WIDE_W = 76
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     even_result,
    input logic                     odd_result,
    input logic signed [WIDE_W-1:0] result,
    input logic        [      16:0] margin,
    input logic signed [WIDE_W-1:0] power,
    input logic signed [WIDE_W-1:0] rest,
    input logic signed [WIDE_W-1:0] even_term,
    input logic signed [WIDE_W-1:0] odd_term
);

  localparam int unsigned PRODUCT_W = WIDE_W + 19;

  // Covers start at a reset at a real clock edge
  logic reset_seen;

  rsl_chk_start #(
      .DELAY(0)
  ) u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(reset_seen)
  );

  // A tone just outside an exclusion band
  // The window passes the tone test (result below zero) but would have been
  // frozen with twice the margin 1 - c, so its ratio lies within one margin of
  // the threshold. Both sides are recomputed here at full width.
  logic signed [PRODUCT_W-1:0] twice_margin_term;
  logic signed [PRODUCT_W-1:0] term;
  logic                        near_pass;

  assign twice_margin_term = $signed(
      PRODUCT_W'(margin)
  ) * PRODUCT_W'(even_result ? power : rest) <<< 1;
  assign term = PRODUCT_W'(even_result ? even_term : odd_term) <<< 17;
  assign near_pass = (even_result || odd_result) && result < 0 && twice_margin_term >= term;

  c_tone_pass_near_even :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) near_pass && even_result);

  c_tone_pass_near_odd :
  cover property (@(posedge clk) disable iff (!rst_n || !reset_seen) near_pass && odd_result);

endmodule
