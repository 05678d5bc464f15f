// Accumulator split in two halves with a registered carry between them
module rsl_stats_acc #(
    parameter int unsigned WIDTH = 52,
    parameter int unsigned ADDEND_W = 34
) (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       clear,
    input  logic                       flush,
    input  logic                       enable,
    input  logic signed [ADDEND_W-1:0] addend,
    output logic        [   WIDTH-1:0] total,
    output logic                       carry_pending
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;

  logic [ WIDTH-1:0] addend_wide;
  logic [   LOW_W:0] low_sum;
  logic [HIGH_W-1:0] high_addend;
  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic              carry_q;

  assign addend_wide = WIDTH'(addend);
  assign low_sum = {1'b0, low_q} + {1'b0, addend_wide[LOW_W-1:0]};
  assign high_addend = enable ? addend_wide[WIDTH-1:LOW_W] : '0;

  // The carry out of the low half is added to the high half one cycle later,
  // so the total is exact once carry_pending is low.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= 1'b0;
    end else if (clear || flush) begin
      carry_q <= 1'b0;
    end else if (enable || carry_q) begin
      carry_q <= enable & low_sum[LOW_W];
    end
  end

  always_ff @(posedge clk) begin
    if (clear) begin
      low_q  <= '0;
      high_q <= '0;
    end else begin
      if (enable) begin
        low_q <= low_sum[LOW_W-1:0];
      end
      if (enable || carry_q) begin
        high_q <= high_q + high_addend + HIGH_W'(carry_q);
      end
    end
  end

  assign total = {high_q, low_q};
  assign carry_pending = carry_q;

endmodule
