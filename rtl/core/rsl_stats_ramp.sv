// Running-sum accumulator of one sub-ADC, split in two halves like rsl_stats_acc
module rsl_stats_ramp #(
    parameter int unsigned WIDTH = 54,
    parameter int unsigned SUM_W = 38
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             flush,
    input  logic             enable,
    input  logic [SUM_W-1:0] sum_total,
    input  logic             sum_carry,
    output logic [WIDTH-1:0] total,
    output logic             carry_pending
);

  localparam int unsigned LOW_W = WIDTH / 2;
  localparam int unsigned HIGH_W = WIDTH - LOW_W;
  localparam int unsigned SUM_CARRY_BIT = SUM_W / 2;

  logic [ WIDTH-1:0] addend_wide;
  logic [ LOW_W+1:0] low_sum;
  logic [ LOW_W+1:0] carry_in;
  logic [HIGH_W-1:0] high_addend;
  logic [ LOW_W-1:0] low_q;
  logic [HIGH_W-1:0] high_q;
  logic [       1:0] carry_q;

  // The sum accumulator owes its own pending carry to its upper half. We add it
  // here at its weight, so the addend is the exact running sum without a copy.
  // With three terms the low half can carry twice.
  assign addend_wide = WIDTH'($signed(sum_total));
  assign carry_in = (LOW_W + 2)'(sum_carry) << SUM_CARRY_BIT;
  assign low_sum = {2'b00, low_q} + {2'b00, addend_wide[LOW_W-1:0]} + carry_in;
  assign high_addend = enable ? addend_wide[WIDTH-1:LOW_W] : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      carry_q <= '0;
    end else if (clear || flush) begin
      carry_q <= '0;
    end else if (enable || carry_q != '0) begin
      carry_q <= enable ? low_sum[LOW_W+1:LOW_W] : '0;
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
      if (enable || carry_q != '0) begin
        high_q <= high_q + high_addend + HIGH_W'(carry_q);
      end
    end
  end

  assign total = {high_q, low_q};
  assign carry_pending = carry_q != '0;

endmodule
