// Back half of the bandwidth rule. After the front half has refreshed rho, the
// means and x_k(m) of one set, we form the lag terms, this lag's mode gains,
// the residual against the present taps and the sign products, and add them
// to the set's summed sums. A mode whose summed gain reaches the step bound
// gives the signs that step the taps. Products run one per cycle on the shared
// multiplier in phases over the modes, the wide sums run on the shared adder,
// and every local sum is a single adder of at most 36 bits.
module rsl_cal_bw_back
  import rsl_pkg::TAP_W;
  import rsl_bw_pkg::*;
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_ROWS      = num_rows(NUM_LANES),
    localparam int unsigned NUM_GATE_LAGS = num_gate_lags(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,

    // Window, and an abort that leaves the stored sums alone
    input logic             clear,
    input logic             start,
    input logic [LAG_W-1:0] lag,
    input logic [      7:0] spread_threshold,

    // The set's values from the front half and the sequencer, stable while busy
    input rho_t  [ NUM_LAGS-1:0]            rho,
    input mean_t [ NUM_ROWS-1:0]            means,
    input x_t    [NUM_LANES-1:0]            x_now,
    input x_t    [NUM_LANES-1:0]            x_one,
    input logic  [NUM_LANES-1:0][TAP_W-1:0] taps,

    // The set's stored sums, and their new values with state_write
    input  logic [NUM_GATE_LAGS-1:0][NUM_MODES-1:0][GATE_W-1:0] gate_parts,
    input  logic [    NUM_MODES-1:0][   GAIN_W-1:0]             summed_gain,
    input  logic [    NUM_MODES-1:0][          1:0][ SUM_W-1:0] summed_numerator,
    output logic                                                state_write,
    output logic [    NUM_MODES-1:0][   GATE_W-1:0]             gate_part_next,
    output logic [    NUM_MODES-1:0][   GAIN_W-1:0]             summed_gain_next,
    output logic [    NUM_MODES-1:0][          1:0][ SUM_W-1:0] summed_numerator_next,

    // Shared adder and multiplier
    rsl_cal_arith_if.user arith,

    // Result, held from done until the next start
    output logic                      busy,
    output logic                      done,
    output logic                      gated,
    output logic                      step_valid,
    output logic [NUM_LANES-1:0][1:0] step,
    output logic [NUM_MODES-1:0]      gate_open,
    output logic [NUM_MODES-1:0]      mode_step
);

  if (NUM_LANES != 4 && NUM_LANES != 8) begin : g_lanes_check
    $error("rsl_cal_bw_back: NUM_LANES must be 4 or 8");
  end

  // Formats
  localparam int unsigned TURN_SHIFT = 19;
  localparam int unsigned WEIGHT_SHIFT = 17;
  localparam int unsigned KAPPA_SHIFT = 12;
  localparam int unsigned SPREAD_SQUARE_SHIFT = 16;
  localparam int unsigned RESIDUAL_SHIFT = 19;
  localparam int unsigned TAP_SHIFT = 11;
  localparam int unsigned GATE_SHIFT = 7;
  localparam int unsigned SPREAD_SHIFT = 9;
  localparam int unsigned GATE_BITS = 12;
  localparam int unsigned STEP_BITS = 16;
  localparam int unsigned TAP_DFT_FRAC = 4;
  localparam int unsigned BEND_W = RHO_BITS + 3;
  localparam int unsigned PREP_STEPS = NUM_LANES / 2;
  localparam int unsigned PREP_W = $clog2(PREP_STEPS + 1);

  localparam logic signed [MULT_A_W-1:0] HALF_ROOT = 20'sd370728;
  localparam logic signed [MULT_A_W-1:0] INVERSE_KAPPA = 20'sd346368;
  localparam logic signed [MULT_A_W-1:0] RHO_UNITY = 20'sd131072;
  localparam held_t HELD_MAX = {1'b0, {(HELD_W - 1) {1'b1}}};
  localparam held_t HELD_MIN = {1'b1, {(HELD_W - 1) {1'b0}}};

  // The low bits of the tap term's base, 2^10 - 1 below the bend's place
  localparam logic [RHO_FRAC-1:0] TAP_ROUND = RHO_FRAC'((1 << (TAP_SHIFT - 1)) - 1);

  localparam int unsigned MODE_W = $clog2(NUM_MODES);
  localparam int unsigned JOB_W = MODE_W + SLOT_W;

  typedef enum logic [3:0] {
    W_OTHERS,
    W_TAP_ONE,
    W_TAP_LAG,
    W_GATE,
    W_TOTAL,
    W_RESIDUAL_RE,
    W_RESIDUAL_IM,
    W_GAIN,
    W_SUM_RE,
    W_SUM_IM
  } wide_e;

  // Control
  phase_e phase_q;
  logic [LAG_W-1:0] lag_q;
  logic [PREP_W-1:0] prep_step_q;
  total_t x_pick_q[2], one_pick_q[2], tap_pick_q[2];
  logic [1:0] chain_step_q;
  logic [NUM_MODES-1:0] chain_load_q, chain_add_q;
  logic [NUM_MODES-1:0][1:0] chain_im_q, chain_negative_q;
  logic chain_hold_q;
  logic [2:0] prep_eighth_q[NUM_MODES];
  logic issue_valid, return_valid, sum_valid, store_valid, phase_end;
  logic [JOB_W-1:0] issue_job, return_job, sum_job, store_job;
  phase_e issue_phase, return_phase, sum_phase, store_phase;
  logic [WIDE_LATENCY-1:0] wide_valid_q;
  wide_e wide_kind_q[WIDE_LATENCY];
  logic [WIDE_LATENCY-1:0][MODE_W-1:0] wide_mode_q;
  logic prep_last;

  assign busy = phase_q != B_IDLE;
  assign prep_last = prep_step_q == PREP_W'(PREP_STEPS);

  // Set values of this window
  held_t c0_q, c_one_q, c_lag_q, d_one_q, d_lag_q;
  logic signed [MULT_A_W-1:0] a_one_q, a_lag_q, one_minus_rho_q;
  rho_t rho_zero_q, rho_one_q, rho_two_q, rho_lag_q, rho_after_q, rho_before_q;
  logic signed [BEND_W-1:0] negative_bend_one_q, negative_bend_lag_q;
  total_t spread_limit_q;
  logic [GATE_W:0] other_parts_q[NUM_MODES];

  // Lag terms
  held_t gain_one_q, gain_lag_q, tap_one_q, tap_lag_q;
  logic spread_pass_q;
  total_t one_sum_q, one_difference_q, own_sum_q, own_difference_q;
  work_t own_tap_q;

  // Per mode values, complex as [re, im]
  work_t dft_x_q[NUM_MODES][2], dft_one_q[NUM_MODES][2], dft_tap_q[NUM_MODES][2];
  work_t odd_x_q[NUM_MODES][2], odd_one_q[NUM_MODES][2], odd_tap_q[NUM_MODES][2];
  held_t one_q[NUM_MODES][2], own_q[NUM_MODES][2], one_tap_turn_q[NUM_MODES][2];
  work_t chain_gain_q[NUM_MODES][2], chain_x_q[NUM_MODES][2], chain_tap_q[NUM_MODES][2];
  held_t own_tap_turn_q[NUM_MODES][2];
  work_t left_gain_q[NUM_MODES][2], left_x_q[NUM_MODES][2];
  held_t width_q[NUM_MODES][2];
  work_t measured_q[NUM_MODES][2], tap_difference_q[NUM_MODES][2];
  held_t combined_q[NUM_MODES][2], residual_q[NUM_MODES][2];
  logic [GATE_W-1:0] total_q[NUM_MODES];
  logic [NUM_MODES-1:0] passed_q;
  logic [GAIN_W-1:0] gain_sum_q[NUM_MODES];
  logic signed [SUM_W-1:0] numerator_q[NUM_MODES][2];
  logic [NUM_MODES-1:0] mode_due;
  logic [NUM_MODES-1:0][1:0][1:0] numerator_sign;
  logic [NUM_LANES-1:0][1:0] direction;

  rsl_cal_bw_jobs #(
      .NUM_LANES(NUM_LANES)
  ) u_jobs (
      .clk         (clk),
      .rst_n       (rst_n),
      .clear       (clear),
      .phase       (phase_q),
      .lag         (lag_q),
      .passed      (passed_q),
      .wide_busy   (wide_valid_q != '0),
      .issue_valid (issue_valid),
      .issue_job   (issue_job),
      .issue_phase (issue_phase),
      .return_valid(return_valid),
      .return_job  (return_job),
      .return_phase(return_phase),
      .sum_valid   (sum_valid),
      .sum_job     (sum_job),
      .sum_phase   (sum_phase),
      .store_valid (store_valid),
      .store_job   (store_job),
      .store_phase (store_phase),
      .phase_end   (phase_end)
  );

  // Means and correlations loaded at the start
  held_t c0, c_one, c_lag, d_one, d_lag;
  logic signed [MULT_A_W-1:0] a_one, a_lag;
  rho_t rho_zero, rho_one, rho_two, rho_lag, rho_after, rho_before;

  rsl_cal_bw_prep #(
      .NUM_LANES(NUM_LANES)
  ) u_prep (
      .clk       (clk),
      .pick      (phase_q == B_PREP && prep_step_q == '0),
      .lag       (lag_q),
      .rho       (rho),
      .means     (means),
      .c0        (c0),
      .c_one     (c_one),
      .c_lag     (c_lag),
      .d_one     (d_one),
      .d_lag     (d_lag),
      .a_one     (a_one),
      .a_lag     (a_lag),
      .rho_zero  (rho_zero),
      .rho_one   (rho_one),
      .rho_two   (rho_two),
      .rho_lag   (rho_lag),
      .rho_after (rho_after),
      .rho_before(rho_before)
  );

  // base plus re or im, with the pick and sign registered ahead
  function automatic total_t turn_pick(total_t base, total_t re, total_t im, logic take_im,
                                       logic negative);
    total_t picked;
    picked = take_im ? im : re;
    return negative ? base - picked : base + picked;
  endfunction

  // Operands of the issued job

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
  logic signed [MULT_A_W-1:0] direct_a, direct_a_q, operand_a_q;
  held_t direct_b, direct_b_q, operand_b_q;
  total_t odd_re, odd_im, odd_re_q, odd_im_q;
  logic [2:0] odd_eighth, odd_eighth_q;
  logic odd_turn, odd_turn_q, odd_part_q;

  assign job_mode = issue_job[JOB_W-1:SLOT_W];
  assign job_slot = issue_job[SLOT_W-1:0];
  assign job_part = job_slot[0];

  // Sources of the issued job, then its operands a cycle later
  always_comb begin
    int v;
    logic [2:0] eighth;
    total_t re, im;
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
            direct_a = MULT_A_W'(rho_one_q);
            direct_b = c0_q;
          end
          4'd1: begin
            direct_a = MULT_A_W'(rho_lag_q);
            direct_b = c0_q;
          end
          4'd2: begin
            direct_a = one_minus_rho_q;
            direct_b = HELD_W'(rho_one_q);
          end
          4'd3: begin
            direct_a = one_minus_rho_q;
            direct_b = HELD_W'(rho_lag_q);
          end
          default: begin
            direct_a = MULT_A_W'(rho_one_q);
            direct_b = HELD_W'(rho_one_q);
          end
        endcase
      end
      B_TURN_FIRST: begin
        odd_turn = job_slot != 4'd12;
        case (job_slot[3:1])
          3'd0: begin
            eighth = angle(NUM_LANES, v, 1);
            re = one_difference_q;
          end
          3'd1: begin
            eighth = angle(NUM_LANES, v, int'(lag_q));
            re = own_difference_q;
          end
          3'd2: begin
            eighth = angle(NUM_LANES, v, 1);
            re = total_t'(tap_one_q);
          end
          3'd3: begin
            eighth = angle(NUM_LANES, v, -1);
            re = total_t'(odd_x_q[job_mode][0]);
            im = total_t'(odd_x_q[job_mode][1]);
          end
          3'd4: begin
            eighth = angle(NUM_LANES, v, -1);
            re = total_t'(odd_one_q[job_mode][0]);
            im = total_t'(odd_one_q[job_mode][1]);
          end
          3'd5: begin
            eighth = angle(NUM_LANES, v, -1);
            re = total_t'(odd_tap_q[job_mode][0]);
            im = total_t'(odd_tap_q[job_mode][1]);
          end
          default: begin
            direct_a = a_one_q;
            direct_b = tap_lag_q;
          end
        endcase
      end
      B_TURN_SECOND: begin
        odd_turn = job_slot < 4'd8;
        eighth   = angle(NUM_LANES, v, 1);
        case (job_slot[3:1])
          3'd0: begin
            re = total_t'(one_q[job_mode][0]);
            im = total_t'(one_q[job_mode][1]);
          end
          3'd1: begin
            re = total_t'(dft_one_q[job_mode][0]);
            im = total_t'(dft_one_q[job_mode][1]);
          end
          3'd2: begin
            re = total_t'(one_tap_turn_q[job_mode][0]);
            im = total_t'(one_tap_turn_q[job_mode][1]);
          end
          3'd3: begin
            eighth = angle(NUM_LANES, v, int'(lag_q));
            re = total_t'(own_tap_q);
          end
          3'd4: begin
            direct_a = a_one_q;
            direct_b = own_q[job_mode][job_part];
          end
          default: begin
            direct_a = a_one_q;
            direct_b = HELD_W'(dft_x_q[job_mode][job_part]);
          end
        endcase
      end
      B_SCALE: begin
        direct_a = a_lag_q;
        case (job_slot[2:1])
          2'd0: direct_b = HELD_W'(chain_gain_q[job_mode][job_part]);
          2'd1: direct_b = HELD_W'(chain_x_q[job_mode][job_part]);
          default: direct_b = HELD_W'(chain_tap_q[job_mode][job_part]);
        endcase
      end
      B_GATE: begin
        if (job_slot[1]) begin
          direct_a = INVERSE_KAPPA;
          direct_b = width_q[job_mode][job_part];
        end else begin
          direct_a = width_q[job_mode][job_part][HELD_W-1:GATE_SHIFT];
          direct_b = HELD_W'(direct_a);
        end
      end
      B_TERMS: begin
        // s0 c0, s1 c1, s1 c0, s0 c1
        direct_a = hold_port(total_t'(dft_tap_q[job_mode][job_slot[0]^job_slot[1]]));
        direct_b = combined_q[job_mode][job_slot[0]];
      end
      default: begin
        // g0 r0, g1 r1, g0 r1, g1 r0
        direct_a = width_q[job_mode][job_slot[0]][HELD_W-1:GATE_SHIFT];
        direct_b = residual_q[job_mode][job_slot[0]^job_slot[1]];
      end
    endcase
    odd_re = re;
    odd_im = im;
    odd_eighth = eighth;
  end

  total_t odd_value;

  assign odd_value = odd_sum(odd_re_q, odd_im_q, odd_eighth_q, odd_part_q);

  always_ff @(posedge clk) begin
    direct_a_q <= direct_a;
    direct_b_q <= direct_b;
    odd_re_q <= odd_re;
    odd_im_q <= odd_im;
    odd_eighth_q <= odd_eighth;
    odd_turn_q <= odd_turn;
    odd_part_q <= job_part;
    operand_a_q <= odd_turn_q ? odd_a(
        odd_value, odd_negative(odd_eighth_q, odd_part_q)
    ) : direct_a_q;
    operand_b_q <= odd_turn_q ? odd_b(
        odd_value, odd_negative(odd_eighth_q, odd_part_q)
    ) : direct_b_q;
  end

  // Shared units
  logic wide_operate;
  logic [WIDE_W-1:0] wide_base, wide_x, wide_y;
  logic wide_negate_x, wide_negate_y;
  wide_e wide_kind;
  logic [MODE_W-1:0] wide_mode;
  logic signed [PRODUCT_W-1:0] product, first_q, previous_q;
  logic signed [WIDE_W-1:0] wide_result;

  assign arith.request = busy;
  assign arith.operate = wide_operate;
  assign arith.load = 1'b1;
  assign arith.base = wide_base;
  assign arith.x = wide_x;
  assign arith.negate_x = wide_negate_x;
  assign arith.y = wide_y;
  assign arith.negate_y = wide_negate_y;
  assign arith.mult_a = operand_a_q;
  assign arith.mult_b = operand_b_q;
  assign product = arith.product;
  assign wide_result = $signed(arith.result);

  // Wide operations: the other lags' gate parts while loading, then on returning products
  logic [MODE_W-1:0] return_mode;
  logic [SLOT_W-1:0] return_slot;

  assign return_mode = return_job[JOB_W-1:SLOT_W];
  assign return_slot = return_job[SLOT_W-1:0];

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
  function automatic logic [WIDE_W-1:0] residual_base(work_t measured);
    logic signed [WORK_W+RESIDUAL_SHIFT-1:0] base;
    base = {measured, RESIDUAL_SHIFT'((1 << (RESIDUAL_SHIFT - 1)) - 1)};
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
    wide_x = WIDE_W'(first_q);
    wide_y = WIDE_W'(product);
    wide_negate_x = 1'b0;
    wide_negate_y = 1'b0;
    wide_kind = W_OTHERS;
    wide_mode = return_mode;
    if (phase_q == B_PREP) begin
      wide_operate = prep_step_q < PREP_W'(NUM_MODES);
      wide_mode = MODE_W'(prep_step_q);
      wide_base = WIDE_W'(other_part(gate_parts, lag_q, MODE_W'(prep_step_q), 0));
      wide_x = WIDE_W'(other_part(gate_parts, lag_q, MODE_W'(prep_step_q), 1));
      wide_y = '0;
    end else if (return_valid) begin
      case (return_phase)
        B_LAG: begin
          wide_operate = return_slot == 4'd2 || return_slot == 4'd3;
          wide_base = tap_base(return_slot[0] ? negative_bend_lag_q : negative_bend_one_q);
          wide_x = WIDE_W'(product) << 1;
          wide_y = '0;
          wide_kind = return_slot[0] ? W_TAP_LAG : W_TAP_ONE;
        end
        B_GATE: begin
          if (return_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(other_parts_q[return_mode]);
            wide_kind = W_GATE;
          end else if (return_slot == 4'd2) begin
            wide_operate = 1'b1;
            wide_y = WIDE_W'(previous_q);
            wide_kind = W_TOTAL;
          end
        end
        B_TERMS: begin
          wide_base = residual_base(measured_q[return_mode][return_slot[1]]);
          wide_negate_x = 1'b1;
          if (return_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_kind = W_RESIDUAL_RE;
          end else if (return_slot == 4'd3) begin
            wide_operate = 1'b1;
            wide_x = WIDE_W'(previous_q);
            wide_negate_y = 1'b1;
            wide_kind = W_RESIDUAL_IM;
          end
        end
        B_PARTS: begin
          if (return_slot == 4'd0) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(gain_sum_q[return_mode]);
            wide_x = WIDE_W'(total_q[return_mode]);
            wide_y = '0;
            wide_kind = W_GAIN;
          end else if (return_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(numerator_q[return_mode][0]);
            wide_kind = W_SUM_RE;
          end else if (return_slot == 4'd3) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(numerator_q[return_mode][1]);
            wide_x = WIDE_W'(previous_q);
            wide_negate_y = 1'b1;
            wide_kind = W_SUM_IM;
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

  total_t rounded, addend, rounded_q, addend_q;
  logic subtract, subtract_q;

  always_comb begin
    logic part;
    part = return_slot[0];
    rounded = round_product(product, TURN_SHIFT);
    addend = '0;
    subtract = 1'b0;
    case (return_phase)
      B_LAG: begin
        rounded  = round_product(product, return_slot == 4'd4 ? SPREAD_SQUARE_SHIFT : RHO_FRAC);
        addend   = return_slot[0] ? total_t'(c_lag_q) : total_t'(c_one_q);
        subtract = 1'b1;
      end
      B_TURN_FIRST: begin
        case (return_slot[3:1])
          3'd0: addend = part ? '0 : one_sum_q;
          3'd1: addend = part ? '0 : own_sum_q;
          3'd2: addend = part ? '0 : total_t'(tap_one_q);
          3'd3: addend = total_t'(dft_x_q[return_mode][part]);
          3'd4: addend = total_t'(dft_one_q[return_mode][part]);
          3'd5: addend = total_t'(dft_tap_q[return_mode][part]);
          default: rounded = round_product(product, WEIGHT_SHIFT);
        endcase
      end
      B_TURN_SECOND: begin
        case (return_slot[3:1])
          3'd0: addend = total_t'(chain_gain_q[return_mode][part]);
          3'd1: addend = total_t'(chain_x_q[return_mode][part]);
          3'd2: addend = total_t'(chain_tap_q[return_mode][part]);
          3'd3: addend = part ? '0 : total_t'(own_tap_q);
          default: rounded = round_product(product, WEIGHT_SHIFT);
        endcase
      end
      B_SCALE: begin
        rounded  = round_product(product, WEIGHT_SHIFT);
        subtract = 1'b1;
        case (return_slot[2:1])
          2'd0: addend = total_t'(left_gain_q[return_mode][part]);
          2'd1: addend = total_t'(left_x_q[return_mode][part]);
          default: addend = total_t'(own_tap_turn_q[return_mode][part]);
        endcase
      end
      B_GATE: begin
        rounded = round_product(product, KAPPA_SHIFT);
        addend  = total_t'(tap_difference_q[return_mode][part]);
      end
      default: ;
    endcase
  end

  total_t store_sum_q;
  held_t  held;

  assign held = hold_held(store_sum_q);

  // Sequencing, loads and the exact turns at the end of each phase
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_q       <= B_IDLE;
      lag_q         <= '0;
      prep_step_q   <= '0;
      chain_step_q  <= '0;
      chain_load_q  <= '0;
      chain_add_q   <= '0;
      chain_hold_q  <= 1'b0;
      wide_valid_q  <= '0;
      wide_mode_q   <= '0;
      spread_pass_q <= 1'b0;
      passed_q      <= '0;
      done          <= 1'b0;
      gated         <= 1'b0;
      step_valid    <= 1'b0;
      step          <= '0;
      state_write   <= 1'b0;
      mode_step     <= '0;
      gate_open     <= '0;
      for (int i = 0; i < WIDE_LATENCY; i++) begin
        wide_kind_q[i] <= W_OTHERS;
      end
    end else begin
      done         <= 1'b0;
      state_write  <= 1'b0;
      chain_load_q <= '0;
      chain_add_q  <= '0;
      chain_hold_q <= 1'b0;

      // Pipelines
      rounded_q    <= rounded;
      addend_q     <= addend;
      subtract_q   <= subtract;
      store_sum_q  <= subtract_q ? addend_q - rounded_q : addend_q + rounded_q;
      if (sum_valid && sum_phase == B_LAG && sum_job == JOB_W'(4)) begin
        spread_pass_q <= rounded_q < spread_limit_q;
      end
      if (return_valid) begin
        previous_q <= product;
        if (return_slot == 4'd0 || return_slot == 4'd2 && return_phase != B_GATE) begin
          first_q <= product;
        end
      end
      wide_valid_q   <= {wide_valid_q[WIDE_LATENCY-2:0], wide_operate};
      wide_mode_q    <= {wide_mode_q[WIDE_LATENCY-2:0], wide_mode};
      wide_kind_q[0] <= wide_kind;
      for (int i = 1; i < WIDE_LATENCY; i++) begin
        wide_kind_q[i] <= wide_kind_q[i-1];
      end

      case (phase_q)
        B_IDLE: begin
          prep_step_q  <= '0;
          chain_step_q <= '0;
          if (start) begin
            phase_q    <= B_PREP;
            lag_q      <= lag;
            gated      <= 1'b0;
            step_valid <= 1'b0;
            step       <= '0;
            mode_step  <= '0;
            gate_open  <= '0;
          end
        end

        // Means and sums, then the DFT half-sums over two sub-ADCs a cycle, a cycle after their pick
        B_PREP: begin
          if (prep_step_q == '0) begin
            rho_zero_q   <= rho_zero;
            rho_one_q    <= rho_one;
            rho_two_q    <= rho_two;
            rho_lag_q    <= rho_lag;
            rho_after_q  <= rho_after;
            rho_before_q <= rho_before;
            passed_q     <= '0;
            for (int m = 0; m < NUM_MODES; m++) begin
              gain_sum_q[m] <= summed_gain[m];
              for (int p = 0; p < 2; p++) begin
                numerator_q[m][p] <= $signed(summed_numerator[m][p]);
              end
            end
          end
          if (prep_step_q == PREP_W'(1)) begin
            c0_q <= c0;
            c_one_q <= c_one;
            c_lag_q <= c_lag;
            d_one_q <= d_one;
            d_lag_q <= d_lag;
            a_one_q <= a_one;
            a_lag_q <= a_lag;
            negative_bend_one_q <= BEND_W'(int'(rho_two_q) + int'(rho_zero_q) - 2 * int'(rho_one_q));
            negative_bend_lag_q <= BEND_W'(int'(rho_after_q) + int'(rho_before_q) -
                                           2 * int'(rho_lag_q));
            one_minus_rho_q <= RHO_UNITY - MULT_A_W'(rho_one_q);
            spread_limit_q <= total_t'(rho_two_q) + (total_t'(1) <<< RHO_FRAC) -
                (total_t'(spread_threshold) <<< SPREAD_SHIFT);
          end
          for (int m = 0; m < NUM_MODES; m++) begin
            prep_eighth_q[m] <= angle(NUM_LANES, m + 1, -2 * int'(prep_step_q));
          end
          for (int h = 0; h < 2; h++) begin
            automatic int k = 2 * int'(prep_step_q) + h;
            if (k < NUM_LANES) begin
              x_pick_q[h]   <= total_t'($signed(x_now[k]));
              one_pick_q[h] <= total_t'($signed(x_one[k]));
              tap_pick_q[h] <= total_t'($signed(taps[k])) <<< TAP_DFT_FRAC;
            end
          end
          for (int m = 0; m < NUM_MODES; m++) begin
            for (int p = 0; p < 2; p++) begin
              if (prep_step_q == '0) begin
                dft_x_q[m][p]   <= '0;
                dft_one_q[m][p] <= '0;
                dft_tap_q[m][p] <= '0;
                odd_x_q[m][p]   <= '0;
                odd_one_q[m][p] <= '0;
                odd_tap_q[m][p] <= '0;
              end else begin
                dft_x_q[m][p] <= work_t'(turn_add(
                    total_t'(dft_x_q[m][p]), x_pick_q[0], '0, prep_eighth_q[m], p[0]
                ));
                dft_one_q[m][p] <= work_t'(turn_add(
                    total_t'(dft_one_q[m][p]), one_pick_q[0], '0, prep_eighth_q[m], p[0]
                ));
                dft_tap_q[m][p] <= work_t'(turn_add(
                    total_t'(dft_tap_q[m][p]), tap_pick_q[0], '0, prep_eighth_q[m], p[0]
                ));
                odd_x_q[m][p] <= work_t'(turn_add(
                    total_t'(odd_x_q[m][p]), x_pick_q[1], '0, prep_eighth_q[m], p[0]
                ));
                odd_one_q[m][p] <= work_t'(turn_add(
                    total_t'(odd_one_q[m][p]), one_pick_q[1], '0, prep_eighth_q[m], p[0]
                ));
                odd_tap_q[m][p] <= work_t'(turn_add(
                    total_t'(odd_tap_q[m][p]), tap_pick_q[1], '0, prep_eighth_q[m], p[0]
                ));
              end
            end
          end
          prep_step_q <= prep_step_q + PREP_W'(1);
          if (prep_last) begin
            phase_q <= B_LAG;
          end
        end

        // The half-sums are held once, in the first cycle of the lag terms
        B_LAG: begin
          if (prep_step_q != '0) begin
            prep_step_q <= '0;
            for (int m = 0; m < NUM_MODES; m++) begin
              for (int p = 0; p < 2; p++) begin
                dft_x_q[m][p]   <= work_t'(hold_held(total_t'(dft_x_q[m][p])));
                dft_one_q[m][p] <= work_t'(hold_held(total_t'(dft_one_q[m][p])));
                dft_tap_q[m][p] <= work_t'(hold_held(total_t'(dft_tap_q[m][p])));
                odd_x_q[m][p]   <= work_t'(hold_held(total_t'(odd_x_q[m][p])));
                odd_one_q[m][p] <= work_t'(hold_held(total_t'(odd_one_q[m][p])));
                odd_tap_q[m][p] <= work_t'(hold_held(total_t'(odd_tap_q[m][p])));
              end
            end
          end
          if (phase_end) begin
            one_sum_q        <= total_t'(gain_one_q) + total_t'(d_one_q);
            one_difference_q <= total_t'(gain_one_q) - total_t'(d_one_q);
            own_sum_q        <= total_t'(gain_lag_q) + total_t'(d_lag_q);
            own_difference_q <= total_t'(gain_lag_q) - total_t'(d_lag_q);
            if (spread_pass_q) begin
              phase_q <= B_TURN_FIRST;
            end else begin
              gated   <= 1'b1;
              done    <= 1'b1;
              phase_q <= B_IDLE;
            end
          end
        end

        // Turns with z, z^m and z^-1
        B_TURN_FIRST: begin
          if (phase_end) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              automatic logic [2:0] first = angle(NUM_LANES, m + 1, 1);
              automatic logic [2:0] own = angle(NUM_LANES, m + 1, int'(lag_q));
              automatic logic [2:0] back = angle(NUM_LANES, m + 1, -1);
              for (int p = 0; p < 2; p++) begin
                if (!odd(NUM_LANES, m + 1, 1)) begin
                  one_q[m][p] <= hold_held(
                      turn_add(p == 0 ? one_sum_q : '0, one_difference_q, '0, first, p[0])
                  );
                  one_tap_turn_q[m][p] <= hold_held(
                      turn_add(
                          p == 0 ? total_t'(tap_one_q) : '0, total_t'(tap_one_q), '0, first, p[0])
                  );
                end
                if (!odd(NUM_LANES, m + 1, int'(lag_q))) begin
                  own_q[m][p] <=
                      hold_held(turn_add(p == 0 ? own_sum_q : '0, own_difference_q, '0, own, p[0]));
                end
                if (!odd(NUM_LANES, m + 1, -1)) begin
                  dft_x_q[m][p] <= work_t'(hold_held(
                      turn_add(
                          total_t'(dft_x_q[m][p]),
                          total_t'(odd_x_q[m][0]),
                          total_t'(odd_x_q[m][1]),
                          back,
                          p[0])
                  ));
                  dft_one_q[m][p] <= work_t'(hold_held(
                      turn_add(
                          total_t'(dft_one_q[m][p]),
                          total_t'(odd_one_q[m][0]),
                          total_t'(odd_one_q[m][1]),
                          back,
                          p[0])
                  ));
                  dft_tap_q[m][p] <= work_t'(hold_held(
                      turn_add(
                          total_t'(dft_tap_q[m][p]),
                          total_t'(odd_tap_q[m][0]),
                          total_t'(odd_tap_q[m][1]),
                          back,
                          p[0])
                  ));
                end
              end
            end
            chain_load_q <= '1;
            phase_q      <= B_CHAIN;
          end
        end

        // Exact terms of the chains: the value, then i = 2 and i = 3, leaving i = 1 to the next phase.
        // The step counter would fan out to every chain bit, so its decode is registered a cycle
        // ahead as the load and add enables and the turn picks of each mode.
        B_CHAIN: begin
          for (int m = 0; m < NUM_MODES; m++) begin
            automatic logic [2:0] next_eighth = angle(NUM_LANES, m + 1, chain_step_q == '0 ? 2 : 3);
            chain_add_q[m] <= chain_step_q != 2'd2 && int'(lag_q) > int'(chain_step_q) + 2;
            for (int p = 0; p < 2; p++) begin
              chain_im_q[m][p]       <= pick_im(next_eighth, p[0]);
              chain_negative_q[m][p] <= pick_negative(next_eighth, p[0]);
              if (chain_load_q[m]) begin
                chain_gain_q[m][p] <= work_t'(one_q[m][p]);
                chain_x_q[m][p]    <= work_t'(dft_one_q[m][p]);
                chain_tap_q[m][p]  <= work_t'(one_tap_turn_q[m][p]);
              end else if (chain_add_q[m]) begin
                chain_gain_q[m][p] <= work_t'(turn_pick(
                    total_t'(chain_gain_q[m][p]),
                    total_t'(one_q[m][0]),
                    total_t'(one_q[m][1]),
                    chain_im_q[m][p],
                    chain_negative_q[m][p]
                ));
                chain_x_q[m][p] <= work_t'(turn_pick(
                    total_t'(chain_x_q[m][p]),
                    total_t'(dft_one_q[m][0]),
                    total_t'(dft_one_q[m][1]),
                    chain_im_q[m][p],
                    chain_negative_q[m][p]
                ));
                chain_tap_q[m][p] <= work_t'(turn_pick(
                    total_t'(chain_tap_q[m][p]),
                    total_t'(one_tap_turn_q[m][0]),
                    total_t'(one_tap_turn_q[m][1]),
                    chain_im_q[m][p],
                    chain_negative_q[m][p]
                ));
              end
            end
          end
          chain_step_q <= chain_step_q + 2'd1;
          if (chain_step_q == 2'd2) begin
            phase_q <= B_TURN_SECOND;
          end
        end

        // Chain terms at i = 1 and the turn of the own tap term
        B_TURN_SECOND: begin
          if (phase_end) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              automatic logic [2:0] first = angle(NUM_LANES, m + 1, 1);
              automatic logic [2:0] own = angle(NUM_LANES, m + 1, int'(lag_q));
              for (int p = 0; p < 2; p++) begin
                if (!odd(NUM_LANES, m + 1, 1)) begin
                  chain_gain_q[m][p] <= work_t'(turn_add(
                      total_t'(chain_gain_q[m][p]),
                      total_t'(one_q[m][0]),
                      total_t'(one_q[m][1]),
                      first,
                      p[0]
                  ));
                  chain_x_q[m][p] <= work_t'(turn_add(
                      total_t'(chain_x_q[m][p]),
                      total_t'(dft_one_q[m][0]),
                      total_t'(dft_one_q[m][1]),
                      first,
                      p[0]
                  ));
                  chain_tap_q[m][p] <= work_t'(turn_add(
                      total_t'(chain_tap_q[m][p]),
                      total_t'(one_tap_turn_q[m][0]),
                      total_t'(one_tap_turn_q[m][1]),
                      first,
                      p[0]
                  ));
                end
                if (!odd(NUM_LANES, m + 1, int'(lag_q))) begin
                  own_tap_turn_q[m][p] <= hold_held(
                      turn_add(
                          p == 0 ? total_t'(own_tap_q) : '0, total_t'(own_tap_q), '0, own, p[0])
                  );
                end
              end
            end
            chain_hold_q <= 1'b1;
            phase_q      <= B_SCALE;
          end
        end

        // The chain sums of the exact turn above are held here rather than with their adder, to
        // keep the hold's compare off that path. Its first jobs read them a cycle later. Holding a
        // sum that a product stored is a no-op.
        B_SCALE: begin
          if (chain_hold_q) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              for (int p = 0; p < 2; p++) begin
                chain_gain_q[m][p] <= work_t'(hold_held(total_t'(chain_gain_q[m][p])));
                chain_x_q[m][p]    <= work_t'(hold_held(total_t'(chain_x_q[m][p])));
                chain_tap_q[m][p]  <= work_t'(hold_held(total_t'(chain_tap_q[m][p])));
              end
            end
          end
          if (phase_end) phase_q <= B_GATE;
        end
        B_GATE:  if (phase_end) phase_q <= B_TERMS;
        B_TERMS: if (phase_end) phase_q <= B_PARTS;
        B_PARTS: if (phase_end) phase_q <= B_STEP;

        // Signs of every mode that reached the step bound
        default: begin
          for (int m = 0; m < NUM_MODES; m++) begin
            gate_part_next[m]           <= total_q[m];
            summed_gain_next[m]         <= mode_due[m] ? '0 : gain_sum_q[m];
            summed_numerator_next[m][0] <= mode_due[m] ? '0 : numerator_q[m][0];
            summed_numerator_next[m][1] <= mode_due[m] ? '0 : numerator_q[m][1];
          end
          gate_open   <= passed_q;
          mode_step   <= mode_due;
          step        <= direction;
          step_valid  <= |mode_due;
          state_write <= 1'b1;
          done        <= 1'b1;
          phase_q     <= B_IDLE;
        end
      endcase

      // Rounded products with their addends
      if (store_valid) begin
        automatic logic [MODE_W-1:0] m = store_job[JOB_W-1:SLOT_W];
        automatic logic [SLOT_W-1:0] slot = store_job[SLOT_W-1:0];
        automatic logic part = slot[0];
        case (store_phase)
          B_LAG: begin
            case (slot)
              4'd0: gain_one_q <= held;
              4'd1: gain_lag_q <= held;
              default: ;
            endcase
          end
          B_TURN_FIRST: begin
            case (slot[3:1])
              3'd0: one_q[m][part] <= held;
              3'd1: own_q[m][part] <= held;
              3'd2: one_tap_turn_q[m][part] <= held;
              3'd3: dft_x_q[m][part] <= work_t'(held);
              3'd4: dft_one_q[m][part] <= work_t'(held);
              3'd5: dft_tap_q[m][part] <= work_t'(held);
              default: own_tap_q <= work_t'(store_sum_q);
            endcase
          end
          B_TURN_SECOND: begin
            case (slot[3:1])
              3'd0: chain_gain_q[m][part] <= work_t'(held);
              3'd1: chain_x_q[m][part] <= work_t'(held);
              3'd2: chain_tap_q[m][part] <= work_t'(held);
              3'd3: own_tap_turn_q[m][part] <= held;
              3'd4: left_gain_q[m][part] <= work_t'(store_sum_q);
              default: left_x_q[m][part] <= work_t'(store_sum_q);
            endcase
          end
          B_SCALE: begin
            case (slot[2:1])
              2'd0: width_q[m][part] <= held;
              2'd1: measured_q[m][part] <= work_t'(store_sum_q);
              default: tap_difference_q[m][part] <= work_t'(store_sum_q);
            endcase
          end
          B_GATE: begin
            if (slot[1]) begin
              combined_q[m][part] <= held;
            end
          end
          default: ;
        endcase
      end

      // Wide results
      if (wide_valid_q[WIDE_LATENCY-1]) begin
        automatic logic [MODE_W-1:0] m = wide_mode_q[WIDE_LATENCY-1];
        automatic held_t residual = hold_held(total_t'(wide_result >>> RESIDUAL_SHIFT));
        automatic held_t tap_term = hold_held(total_t'(wide_result >>> TAP_SHIFT));
        case (wide_kind_q[WIDE_LATENCY-1])
          W_OTHERS: other_parts_q[m] <= wide_result[GATE_W:0];
          W_TAP_ONE: tap_one_q <= tap_term;
          W_TAP_LAG: tap_lag_q <= tap_term;
          W_GATE: passed_q[m] <= !wide_result[WIDE_W-1] && (|wide_result[WIDE_W-2:GATE_BITS]);
          W_TOTAL: total_q[m] <= wide_result[GATE_W-1:0];
          W_RESIDUAL_RE: residual_q[m][0] <= residual;
          W_RESIDUAL_IM: residual_q[m][1] <= residual;
          W_GAIN: gain_sum_q[m] <= wide_result[GAIN_W-1:0];
          W_SUM_RE: numerator_q[m][0] <= hold_sum(wide_result);
          default: numerator_q[m][1] <= hold_sum(wide_result);
        endcase
      end
    end
  end

  // Step direction
  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      mode_due[m] = gain_sum_q[m][GAIN_W-1:STEP_BITS] != '0;
      for (int p = 0; p < 2; p++) begin
        numerator_sign[m][p] = {numerator_q[m][p] < 0, numerator_q[m][p] != 0};
      end
    end
  end

  rsl_cal_bw_direction #(
      .NUM_LANES(NUM_LANES)
  ) u_direction (
      .mode_due (mode_due),
      .numerator(numerator_sign),
      .direction(direction)
  );

endmodule
