// Offset and gain correction of one lane, four register stages
module rsl_corr_lane
  import rsl_pkg::*;
(
    input  logic                clk,
    input  logic [         3:0] stage_enable,
    input  logic [SAMPLE_W-1:0] sample,
    input  logic                ovr,
    input  logic                bypass,
    input  logic                swap,
    input  logic [OFFSET_W-1:0] active_offset,
    input  logic [  GAIN_W-1:0] active_gain,
    input  logic [OFFSET_W-1:0] pending_offset,
    input  logic [  GAIN_W-1:0] pending_gain,
    output logic [   OUT_W-1:0] result,
    output logic                result_ovr
);

  localparam int unsigned DIFF_W = SAMPLE_W + 3;
  localparam int unsigned HALF_W = GAIN_W / 2;
  localparam int unsigned PARTIAL_W = DIFF_W + HALF_W;
  localparam int unsigned WIDE_W = PARTIAL_W - 4;

  // A bypassed beat runs through with offset 0 and gain 1/16, so 4x rounds
  // back to x exactly and never saturates. This saves a 12-bit delay line
  // per lane for the ramp.
  localparam logic [GAIN_W-1:0] BYPASS_GAIN = GAIN_W'(GAIN_UNITY >> 4);

  // Rounding constant 2048 seen from bit 8 of the product
  localparam logic signed [PARTIAL_W-1:0] ROUND_HIGH = PARTIAL_W'(8);

  localparam logic signed [OUT_W-1:0] OUT_MAX = {1'b0, {(OUT_W - 1) {1'b1}}};
  localparam logic signed [OUT_W-1:0] OUT_MIN = {1'b1, {(OUT_W - 1) {1'b0}}};

  logic signed [   DIFF_W-1:0] scaled;
  logic signed [   DIFF_W-1:0] diff_active;
  logic signed [   DIFF_W-1:0] diff_pending;
  logic signed [   DIFF_W-1:0] diff_q;
  logic        [   GAIN_W-1:0] gain_q;
  logic        [          2:0] ovr_q;
  logic        [          2:0] bypass_q;
  logic signed [PARTIAL_W-1:0] partial_low_q;
  logic signed [PARTIAL_W-1:0] partial_high_q;
  // Bits 3:0 of the sum only carry into the result
  // verilator lint_off UNUSEDSIGNAL
  logic signed [PARTIAL_W-1:0] sum_high;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [   WIDE_W-1:0] wide_q;
  logic                        saturate;

  // Stage 1: subtract offset
  // Both coefficient sets are subtracted and the swap only picks the result,
  // which keeps the marker-lane decode off the adder path.
  assign scaled = $signed({sample[SAMPLE_W-1], sample, 2'b00});
  assign diff_active = scaled - DIFF_W'($signed(active_offset));
  assign diff_pending = scaled - DIFF_W'($signed(pending_offset));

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
    end
  end

  // Stage 2: two 15x8 partial products
  always_ff @(posedge clk) begin
    if (stage_enable[1]) begin
      partial_low_q <= diff_q * $signed({1'b0, gain_q[HALF_W-1:0]});
      partial_high_q <= diff_q * $signed({1'b0, gain_q[GAIN_W-1:HALF_W]});
      ovr_q[1] <= ovr_q[0];
      bypass_q[1] <= bypass_q[0];
    end
  end

  // Stage 3: sum and round
  // The low eight bits of the product and of the rounding constant cannot
  // carry, so only bits 30:8 are added.
  assign sum_high = partial_high_q + (partial_low_q >>> HALF_W) + ROUND_HIGH;

  always_ff @(posedge clk) begin
    if (stage_enable[2]) begin
      wide_q <= sum_high[PARTIAL_W-1:4];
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
