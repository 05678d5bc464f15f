// Window statistics of one sub-ADC: weighting, three 17x17 multipliers and the accumulators.
// Squares and adjacent windows weight the sample with the taper in the first multiplier and
// multiply the rounded result by the sample or its follower in the second. An adjacent
// window also multiplies the weighted sample by the sample in the third, so its SQ and ADJ
// come from the same samples. A bandwidth window runs as an adjacent window, except that the
// partner sample m places later replaces the follower a few stages down the second operand's
// delay line. A qualifier window squares the difference and the sum of two
// consecutive samples in the first two multipliers. A squares window also sums the weighted
// sample with alternating sign in the adjacent accumulator, which is idle then, and the
// running value of its sum at the end of each taper step in the ramp accumulator. Every
// stage register is enabled by the valid bit travelling with it.
module rsl_stats_lane #(
    parameter int unsigned SAMPLE_W = 16,
    parameter int unsigned WEIGHT_W = 16,
    parameter int unsigned SQ_W = 52,
    parameter int unsigned ADJ_W = 53,
    parameter int unsigned SUM_W = 38,
    parameter int unsigned RAMP_W = 44,
    parameter int unsigned OVR_W = 21,
    // Cycles after the take at which the engine presents the partner sample, 1 or 2
    parameter int unsigned PARTNER_DELAY = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                qual_mode,
    input  logic                adjacent_mode,
    input  logic                partner_mode,
    input  logic                take,
    input  logic                flush,
    input  logic [SAMPLE_W-1:0] sample,
    input  logic [SAMPLE_W-1:0] follower,
    input  logic [SAMPLE_W-1:0] successor,
    input  logic [SAMPLE_W-1:0] partner,
    input  logic                overrange,
    input  logic [WEIGHT_W-1:0] weight,
    input  logic                step_end,
    input  logic                clear,
    output logic [    SQ_W-1:0] acc_sq,
    output logic [   ADJ_W-1:0] acc_adj,
    output logic [   SUM_W-1:0] acc_sum,
    output logic [  RAMP_W-1:0] acc_ramp,
    output logic [   OVR_W-1:0] acc_ovr,
    output logic                acc_update,
    output logic                square_update,
    output logic                square_active,
    output logic                active
);

  localparam int unsigned OPERAND_W = SAMPLE_W + 1;
  localparam int unsigned PRODUCT_W = 2 * OPERAND_W;
  localparam int unsigned DEPTH = 6;

  // Pipeline stages, valid_q[s] marks data in stage s+1
  localparam int unsigned STAGE_OPERAND = 0;
  localparam int unsigned STAGE_FIRST_PRODUCT = 2;
  localparam int unsigned STAGE_WEIGHTED = 3;
  localparam int unsigned STAGE_SECOND_PRODUCT = 5;
  localparam int unsigned STAGE_RAMP = STAGE_WEIGHTED + 1;

  logic        [    DEPTH-1:0] valid_q;
  logic signed [OPERAND_W-1:0] sample_wide;
  logic signed [OPERAND_W-1:0] successor_wide;
  logic signed [OPERAND_W-1:0] follower_wide;
  logic signed [OPERAND_W-1:0] first_q;
  logic signed [OPERAND_W-1:0] second_q;
  logic signed [OPERAND_W-1:0] second_delay_q     [3];
  logic signed [OPERAND_W-1:0] second_source      [3];
  logic                        overrange_q;
  logic signed [OPERAND_W-1:0] first_multiplicand_q;
  logic signed [PRODUCT_W-1:0] first_product;
  logic signed [PRODUCT_W-1:0] second_product;
  logic        [    DEPTH-1:0] square_valid;
  logic signed [OPERAND_W-1:0] square_delay_q     [3];
  logic signed [OPERAND_W-1:0] square_weighted_q;
  logic signed [PRODUCT_W-1:0] square_product;
  logic signed [OPERAND_W-1:0] weighted;
  logic signed [OPERAND_W-1:0] weighted_q;
  logic signed [OPERAND_W-1:0] weighted_negated;
  logic signed [OPERAND_W-1:0] alternated_q;
  logic                        odd_q;
  logic signed [PRODUCT_W-1:0] adj_addend;
  logic                        qual_mode_q;
  logic                        adjacent_mode_q;
  logic                        partner_mode_q;
  logic                        squares_mode;
  logic                        sq_enable;
  logic                        adj_enable;
  logic                        sum_enable;
  logic                        ovr_enable;
  logic signed [PRODUCT_W-1:0] sq_addend;
  logic                        sq_carry;
  logic                        adj_carry;
  logic                        sum_carry;
  logic                        ramp_enable;
  logic        [ STAGE_RAMP:0] step_end_q;
  logic                        ramp_carry;

  // Window kind. Each copy loads while its own lane is idle, which keeps the copies
  // apart in synthesis. The engine changes the kind only between windows, and every
  // lane is idle for at least four cycles before its first take.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qual_mode_q <= 1'b0;
      adjacent_mode_q <= 1'b0;
      partner_mode_q <= 1'b0;
    end else if (!active) begin
      qual_mode_q <= qual_mode;
      adjacent_mode_q <= adjacent_mode;
      partner_mode_q <= partner_mode;
    end
  end

  assign squares_mode = !qual_mode_q && !adjacent_mode_q;

  // Valid pipeline, with the taper step end of each sample beside it
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_q <= '0;
      step_end_q <= '0;
    end else begin
      valid_q <= {valid_q[DEPTH-2:0], take};
      step_end_q <= {step_end_q[STAGE_RAMP-1:0], take & step_end};
    end
  end

  // Operands
  assign sample_wide = OPERAND_W'($signed(sample));
  assign successor_wide = OPERAND_W'($signed(successor));
  assign follower_wide = OPERAND_W'($signed(follower));

  always_ff @(posedge clk) begin
    if (take) begin
      overrange_q <= overrange;
      if (qual_mode_q) begin
        first_q  <= successor_wide - sample_wide;
        second_q <= successor_wide + sample_wide;
        first_multiplicand_q <= successor_wide - sample_wide;
      end else begin
        first_q  <= sample_wide;
        second_q <= adjacent_mode_q ? follower_wide : sample_wide;
        first_multiplicand_q <= $signed({1'b0, weight});
      end
    end
  end

  // First multiplier, weight times sample or the difference squared. Both operands
  // come straight from registers, because the partial products fill the cycle.

  rsl_mult #(
      .A_W(OPERAND_W),
      .B_W(OPERAND_W)
  ) u_first_mult (
      .clk         (clk),
      .stage_enable(valid_q[STAGE_OPERAND+:2]),
      .multiplicand(first_multiplicand_q),
      .multiplier  (first_q),
      .product     (first_product)
  );

  // Second operand delay line, with the partner sample swapped in
  always_comb begin
    second_source[0] = second_q;
    second_source[1] = second_delay_q[0];
    second_source[2] = second_delay_q[1];
    if (partner_mode_q) begin
      second_source[PARTNER_DELAY-1] = OPERAND_W'($signed(partner));
    end
  end

  always_ff @(posedge clk) begin
    if (valid_q[0]) begin
      second_delay_q[0] <= second_source[0];
    end
    if (valid_q[1]) begin
      second_delay_q[1] <= second_source[1];
    end
    if (valid_q[2]) begin
      second_delay_q[2] <= second_source[2];
    end
  end

  // Rounded weighted sample, (a * y + 2^15) >>> 16. The product is below 2^31 in
  // magnitude, so bit 15 decides the rounding and the result fits in 16 bits.
  assign weighted = OPERAND_W'($signed(
      first_product[31:16]
  )) + OPERAND_W'({1'b0, first_product[15]});

  // -(p + r) written as ~p + ~r, so the negated sample costs no more than the sample
  assign weighted_negated = OPERAND_W'($signed(
      ~first_product[31:16]
  )) + OPERAND_W'({1'b0, ~first_product[15]});

  always_ff @(posedge clk) begin
    if (valid_q[STAGE_FIRST_PRODUCT]) begin
      weighted_q <= qual_mode_q ? second_delay_q[1] : weighted;
    end
    if (valid_q[STAGE_FIRST_PRODUCT] && squares_mode) begin
      alternated_q <= odd_q ? weighted_negated : weighted;
    end
  end

  // Sample parity within the window
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      odd_q <= 1'b0;
    end else if (valid_q[STAGE_FIRST_PRODUCT]) begin
      odd_q <= !odd_q;
    end
  end

  // Second multiplier, weighted sample times sample or follower, or the sum squared
  rsl_mult #(
      .A_W(OPERAND_W),
      .B_W(OPERAND_W)
  ) u_second_mult (
      .clk         (clk),
      .stage_enable(valid_q[STAGE_WEIGHTED+:2]),
      .multiplicand(weighted_q),
      .multiplier  (second_delay_q[2]),
      .product     (second_product)
  );

  // Third multiplier, weighted sample times sample, adjacent windows only. It has its
  // own copies of both operands, which keeps the fanout of the second multiplier's
  // operands as it was, and every register on its path is enabled only in an
  // adjacent window.
  assign square_valid = valid_q & {DEPTH{adjacent_mode_q}};

  always_ff @(posedge clk) begin
    if (square_valid[0]) begin
      square_delay_q[0] <= first_q;
    end
    if (square_valid[1]) begin
      square_delay_q[1] <= square_delay_q[0];
    end
    if (square_valid[STAGE_FIRST_PRODUCT]) begin
      square_delay_q[2] <= square_delay_q[1];
      square_weighted_q <= weighted;
    end
  end

  rsl_mult #(
      .A_W(OPERAND_W),
      .B_W(OPERAND_W)
  ) u_third_mult (
      .clk         (clk),
      .stage_enable(square_valid[STAGE_WEIGHTED+:2]),
      .multiplicand(square_weighted_q),
      .multiplier  (square_delay_q[2]),
      .product     (square_product)
  );

  // Accumulators. SQ and DSQ share one, ADJ, SSQ and ALT the other, SUM and PS the
  // third. The SQ addend is one AND-OR level of selects that hold still in a window.
  assign sq_enable = qual_mode_q ? valid_q[STAGE_FIRST_PRODUCT] : valid_q[STAGE_SECOND_PRODUCT];
  assign sq_addend = ({PRODUCT_W{qual_mode_q}} & first_product) |
      ({PRODUCT_W{squares_mode}} & second_product) | ({PRODUCT_W{adjacent_mode_q}} & square_product);
  assign adj_enable = squares_mode ? valid_q[STAGE_WEIGHTED] : valid_q[STAGE_SECOND_PRODUCT];
  assign adj_addend = squares_mode ? PRODUCT_W'(alternated_q) : second_product;
  assign sum_enable = valid_q[STAGE_WEIGHTED];
  assign ramp_enable = squares_mode & step_end_q[STAGE_RAMP];
  assign ovr_enable = valid_q[STAGE_OPERAND] & overrange_q;

  rsl_stats_acc #(
      .WIDTH   (SQ_W),
      .ADDEND_W(PRODUCT_W)
  ) u_acc_sq (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .flush        (flush),
      .enable       (sq_enable),
      .addend       (sq_addend),
      .total        (acc_sq),
      .carry_pending(sq_carry)
  );

  rsl_stats_acc #(
      .WIDTH   (ADJ_W),
      .ADDEND_W(PRODUCT_W)
  ) u_acc_adj (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .flush        (flush),
      .enable       (adj_enable),
      .addend       (adj_addend),
      .total        (acc_adj),
      .carry_pending(adj_carry)
  );

  rsl_stats_acc #(
      .WIDTH   (SUM_W),
      .ADDEND_W(OPERAND_W)
  ) u_acc_sum (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .flush        (flush),
      .enable       (sum_enable),
      .addend       (weighted_q),
      .total        (acc_sum),
      .carry_pending(sum_carry)
  );

  // Ramp, one cycle behind the sum so that it adds the sum after the last sample of each
  // taper step
  rsl_stats_ramp #(
      .WIDTH(RAMP_W),
      .SUM_W(SUM_W)
  ) u_acc_ramp (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .flush        (flush),
      .enable       (ramp_enable),
      .sum_total    (acc_sum),
      .sum_carry    (sum_carry),
      .total        (acc_ramp),
      .carry_pending(ramp_carry)
  );

  always_ff @(posedge clk) begin
    if (clear) begin
      acc_ovr <= '0;
    end else if (ovr_enable) begin
      acc_ovr <= acc_ovr + 1'b1;
    end
  end

  assign acc_update = sq_enable | adj_enable | sum_enable | ramp_enable | ovr_enable | sq_carry |
      adj_carry | sum_carry | ramp_carry;
  assign active = take | (|valid_q) | acc_update;

  // Seen by the bound checker
  assign square_update = !qual_mode_q & valid_q[STAGE_SECOND_PRODUCT];
  assign square_active = |square_valid[STAGE_SECOND_PRODUCT-1:0];

endmodule
