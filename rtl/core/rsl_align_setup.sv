// Checks the taken alignment registers and derives the distances the FSM
// loads from edges. P is divided by F with a restoring remainder that takes
// three bits of P per cycle against the multiples F to 7F, and m*P is formed
// by shift and add over the first four steps, so the check takes
// CHECK_STEPS + 1 cycles without a divider.
module rsl_align_setup #(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned ANCHOR_SPAN = 56
) (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           run,
    input  logic                  [                   3:0] edges_n,
    input  rsl_pkg::sysref_mode_e                          mode,
    input  logic                  [                   3:0] ref_periods,
    input  logic                  [  rsl_pkg::FRAME_W-1:0] frame_len_m1,
    input  logic                  [ rsl_pkg::MFRAME_W-1:0] mframe_len_m1,
    input  logic                  [rsl_pkg::RELEASE_W-1:0] release_point,
    input  logic                  [    rsl_pkg::OCC_W-1:0] occ_min,
    input  logic                  [    rsl_pkg::OCC_W-1:0] occ_max,
    input  logic                  [            NUM_CH-1:0] ch_enable,
    input  logic                  [    rsl_pkg::FRAME_W:0] frame_len,
    input  logic                  [   rsl_pkg::MFRAME_W:0] period,
    output logic                                           done,
    output logic                                           legal,
    output logic                  [  rsl_pkg::START_W-1:0] product,
    output logic                  [   rsl_pkg::MFRAME_W:0] half_base,
    output logic                  [  rsl_pkg::START_W-1:0] release_base,
    output logic                  [   rsl_pkg::MFRAME_W:0] multiframe_cycles_m1
);
  import rsl_pkg::*;

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned PERIOD_W = MFRAME_W + 1;
  localparam int unsigned FRAME_LEN_W = FRAME_W + 1;
  localparam int unsigned DIGIT_W = 3;
  localparam int unsigned MULTIPLES = (1 << DIGIT_W) - 1;
  localparam int unsigned DIGITS = (PERIOD_W + DIGIT_W - 1) / DIGIT_W;
  localparam int unsigned DIVIDEND_W = DIGITS * DIGIT_W;
  localparam int unsigned CHECK_STEPS = DIGITS + 1;
  localparam int unsigned REM_W = FRAME_LEN_W;
  localparam int unsigned SHIFTED_W = REM_W + DIGIT_W;

  logic [3:0] step_q;
  logic [REM_W-1:0] remainder_q;
  logic [SHIFTED_W-1:0] remainder_shifted;
  logic [REM_W-1:0] remainder_next;
  logic [DIVIDEND_W-1:0] dividend_q;
  logic [START_W-1:0] product_q, release_base_q;
  logic [PERIOD_W-1:0] half_base_q, multiframe_cycles_m1_q;

  // Multiples of F, registered from the taken F
  logic [MULTIPLES:1][SHIFTED_W-1:0] multiple_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multiple_q <= '0;
    end else begin
      for (int k = 1; k <= MULTIPLES; k++) begin
        multiple_q[k] <= SHIFTED_W'(frame_len) * SHIFTED_W'(k);
      end
    end
  end

  // One digit of the remainder: subtract the largest multiple that fits
  assign remainder_shifted = {remainder_q, dividend_q[DIVIDEND_W-1-:DIGIT_W]};

  always_comb begin
    remainder_next = REM_W'(remainder_shifted);
    for (int k = 1; k <= MULTIPLES; k++) begin
      if (remainder_shifted >= multiple_q[k]) begin
        remainder_next = REM_W'(remainder_shifted - multiple_q[k]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_q <= '0;
      remainder_q <= '0;
      dividend_q <= '0;
      product_q <= '0;
    end else if (!run) begin
      step_q <= '0;
    end else begin
      if (step_q != 4'(CHECK_STEPS)) step_q <= step_q + 1'b1;

      // Remainder of P by F, and m*P
      if (step_q == '0) begin
        dividend_q  <= DIVIDEND_W'(period);
        remainder_q <= '0;
        product_q   <= '0;
      end else if (step_q < 4'(CHECK_STEPS)) begin
        dividend_q  <= {dividend_q[DIVIDEND_W-DIGIT_W-1:0], DIGIT_W'(0)};
        remainder_q <= remainder_next;
        if (step_q <= 4'd4) begin
          product_q <= {product_q[START_W-2:0], 1'b0}
              + (ref_periods[2'(3'd4-3'(step_q))] ? START_W'(period) : '0);
        end
      end
    end
  end

  // Distances from an edge, less the decision delay. They follow P and m*P
  // in every cycle, so SEARCH can use them while the check runs.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_base_q <= '0;
      release_base_q <= '0;
      multiframe_cycles_m1_q <= '0;
    end else begin
      half_base_q <= (period >> 1) - PERIOD_W'(ANCHOR_SPAN);
      release_base_q <= product_q + START_W'(release_point) - START_W'(ANCHOR_SPAN);
      multiframe_cycles_m1_q <= (period >> LANE_W) - 1'b1;
    end
  end

  assign done = run && step_q == 4'(CHECK_STEPS);
  assign product = product_q;
  assign half_base = half_base_q;
  assign release_base = release_base_q;
  assign multiframe_cycles_m1 = multiframe_cycles_m1_q;

  // Register rules
  always_comb begin
    legal = 1'b1;
    if (frame_len_m1 < FRAME_W'(2 * NUM_LANES - 1)) legal = 1'b0;
    if (mframe_len_m1 < MFRAME_W'(32 * NUM_LANES - 1)) legal = 1'b0;
    if (~&mframe_len_m1[LANE_W-1:0]) legal = 1'b0;
    if (remainder_q != '0) legal = 1'b0;
    if (edges_n == '0 || ref_periods == '0) legal = 1'b0;
    if (mode != SYSREF_PERIODIC && mode != SYSREF_GAPPED && mode != SYSREF_ONE_SHOT) begin
      legal = 1'b0;
    end
    if (release_point < RELEASE_W'(NUM_LANES)) legal = 1'b0;
    if (occ_min > occ_max) legal = 1'b0;
    if (ch_enable == '0) legal = 1'b0;
  end

endmodule
