// Wide adder of the calibration arithmetic, split into four limbs.
// Each operation adds up to three registered operands and keeps the carries
// between limbs in registers, so a run of operations can accumulate one term
// per cycle. A resolve pipeline then turns that redundant form into a plain
// two's complement result, five cycles after the operation.
module rsl_cal_wide #(
    parameter int unsigned WIDTH = 84
) (
    input logic clk,
    input logic rst_n,

    input logic             enable,
    input logic             operate,
    input logic             load,
    input logic [WIDTH-1:0] base,
    input logic [WIDTH-1:0] x,
    input logic             negate_x,
    input logic [WIDTH-1:0] y,
    input logic             negate_y,

    output logic [WIDTH-1:0] result
);

  // The users count on a latency of five, which four limbs give
  localparam int unsigned NUM_LIMBS = 4;
  localparam int unsigned LIMB_W = WIDTH / NUM_LIMBS;

  if (WIDTH % NUM_LIMBS != 0) begin : g_width_check
    $error("rsl_cal_wide: WIDTH must be a multiple of four");
  end
  localparam int unsigned CARRY_W = 3;
  localparam int unsigned SUM_W = LIMB_W + CARRY_W;

  typedef logic [LIMB_W-1:0] limb_t;
  typedef logic [CARRY_W-1:0] carry_t;

  // Operand registers
  logic operate_q, load_q;
  logic [1:0] negate_q;
  logic [WIDTH-1:0] base_q, x_q, y_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      operate_q <= 1'b0;
      load_q    <= 1'b0;
      negate_q  <= '0;
      base_q    <= '0;
      x_q       <= '0;
      y_q       <= '0;
    end else if (enable) begin
      operate_q <= operate;
      load_q    <= load;
      negate_q  <= {negate_y, negate_x};
      base_q    <= base;
      x_q       <= negate_x ? ~x : x;
      y_q       <= negate_y ? ~y : y;
    end
  end

  // Operand limbs
  limb_t [NUM_LIMBS-1:0] base_limb, x_limb, y_limb;

  // Carry-save state
  limb_t [NUM_LIMBS-1:0] limb_q, limb_next;
  carry_t [NUM_LIMBS-1:0] carry_q, carry_next;

  always_comb begin
    carry_next = '0;
    for (int i = 0; i < NUM_LIMBS; i++) begin
      logic [SUM_W-1:0] sum;
      carry_t carry_in;
      base_limb[i] = load_q ? base_q[i*LIMB_W+:LIMB_W] : limb_q[i];
      x_limb[i] = x_q[i*LIMB_W+:LIMB_W];
      y_limb[i] = y_q[i*LIMB_W+:LIMB_W];
      if (i == 0) begin
        carry_in = carry_t'(negate_q[0]) + carry_t'(negate_q[1]);
      end else begin
        carry_in = load_q ? '0 : carry_q[i];
      end
      sum = SUM_W'(base_limb[i]) + SUM_W'(x_limb[i]) + SUM_W'(y_limb[i]) + SUM_W'(carry_in);
      limb_next[i] = sum[LIMB_W-1:0];
      if (i + 1 < NUM_LIMBS) begin
        carry_next[i+1] = sum[SUM_W-1:LIMB_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limb_q  <= '0;
      carry_q <= '0;
    end else if (enable && operate_q) begin
      limb_q  <= limb_next;
      carry_q <= carry_next;
    end
  end

  // Resolve pipeline. Stage s adds the pending carry into limb s, so every
  // stage holds one limb adder and the result is exact after NUM_LIMBS-1 stages.
  limb_t  [NUM_LIMBS-1:0][NUM_LIMBS-1:0] stage_limb;
  // The carries of the last stage are all zero
  // verilator lint_off UNUSEDSIGNAL
  carry_t [NUM_LIMBS-1:0][NUM_LIMBS-1:0] stage_carry;
  // verilator lint_on UNUSEDSIGNAL

  assign stage_limb[0]  = limb_q;
  assign stage_carry[0] = carry_q;

  for (genvar s = 1; s < NUM_LIMBS; s++) begin : g_stage
    limb_t [NUM_LIMBS-1:0] limb_stage_q;
    carry_t [NUM_LIMBS-1:0] carry_stage_q;
    logic [SUM_W-1:0] sum;

    assign sum = SUM_W'(stage_limb[s-1][s]) + SUM_W'(stage_carry[s-1][s]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        limb_stage_q  <= '0;
        carry_stage_q <= '0;
      end else if (enable) begin
        for (int i = 0; i < NUM_LIMBS; i++) begin
          if (i == s) begin
            limb_stage_q[i]  <= sum[LIMB_W-1:0];
            carry_stage_q[i] <= '0;
          end else if (i == s + 1) begin
            limb_stage_q[i]  <= stage_limb[s-1][i];
            carry_stage_q[i] <= stage_carry[s-1][i] + carry_t'(sum[SUM_W-1:LIMB_W]);
          end else begin
            limb_stage_q[i]  <= stage_limb[s-1][i];
            carry_stage_q[i] <= stage_carry[s-1][i];
          end
        end
      end
    end

    assign stage_limb[s]  = limb_stage_q;
    assign stage_carry[s] = carry_stage_q;
  end

  assign result = stage_limb[NUM_LIMBS-1];

endmodule
