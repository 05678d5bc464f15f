// Offset, gain and tap correction of one lane, four register stages behind the
// input stage. The tap term h * d joins the two gain partial products in the
// sum stage. Its registers load only while the lane has a nonzero tap, and a
// beat taken with the tap off gets a zero term, whatever those registers hold.
module rsl_corr_lane
  import rsl_pkg::*;
(
    input  logic                clk,
    input  logic [         3:0] stage_enable,
    input  logic [SAMPLE_W-1:0] sample,
    input  logic                ovr,
    input  logic                bypass,
    input  logic                swap,
    input  logic [SAMPLE_W-1:0] left,
    input  logic [SAMPLE_W-1:0] right,
    input  logic                neighbours_ok,
    input  logic                tap_enable,
    input  logic [OFFSET_W-1:0] active_offset,
    input  logic [  GAIN_W-1:0] active_gain,
    input  logic [ TAP_H_W-1:0] active_h,
    input  logic [OFFSET_W-1:0] pending_offset,
    input  logic [  GAIN_W-1:0] pending_gain,
    input  logic [ TAP_H_W-1:0] pending_h,
    output logic [   OUT_W-1:0] result,
    output logic                result_ovr
);

  localparam int unsigned DIFF_W = SAMPLE_W + 3;
  localparam int unsigned HALF_W = GAIN_W / 2;
  localparam int unsigned PARTIAL_W = DIFF_W + HALF_W;
  localparam int unsigned PRODUCT_W = TAP_H_W + TAP_D_W - 1;
  localparam int unsigned SUM_SHIFT = 14;
  localparam int unsigned SUM_W = PARTIAL_W + HALF_W + 2;
  localparam int unsigned WIDE_W = PARTIAL_W - 4;

  // A bypassed beat runs through with offset 0 and gain 1/16, so 4x comes
  // back as x exactly and only the tap term is added to it. This saves a
  // 12-bit delay line per lane for the ramp.
  localparam logic [GAIN_W-1:0] BYPASS_GAIN = GAIN_W'(GAIN_UNITY >> 4);

  localparam logic signed [SUM_W-1:0] ROUND = SUM_W'(2 ** (SUM_SHIFT - 1));

  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic signed [   DIFF_W-1:0] scaled;
  logic signed [   DIFF_W-1:0] diff_active;
  logic signed [   DIFF_W-1:0] diff_pending;
  logic signed [  TAP_D_W-1:0] second;
  logic signed [  TAP_D_W-1:0] second_ramp;
  logic signed [   DIFF_W-1:0] diff_q;
  logic        [   GAIN_W-1:0] gain_q;
  logic signed [  TAP_D_W-1:0] second_q;
  logic signed [  TAP_H_W-1:0] h_q;
  logic        [          2:0] ovr_q;
  logic        [          2:0] bypass_q;
  logic        [          1:0] tap_on_q;
  logic signed [PARTIAL_W-1:0] partial_low_q;
  logic signed [PARTIAL_W-1:0] partial_high_q;
  logic signed [PRODUCT_W-1:0] product_q;
  logic signed [    SUM_W-1:0] tap_term;
  // Only bits SUM_SHIFT and up of the sum are kept
  // verilator lint_off UNUSEDSIGNAL
  logic signed [    SUM_W-1:0] sum;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [   WIDE_W-1:0] wide_q;
  logic                        saturate;

  // Stage 1: offset, second difference, coefficient select
  // Both sets are subtracted and the swap only picks the result, which keeps
  // the marker-lane decode off the adder path.
  assign scaled = $signed({sample[SAMPLE_W-1], sample, 2'b00});
  assign diff_active = scaled - DIFF_W'($signed(active_offset));
  assign diff_pending = scaled - DIFF_W'($signed(pending_offset));

  assign second = TAP_D_W'($signed(
      left
  )) + TAP_D_W'($signed(
      right
  )) - TAP_D_W'($signed(
      {sample, 1'b0}
  ));
  assign second_ramp = TAP_D_W'($signed(second[SAMPLE_W-1:0]));

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      if (bypass) begin
        diff_q <= scaled;
        gain_q <= BYPASS_GAIN;
      end else if (swap) begin
        diff_q <= diff_pending;
        gain_q <= pending_gain;
      end else begin
        diff_q <= diff_active;
        gain_q <= active_gain;
      end
      ovr_q[0] <= ovr;
      bypass_q[0] <= bypass;
      tap_on_q[0] <= tap_enable;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[0] && tap_enable) begin
      if (!neighbours_ok) begin
        second_q <= '0;
      end else if (bypass) begin
        second_q <= second_ramp;
      end else begin
        second_q <= second;
      end
      h_q <= swap ? pending_h : active_h;
    end
  end

  // Stage 2: two 15x8 partial products and the tap product
  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      partial_low_q <= diff_q * $signed({1'b0, gain_q[HALF_W-1:0]});
      partial_high_q <= diff_q * $signed({1'b0, gain_q[GAIN_W-1:HALF_W]});
      ovr_q[1] <= ovr_q[0];
      bypass_q[1] <= bypass_q[0];
      tap_on_q[1] <= tap_on_q[0];
    end
  end

  // The tap product follows its beat, so a beat taken with the tap on keeps
  // its term when the last nonzero set is replaced behind it.
  always_ff @(posedge clk) begin
    if (stage_enable[1] && tap_on_q[0]) begin
      product_q <= h_q * second_q;
    end
  end

  // Stage 3: sum and round
  // A ramp beat adds h * d_r unshifted, so the low 12 bits of its product go
  // in at bit 14 of the sum and no rounding reaches them.
  always_comb begin
    if (!tap_on_q[1]) begin
      tap_term = '0;
    end else if (bypass_q[1]) begin
      tap_term = SUM_W'({product_q[SAMPLE_W-1:0], {SUM_SHIFT{1'b0}}});
    end else begin
      tap_term = SUM_W'(product_q);
    end
  end

  assign sum = (SUM_W'(partial_high_q) <<< (HALF_W + 2)) + (SUM_W'(partial_low_q) <<< 2) + tap_term + ROUND;

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      wide_q <= sum[SUM_SHIFT+:WIDE_W];
      ovr_q[2] <= ovr_q[1];
      bypass_q[2] <= bypass_q[1];
    end
  end

  // Stage 4: saturate
  assign saturate = (wide_q[WIDE_W-1:OUT_W-1] != '0) && (wide_q[WIDE_W-1:OUT_W-1] != '1);

  always_ff @(posedge clk) begin
    if (stage_enable[3]) begin
      if (bypass_q[2]) begin
        result <= {{(OUT_W - SAMPLE_W) {1'b0}}, wide_q[SAMPLE_W-1:0]};
      end else if (saturate) begin
        result <= wide_q[WIDE_W-1] ? OUT_MIN : OUT_MAX;
      end else begin
        result <= wide_q[OUT_W-1:0];
      end
      result_ovr <= ovr_q[2] | (saturate & ~bypass_q[2]);
    end
  end

endmodule
