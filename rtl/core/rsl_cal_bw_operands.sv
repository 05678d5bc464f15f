// Shared-unit traffic of the bandwidth rule's back half. We pick the sources of
// each issued job and form its multiplier operands over the next three cycles,
// an odd turn going in as its held part times 1/sqrt(2). Each returning product
// gets its wide operation, or its rounding and the addend it meets, and the
// back half registers what comes out.
module rsl_cal_bw_operands
  import rsl_bw_pkg::*;
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_GATE_LAGS = num_gate_lags(NUM_LANES),
    localparam int unsigned MODE_W        = mode_width(NUM_LANES),
    localparam int unsigned JOB_W         = job_width(NUM_LANES),
    localparam int unsigned PREP_W        = prep_width(NUM_LANES)
) (
    input logic clk,

    // Sequencing
    input phase_e              phase,
    input logic   [PREP_W-1:0] prep_step,
    input logic   [ LAG_W-1:0] lag,

    // Set values
    input logic        [NUM_GATE_LAGS-1:0][NUM_MODES-1:0][GATE_W-1:0] gate_parts,
    input held_t                                                      c0,
    input held_t                                                      c_one,
    input held_t                                                      c_lag,
    input logic signed [     MULT_A_W-1:0]                            a_one,
    input logic signed [     MULT_A_W-1:0]                            a_lag,
    input logic signed [     MULT_A_W-1:0]                            one_minus_rho,
    input rho_t                                                       rho_one,
    input rho_t                                                       rho_lag,
    input logic signed [       BEND_W-1:0]                            negative_bend_one,
    input logic signed [       BEND_W-1:0]                            negative_bend_lag,

    // Lag terms
    input work_t one_sum,
    input work_t one_difference,
    input work_t own_sum,
    input work_t own_difference,
    input held_t tap_one,
    input held_t tap_lag,

    // Per mode values, complex as [re, im]
    input work_t dft_x         [NUM_MODES][2],
    input work_t dft_one       [NUM_MODES][2],
    input work_t dft_tap       [NUM_MODES][2],
    input work_t odd_x         [NUM_MODES][2],
    input work_t odd_one       [NUM_MODES][2],
    input work_t odd_tap       [NUM_MODES][2],
    input held_t lag_term_1    [NUM_MODES][2],
    input held_t lag_term_m    [NUM_MODES][2],
    input held_t one_tap_turn  [NUM_MODES][2],
    input work_t own_tap,
    input work_t chain_gain    [NUM_MODES][2],
    input work_t chain_x       [NUM_MODES][2],
    input work_t chain_tap     [NUM_MODES][2],
    input held_t own_tap_turn  [NUM_MODES][2],
    input work_t left_gain     [NUM_MODES][2],
    input work_t left_x        [NUM_MODES][2],
    input held_t width         [NUM_MODES][2],
    input work_t measured      [NUM_MODES][2],
    input work_t tap_difference[NUM_MODES][2],
    input held_t combined      [NUM_MODES][2],

    // Wide results
    input logic        [  GATE_W:0] other_parts[NUM_MODES],
    input logic        [GATE_W-1:0] total      [NUM_MODES],
    input held_t                    residual   [NUM_MODES][2],
    input logic        [GAIN_W-1:0] gain_sum   [NUM_MODES],
    input logic signed [ SUM_W-1:0] numerator  [NUM_MODES][2],

    // Issued job and its operands
    input  phase_e                     issue_phase,
    input  logic        [   JOB_W-1:0] issue_job,
    output logic signed [MULT_A_W-1:0] operand_a,
    output held_t                      operand_b,

    // Returning product
    input logic                        return_valid,
    input phase_e                      return_phase,
    input logic        [   MODE_W-1:0] return_mode,
    input logic        [   SLOT_W-1:0] return_slot,
    input logic signed [PRODUCT_W-1:0] product,
    input logic signed [PRODUCT_W-1:0] first,
    input logic signed [PRODUCT_W-1:0] previous,

    // Wide operation
    output logic               wide_operate,
    output logic  [WIDE_W-1:0] wide_base,
    output logic  [WIDE_W-1:0] wide_x,
    output logic  [WIDE_W-1:0] wide_y,
    output logic               wide_negate_x,
    output logic               wide_negate_y,
    output wide_e              wide_kind,
    output logic  [MODE_W-1:0] wide_mode,

    // Rounded product and its addend
    output total_t rounded,
    output total_t addend,
    output logic   subtract
);

  // The low bits of the tap term's base, 2^10 - 1 below the bend's place
  localparam logic [RHO_FRAC-1:0] TAP_ROUND = RHO_FRAC'((1 << (TAP_SHIFT - 1)) - 1);

  // hold(y) or hold(-y) times 1/sqrt(2), with the sign of -y taken by the A port
  function automatic logic signed [MULT_A_W-1:0] odd_a(total_t y, logic negative);
    if (negative && fits_held(y) && y[HELD_W-1:0] != HELD_MIN) return -HALF_ROOT;
    return HALF_ROOT;
  endfunction

  function automatic held_t odd_b(total_t y, logic negative);
    if (!negative) return hold_held(y);
    if (!fits_held(y)) return y[TOTAL_W-1] ? HELD_MAX : HELD_MIN;
    if (y[HELD_W-1:0] == HELD_MIN) return HELD_MAX;
    return y[HELD_W-1:0];
  endfunction

  logic [MODE_W-1:0] job_mode;
  logic [SLOT_W-1:0] job_slot;
  logic job_part;
  logic signed [MULT_A_W-1:0] direct_a, direct_a_q, direct_a_sum_q;
  held_t direct_b, direct_b_q, direct_b_sum_q;
  work_t odd_re, odd_im;
  work_t odd_re_q, odd_addend_q, odd_value_q;
  logic [2:0] odd_eighth;
  logic odd_turn, odd_turn_q, odd_turn_sum_q, odd_minus_q, odd_negative_q, odd_negative_sum_q;
  logic  odd_carry_q;
  work_t odd_value;

  assign job_mode = issue_job[JOB_W-1:SLOT_W];
  assign job_slot = issue_job[SLOT_W-1:0];
  assign job_part = job_slot[0];

  // Sources of the issued job, then its operands a cycle later
  always_comb begin
    int v;
    logic [2:0] eighth;
    work_t re, im;
    v = int'(job_mode) + 1;
    eighth = '0;
    re = '0;
    im = '0;
    odd_turn = 1'b0;
    direct_a = HALF_ROOT;
    direct_b = '0;
    case (issue_phase)
      B_LAG: begin
        case (job_slot)
          4'd0: begin
            direct_a = MULT_A_W'(rho_one);
            direct_b = c0;
          end
          4'd1: begin
            direct_a = MULT_A_W'(rho_lag);
            direct_b = c0;
          end
          4'd2: begin
            direct_a = one_minus_rho;
            direct_b = HELD_W'(rho_one);
          end
          4'd3: begin
            direct_a = one_minus_rho;
            direct_b = HELD_W'(rho_lag);
          end
          default: begin
            direct_a = MULT_A_W'(rho_one);
            direct_b = HELD_W'(rho_one);
          end
        endcase
      end
      B_TURN_FIRST: begin
        odd_turn = job_slot != 4'd12;
        case (job_slot[3:1])
          3'd0: begin
            eighth = angle(NUM_LANES, v, 1);
            re = one_difference;
          end
          3'd1: begin
            eighth = angle(NUM_LANES, v, int'(lag));
            re = own_difference;
          end
          3'd2: begin
            eighth = angle(NUM_LANES, v, 1);
            re = work_t'(tap_one);
          end
          3'd3: begin
            eighth = angle(NUM_LANES, v, -1);
            re = odd_x[job_mode][0];
            im = odd_x[job_mode][1];
          end
          3'd4: begin
            eighth = angle(NUM_LANES, v, -1);
            re = odd_one[job_mode][0];
            im = odd_one[job_mode][1];
          end
          3'd5: begin
            eighth = angle(NUM_LANES, v, -1);
            re = odd_tap[job_mode][0];
            im = odd_tap[job_mode][1];
          end
          default: begin
            direct_a = a_one;
            direct_b = tap_lag;
          end
        endcase
      end
      B_TURN_SECOND: begin
        odd_turn = job_slot < 4'd8;
        eighth   = angle(NUM_LANES, v, 1);
        case (job_slot[3:1])
          3'd0: begin
            re = work_t'(lag_term_1[job_mode][0]);
            im = work_t'(lag_term_1[job_mode][1]);
          end
          3'd1: begin
            re = dft_one[job_mode][0];
            im = dft_one[job_mode][1];
          end
          3'd2: begin
            re = work_t'(one_tap_turn[job_mode][0]);
            im = work_t'(one_tap_turn[job_mode][1]);
          end
          3'd3: begin
            eighth = angle(NUM_LANES, v, int'(lag));
            re = own_tap;
          end
          3'd4: begin
            direct_a = a_one;
            direct_b = lag_term_m[job_mode][job_part];
          end
          default: begin
            direct_a = a_one;
            direct_b = HELD_W'(dft_x[job_mode][job_part]);
          end
        endcase
      end
      B_SCALE: begin
        direct_a = a_lag;
        case (job_slot[2:1])
          2'd0: direct_b = HELD_W'(chain_gain[job_mode][job_part]);
          2'd1: direct_b = HELD_W'(chain_x[job_mode][job_part]);
          default: direct_b = HELD_W'(chain_tap[job_mode][job_part]);
        endcase
      end
      B_GATE: begin
        if (job_slot[1]) begin
          direct_a = INVERSE_KAPPA;
          direct_b = width[job_mode][job_part];
        end else begin
          direct_a = width[job_mode][job_part][HELD_W-1:GATE_SHIFT];
          direct_b = HELD_W'(direct_a);
        end
      end
      B_TERMS: begin
        // s0 c0, s1 c1, s1 c0, s0 c1
        direct_a = hold_port(total_t'(dft_tap[job_mode][job_slot[0]^job_slot[1]]));
        direct_b = combined[job_mode][job_slot[0]];
      end
      default: begin
        // g0 r0, g1 r1, g0 r1, g1 r0
        direct_a = width[job_mode][job_slot[0]][HELD_W-1:GATE_SHIFT];
        direct_b = residual[job_mode][job_slot[0]^job_slot[1]];
      end
    endcase
    odd_re = re;
    odd_im = im;
    odd_eighth = eighth;
  end

  // re - im goes in as re + ~im + 1, with the sign decoded and im inverted a
  // cycle ahead, so that the carry chain starts at flops. The sum is formed in
  // two limbs, and taken in, held and signed for the ports a cycle later. Every
  // source fits WORK_W bits, so the narrower sum is exact.
  assign odd_value = resolve(odd_value_q, odd_carry_q);

  always_ff @(posedge clk) begin
    direct_a_q <= direct_a;
    direct_b_q <= direct_b;
    odd_re_q <= odd_re;
    odd_addend_q <= odd_minus(odd_eighth, job_part) ? ~odd_im : odd_im;
    odd_minus_q <= odd_minus(odd_eighth, job_part);
    odd_negative_q <= odd_negative(odd_eighth, job_part);
    odd_turn_q <= odd_turn;

    direct_a_sum_q <= direct_a_q;
    direct_b_sum_q <= direct_b_q;
    {odd_carry_q, odd_value_q} <= limb_add(odd_re_q, odd_addend_q, odd_minus_q, 1'b0);
    odd_negative_sum_q <= odd_negative_q;
    odd_turn_sum_q <= odd_turn_q;

    operand_a <= odd_turn_sum_q ? odd_a(total_t'(odd_value), odd_negative_sum_q) : direct_a_sum_q;
    operand_b <= odd_turn_sum_q ? odd_b(total_t'(odd_value), odd_negative_sum_q) : direct_b_sum_q;
  end

  // Wide operations: the other lags' gate parts while loading, then on returning products

  // The other lags' parts of a mode, the second being zero on the large build
  function automatic logic [GATE_W-1:0] other_part(
      logic [NUM_GATE_LAGS-1:0][NUM_MODES-1:0][GATE_W-1:0] parts, logic [LAG_W-1:0] lag_value,
      logic [MODE_W-1:0] mode, int unsigned which);
    int unsigned found;
    found = 0;
    for (int l = 0; l < NUM_GATE_LAGS; l++) begin
      if (l + 2 != int'(lag_value)) begin
        if (found == which) return parts[l][mode];
        found++;
      end
    end
    return '0;
  endfunction

  // measured - round(t, 19) = floor((measured 2^19 + 2^18 - 1 - t) / 2^19), so the
  // residual comes out of the adder with the terms taken negative
  function automatic logic [WIDE_W-1:0] residual_base(work_t measured_value);
    logic signed [WORK_W+RESIDUAL_SHIFT-1:0] base;
    base = {measured_value, RESIDUAL_SHIFT'((1 << (RESIDUAL_SHIFT - 1)) - 1)};
    return WIDE_W'(base);
  endfunction

  function automatic logic [WIDE_W-1:0] tap_base(logic signed [BEND_W-1:0] negative_bend);
    logic signed [BEND_W+RHO_FRAC-1:0] base;
    base = {negative_bend, TAP_ROUND};
    return WIDE_W'(base);
  endfunction

  always_comb begin
    wide_operate = 1'b0;
    wide_base = '0;
    wide_x = WIDE_W'(first);
    wide_y = WIDE_W'(product);
    wide_negate_x = 1'b0;
    wide_negate_y = 1'b0;
    wide_kind = WIDE_OTHERS;
    wide_mode = return_mode;
    if (phase == B_PREP) begin
      wide_operate = prep_step < PREP_W'(NUM_MODES);
      wide_mode = MODE_W'(prep_step);
      wide_base = WIDE_W'(other_part(gate_parts, lag, MODE_W'(prep_step), 0));
      wide_x = WIDE_W'(other_part(gate_parts, lag, MODE_W'(prep_step), 1));
      wide_y = '0;
    end else if (return_valid) begin
      case (return_phase)
        B_LAG: begin
          wide_operate = return_slot == 4'd2 || return_slot == 4'd3;
          wide_base = tap_base(return_slot[0] ? negative_bend_lag : negative_bend_one);
          wide_x = WIDE_W'(product) << 1;
          wide_y = '0;
          wide_kind = return_slot[0] ? WIDE_TAP_LAG : WIDE_TAP_ONE;
        end
        B_GATE: begin
          if (return_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(other_parts[return_mode]);
            wide_kind = WIDE_GATE;
          end else if (return_slot == 4'd2) begin
            wide_operate = 1'b1;
            wide_y = WIDE_W'(previous);
            wide_kind = WIDE_TOTAL;
          end
        end
        B_TERMS: begin
          wide_base = residual_base(measured[return_mode][return_slot[1]]);
          wide_negate_x = 1'b1;
          if (return_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_kind = WIDE_RESIDUAL_RE;
          end else if (return_slot == 4'd3) begin
            wide_operate = 1'b1;
            wide_x = WIDE_W'(previous);
            wide_negate_y = 1'b1;
            wide_kind = WIDE_RESIDUAL_IM;
          end
        end
        B_PARTS: begin
          if (return_slot == 4'd0) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(gain_sum[return_mode]);
            wide_x = WIDE_W'(total[return_mode]);
            wide_y = '0;
            wide_kind = WIDE_GAIN;
          end else if (return_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(numerator[return_mode][0]);
            wide_kind = WIDE_SUM_RE;
          end else if (return_slot == 4'd3) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(numerator[return_mode][1]);
            wide_x = WIDE_W'(previous);
            wide_negate_y = 1'b1;
            wide_kind = WIDE_SUM_IM;
          end
        end
        default: ;
      endcase
    end
  end

  // Returning products are rounded and paired with what they are added to
  function automatic total_t round_product(logic signed [PRODUCT_W-1:0] value, int unsigned shift);
    return (total_t'(value >>> (shift - 1)) + total_t'(1)) >>> 1;
  endfunction

  always_comb begin
    logic part;
    part = return_slot[0];
    rounded = round_product(product, TURN_SHIFT);
    addend = '0;
    subtract = 1'b0;
    case (return_phase)
      B_LAG: begin
        rounded  = round_product(product, return_slot == 4'd4 ? SPREAD_SQUARE_SHIFT : RHO_FRAC);
        addend   = return_slot[0] ? total_t'(c_lag) : total_t'(c_one);
        subtract = 1'b1;
      end
      B_TURN_FIRST: begin
        case (return_slot[3:1])
          3'd0: addend = part ? '0 : total_t'(one_sum);
          3'd1: addend = part ? '0 : total_t'(own_sum);
          3'd2: addend = part ? '0 : total_t'(tap_one);
          3'd3: addend = total_t'(dft_x[return_mode][part]);
          3'd4: addend = total_t'(dft_one[return_mode][part]);
          3'd5: addend = total_t'(dft_tap[return_mode][part]);
          default: rounded = round_product(product, WEIGHT_SHIFT);
        endcase
      end
      B_TURN_SECOND: begin
        case (return_slot[3:1])
          3'd0: addend = total_t'(chain_gain[return_mode][part]);
          3'd1: addend = total_t'(chain_x[return_mode][part]);
          3'd2: addend = total_t'(chain_tap[return_mode][part]);
          3'd3: addend = part ? '0 : total_t'(own_tap);
          default: rounded = round_product(product, WEIGHT_SHIFT);
        endcase
      end
      B_SCALE: begin
        rounded  = round_product(product, WEIGHT_SHIFT);
        subtract = 1'b1;
        case (return_slot[2:1])
          2'd0: addend = total_t'(left_gain[return_mode][part]);
          2'd1: addend = total_t'(left_x[return_mode][part]);
          default: addend = total_t'(own_tap_turn[return_mode][part]);
        endcase
      end
      B_GATE: begin
        rounded = round_product(product, KAPPA_SHIFT);
        addend  = total_t'(tap_difference[return_mode][part]);
      end
      default: ;
    endcase
  end

endmodule
