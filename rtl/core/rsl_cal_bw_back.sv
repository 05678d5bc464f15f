// Back half of the bandwidth rule: after the front half has refreshed rho, the
// means and x_k(m) of one set, we form the lag terms, the mode gains of this
// lag, the residual against the present taps and the sign products, and add
// them to the set's summed sums. A mode whose summed gain reaches the step
// bound steps on the signs of its summed numerator, and the taps step on the
// sign of D_k. All products run one per cycle on the shared multiplier in
// phases over the modes, and the wide sums run on the shared adder.
module rsl_cal_bw_back
  import rsl_pkg::TAP_W;
  import rsl_bw_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_ROWS      = num_rows(NUM_LANES),
    localparam int unsigned NUM_GATE_LAGS = NUM_LANES == 4 ? 3 : 2,
    localparam int unsigned GATE_W        = 41,
    localparam int unsigned GAIN_W        = 42,
    localparam int unsigned SUM_W         = 64
) (
    input logic clk,
    input logic rst_n,

    // Window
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
  localparam int unsigned HELD_W = MULT_B_W;
  localparam int unsigned WORK_W = 32;
  localparam int unsigned TERM_FRAC = 23;
  localparam int unsigned WEIGHT_FRAC = 17;
  localparam int unsigned TURN_SHIFT = 19;
  localparam int unsigned KAPPA_SHIFT = 12;
  localparam int unsigned RESIDUAL_SHIFT = 19;
  localparam int unsigned TAP_SHIFT = 2 * RHO_FRAC - TERM_FRAC;
  localparam int unsigned GATE_SHIFT = 7;
  localparam int unsigned TAP_DFT_FRAC = 4;
  localparam int unsigned SPREAD_SHIFT = 9;
  localparam int unsigned GATE_BITS = 12;
  localparam int unsigned STEP_BITS = 16;

  localparam logic signed [MULT_A_W-1:0] HALF_ROOT = 20'sd370728;
  localparam logic signed [MULT_A_W-1:0] INVERSE_KAPPA = 20'sd346368;
  localparam logic signed [MULT_A_W-1:0] RHO_UNITY = 20'sd131072;

  // Jobs on the multiplier, sixteen slots per mode
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned MODE_W = $clog2(NUM_MODES);
  localparam int unsigned JOB_W = MODE_W + SLOT_W;
  localparam int unsigned NUM_JOBS = NUM_MODES << SLOT_W;

  typedef logic signed [HELD_W-1:0] held_t;
  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [63:0] long_t;
  typedef logic [JOB_W-1:0] job_t;

  typedef enum logic [3:0] {
    B_IDLE,
    B_PREP,
    B_LAG,
    B_TURN_FIRST,
    B_TURN_SECOND,
    B_SCALE,
    B_GATE,
    B_TERMS,
    B_PARTS,
    B_STEP
  } phase_e;

  typedef enum logic [2:0] {
    W_GATE,
    W_TOTAL,
    W_RESIDUAL_RE,
    W_RESIDUAL_IM,
    W_GAIN,
    W_SUM_RE,
    W_SUM_IM
  } wide_e;

  // Rows of c_m, d_m and w_m
  function automatic int unsigned row_c(int unsigned lag_value);
    return 3 * lag_value - 2;
  endfunction

  function automatic int unsigned row_d(int unsigned lag_value);
    return 3 * lag_value - 1;
  endfunction

  function automatic int unsigned row_w(int unsigned lag_value);
    return 3 * lag_value;
  endfunction

  // Arithmetic helpers

  function automatic held_t hold_held(long_t value);
    if (value > long_t'(2 ** (HELD_W - 1) - 1)) return held_t'(2 ** (HELD_W - 1) - 1);
    if (value < -long_t'(2 ** (HELD_W - 1))) return held_t'(-(2 ** (HELD_W - 1)));
    return held_t'(value);
  endfunction

  function automatic logic signed [MULT_A_W-1:0] hold_port(long_t value);
    if (value > long_t'(2 ** (MULT_A_W - 1) - 1)) return MULT_A_W'(2 ** (MULT_A_W - 1) - 1);
    if (value < -long_t'(2 ** (MULT_A_W - 1))) return MULT_A_W'(-(2 ** (MULT_A_W - 1)));
    return MULT_A_W'(value);
  endfunction

  function automatic long_t round_shift(long_t value, int unsigned shift);
    return (value + (long_t'(1) <<< (shift - 1))) >>> shift;
  endfunction

  function automatic logic signed [SUM_W-1:0] hold_sum(logic [WIDE_W-1:0] value);
    if (value[WIDE_W-1:SUM_W-1] == '0 || value[WIDE_W-1:SUM_W-1] == '1)
      return $signed(value[SUM_W-1:0]);
    return value[WIDE_W-1] ? {1'b1, {(SUM_W - 1) {1'b0}}} : {1'b0, {(SUM_W - 1) {1'b1}}};
  endfunction

  // Angle of z^power for mode v in eighths of a turn. Even eighths turn exactly.
  function automatic logic [2:0] angle(int unsigned v, int power);
    int turn;
    turn = (int'(v) * power) % int'(NUM_LANES);
    if (turn < 0) turn += int'(NUM_LANES);
    return 3'(turn * (8 / NUM_LANES));
  endfunction

  function automatic logic cos_negative(logic [2:0] eighth);
    return eighth inside {3'd3, 3'd5};
  endfunction

  function automatic logic sin_negative(logic [2:0] eighth);
    return eighth inside {3'd5, 3'd7};
  endfunction

  // The exact turn by a quarter-turn multiple
  function automatic long_t exact_turn(long_t re, long_t im, logic [2:0] eighth, logic part);
    case (eighth)
      3'd0, 3'd1: return part ? im : re;
      3'd2, 3'd3: return part ? re : -im;
      3'd4, 3'd5: return part ? -im : -re;
      default: return part ? -re : im;
    endcase
  endfunction

  // 2 cos and 2 sin are +-1 at odd eighths, and the multiplier takes 1/sqrt(2)
  function automatic held_t odd_turn_operand(long_t re, long_t im, logic [2:0] eighth, logic part);
    long_t c, s;
    c = cos_negative(eighth) ? -re : re;
    s = sin_negative(eighth) ? -im : im;
    if (part) begin
      c = cos_negative(eighth) ? -im : im;
      s = sin_negative(eighth) ? -re : re;
      return hold_held(s + c);
    end
    return hold_held(c - s);
  endfunction

  function automatic logic odd(int unsigned v, int power);
    return (angle(v, power) & 3'd1) != 3'd0;
  endfunction

  // Control
  phase_e phase_q;
  logic [LAG_W-1:0] lag_q;
  logic [NUM_JOBS-1:0] need, issued_q, remaining;
  logic pick_valid;
  job_t pick;
  logic job_valid_q;
  job_t job_q;
  phase_e job_phase_q;
  logic [MULT_LATENCY-1:0] mult_valid_q;
  job_t [MULT_LATENCY-1:0] mult_job_q;
  phase_e mult_phase_q[MULT_LATENCY];
  logic back_valid_q;
  job_t back_job_q;
  phase_e back_phase_q;
  long_t rounded_q;
  logic [WIDE_LATENCY-1:0] wide_valid_q;
  wide_e wide_kind_q[WIDE_LATENCY];
  logic [WIDE_LATENCY-1:0][MODE_W-1:0] wide_mode_q;
  logic in_flight, phase_end;

  assign busy = phase_q != B_IDLE;
  assign remaining = need & ~issued_q;
  assign in_flight = job_valid_q || (|mult_valid_q) || back_valid_q || (|wide_valid_q);
  assign phase_end = remaining == '0 && !in_flight && !pick_valid;

  // Set values of this window
  held_t c0_q, c_one_q, c_lag_q, d_one_q, d_lag_q;
  logic signed [MULT_A_W-1:0] a_one_q, a_lag_q;
  logic signed [RHO_BITS-1:0] rho_one_q, rho_two_q, rho_lag_q;
  logic signed [RHO_BITS+2:0] bend_one_q, bend_lag_q;
  logic [GATE_W:0] other_parts_q[NUM_MODES];

  // Lag terms
  held_t gain_one_q, gain_lag_q, tap_one_q, tap_lag_q;
  logic  spread_pass_q;
  work_t own_tap_q;

  // Per mode values, complex as [re, im]
  held_t dft_x_q[NUM_MODES][2], dft_one_q[NUM_MODES][2], dft_tap_q[NUM_MODES][2];
  held_t odd_x_q[NUM_MODES][2], odd_one_q[NUM_MODES][2], odd_tap_q[NUM_MODES][2];
  held_t one_q[NUM_MODES][2], own_q[NUM_MODES][2], one_tap_turn_q[NUM_MODES][2];
  held_t chain_gain_q[NUM_MODES][2], chain_x_q[NUM_MODES][2], chain_tap_q[NUM_MODES][2];
  held_t own_tap_turn_q[NUM_MODES][2];
  work_t left_gain_q[NUM_MODES][2], left_x_q[NUM_MODES][2];
  held_t width_q[NUM_MODES][2];
  work_t measured_q[NUM_MODES][2], one_tap_q[NUM_MODES][2];
  held_t combined_q[NUM_MODES][2], residual_q[NUM_MODES][2];
  logic [GATE_W-1:0] total_q[NUM_MODES];
  logic [NUM_MODES-1:0] passed_q;
  logic [GAIN_W-1:0] gain_sum_q[NUM_MODES];
  logic signed [SUM_W-1:0] numerator_q[NUM_MODES][2];
  logic signed [PRODUCT_W-1:0] first_q, previous_q;
  logic [NUM_MODES-1:0] mode_due;
  logic [NUM_MODES-1:0][1:0][1:0] numerator_sign;
  logic [NUM_LANES-1:0][1:0] direction;

  // Job masks

  function automatic logic slot_needed(phase_e phase, int unsigned v, int unsigned slot,
                                       int lag_value, logic passed);
    case (phase)
      B_LAG: return v == 1 && slot < 5;
      B_TURN_FIRST: begin
        if (slot == 12) return v == 1;
        if (slot >= 12) return 1'b0;
        case (slot / 2)
          0, 2: return odd(v, 1);
          1: return odd(v, lag_value);
          default: return odd(v, -1);
        endcase
      end
      B_TURN_SECOND: begin
        if (slot < 6) return odd(v, 1);
        if (slot < 8) return odd(v, lag_value);
        return slot < 12;
      end
      B_SCALE: return slot < 6;
      B_GATE, B_TERMS: return slot < 4;
      B_PARTS: return slot < 4 && passed;
      default: return 1'b0;
    endcase
  endfunction

  always_comb begin
    need = '0;
    for (int m = 0; m < NUM_MODES; m++) begin
      for (int slot = 0; slot < 16; slot++) begin
        need[m*16+slot] = slot_needed(phase_q, m + 1, slot, int'(lag_q), passed_q[m]);
      end
    end
  end

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (remaining[j]) begin
        pick_valid = 1'b1;
        pick = job_t'(j);
      end
    end
  end

  // Operands of the registered job

  logic [MODE_W-1:0] job_mode;
  logic [SLOT_W-1:0] job_slot;
  logic [2:0] job_eighth;
  logic job_part;
  logic signed [MULT_A_W-1:0] operand_a;
  held_t operand_b;

  assign job_mode = job_q[JOB_W-1:SLOT_W];
  assign job_slot = job_q[SLOT_W-1:0];
  assign job_part = job_slot[0];

  always_comb begin
    int v;
    v = int'(job_mode) + 1;
    operand_a = HALF_ROOT;
    operand_b = '0;
    job_eighth = '0;
    case (job_phase_q)
      B_LAG: begin
        case (job_slot)
          4'd0: begin
            operand_a = MULT_A_W'(rho_one_q);
            operand_b = c0_q;
          end
          4'd1: begin
            operand_a = MULT_A_W'(rho_lag_q);
            operand_b = c0_q;
          end
          4'd2: begin
            operand_a = RHO_UNITY - MULT_A_W'(rho_one_q);
            operand_b = HELD_W'(rho_one_q);
          end
          4'd3: begin
            operand_a = RHO_UNITY - MULT_A_W'(rho_one_q);
            operand_b = HELD_W'(rho_lag_q);
          end
          default: begin
            operand_a = MULT_A_W'(rho_one_q);
            operand_b = HELD_W'(rho_one_q);
          end
        endcase
      end
      B_TURN_FIRST: begin
        case (job_slot[3:1])
          3'd0: begin
            job_eighth = angle(v, 1);
            operand_b =
                odd_turn_operand(long_t'(gain_one_q) - long_t'(d_one_q), 0, job_eighth, job_part);
          end
          3'd1: begin
            job_eighth = angle(v, int'(lag_q));
            operand_b =
                odd_turn_operand(long_t'(gain_lag_q) - long_t'(d_lag_q), 0, job_eighth, job_part);
          end
          3'd2: begin
            job_eighth = angle(v, 1);
            operand_b  = odd_turn_operand(long_t'(tap_one_q), 0, job_eighth, job_part);
          end
          3'd3: begin
            job_eighth = angle(v, -1);
            operand_b = odd_turn_operand(long_t'(odd_x_q[job_mode][0]),
                                         long_t'(odd_x_q[job_mode][1]), job_eighth, job_part);
          end
          3'd4: begin
            job_eighth = angle(v, -1);
            operand_b = odd_turn_operand(long_t'(odd_one_q[job_mode][0]),
                                         long_t'(odd_one_q[job_mode][1]), job_eighth, job_part);
          end
          3'd5: begin
            job_eighth = angle(v, -1);
            operand_b = odd_turn_operand(long_t'(odd_tap_q[job_mode][0]),
                                         long_t'(odd_tap_q[job_mode][1]), job_eighth, job_part);
          end
          default: begin
            operand_a = a_one_q;
            operand_b = tap_lag_q;
          end
        endcase
      end
      B_TURN_SECOND: begin
        job_eighth = angle(v, 1);
        case (job_slot[3:1])
          3'd0:
          operand_b = odd_turn_operand(long_t'(one_q[job_mode][0]), long_t'(one_q[job_mode][1]),
                                       job_eighth, job_part);
          3'd1:
          operand_b = odd_turn_operand(long_t'(dft_one_q[job_mode][0]),
                                       long_t'(dft_one_q[job_mode][1]), job_eighth, job_part);
          3'd2:
          operand_b = odd_turn_operand(
            long_t'(one_tap_turn_q[job_mode][0]),
            long_t'(one_tap_turn_q[job_mode][1]),
            job_eighth,
            job_part
          );
          3'd3: begin
            job_eighth = angle(v, int'(lag_q));
            operand_b  = odd_turn_operand(long_t'(own_tap_q), 0, job_eighth, job_part);
          end
          3'd4: begin
            operand_a = a_one_q;
            operand_b = own_q[job_mode][job_part];
          end
          default: begin
            operand_a = a_one_q;
            operand_b = dft_x_q[job_mode][job_part];
          end
        endcase
      end
      B_SCALE: begin
        operand_a = a_lag_q;
        case (job_slot[2:1])
          2'd0: operand_b = chain_gain_q[job_mode][job_part];
          2'd1: operand_b = chain_x_q[job_mode][job_part];
          default: operand_b = chain_tap_q[job_mode][job_part];
        endcase
      end
      B_GATE: begin
        if (job_slot[1]) begin
          operand_a = INVERSE_KAPPA;
          operand_b = width_q[job_mode][job_part];
        end else begin
          operand_a = hold_port(long_t'(width_q[job_mode][job_part]) >>> GATE_SHIFT);
          operand_b = HELD_W'(operand_a);
        end
      end
      B_TERMS: begin
        // s0 c0, s1 c1, s1 c0, s0 c1
        operand_a = hold_port(long_t'(dft_tap_q[job_mode][job_slot[0]^job_slot[1]]));
        operand_b = combined_q[job_mode][job_slot[0]];
      end
      default: begin
        // g0 r0, g1 r1, g0 r1, g1 r0
        operand_a = hold_port(long_t'(width_q[job_mode][job_slot[0]]) >>> GATE_SHIFT);
        operand_b = residual_q[job_mode][job_slot[0]^job_slot[1]];
      end
    endcase
  end

  // Shared units
  logic wide_operate;
  logic [WIDE_W-1:0] wide_base, wide_x, wide_y;
  logic wide_negate_y;
  wide_e wide_kind;
  logic [MODE_W-1:0] wide_mode;
  logic signed [PRODUCT_W-1:0] product;
  logic signed [WIDE_W-1:0] wide_result;

  assign arith.request = busy;
  assign arith.operate = wide_operate;
  assign arith.load = 1'b1;
  assign arith.base = wide_base;
  assign arith.x = wide_x;
  assign arith.negate_x = 1'b0;
  assign arith.y = wide_y;
  assign arith.negate_y = wide_negate_y;
  assign arith.mult_a = operand_a;
  assign arith.mult_b = operand_b;
  assign product = arith.product;
  assign wide_result = $signed(arith.result);

  // Wide operations start when the second product of a pair returns
  logic [MODE_W-1:0] mult_mode;
  logic [SLOT_W-1:0] mult_slot;
  phase_e mult_phase;

  assign mult_mode  = mult_job_q[MULT_LATENCY-1][JOB_W-1:SLOT_W];
  assign mult_slot  = mult_job_q[MULT_LATENCY-1][SLOT_W-1:0];
  assign mult_phase = mult_phase_q[MULT_LATENCY-1];

  always_comb begin
    wide_operate = 1'b0;
    wide_base = '0;
    wide_x = WIDE_W'(first_q);
    wide_y = WIDE_W'(product);
    wide_negate_y = 1'b0;
    wide_kind = W_GATE;
    wide_mode = mult_mode;
    if (mult_valid_q[MULT_LATENCY-1]) begin
      case (mult_phase)
        B_GATE: begin
          if (mult_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(other_parts_q[mult_mode]);
          end else if (mult_slot == 4'd2) begin
            wide_operate = 1'b1;
            wide_y = WIDE_W'(previous_q);
            wide_kind = W_TOTAL;
          end
        end
        B_TERMS: begin
          wide_base = WIDE_W'(1) << (RESIDUAL_SHIFT - 1);
          if (mult_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_negate_y = 1'b1;
            wide_kind = W_RESIDUAL_RE;
          end else if (mult_slot == 4'd3) begin
            wide_operate = 1'b1;
            wide_x = WIDE_W'(previous_q);
            wide_kind = W_RESIDUAL_IM;
          end
        end
        B_PARTS: begin
          if (mult_slot == 4'd0) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(gain_sum_q[mult_mode]);
            wide_x = WIDE_W'(total_q[mult_mode]);
            wide_y = '0;
            wide_kind = W_GAIN;
          end else if (mult_slot == 4'd1) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(numerator_q[mult_mode][0]);
            wide_kind = W_SUM_RE;
          end else if (mult_slot == 4'd3) begin
            wide_operate = 1'b1;
            wide_base = WIDE_W'(numerator_q[mult_mode][1]);
            wide_x = WIDE_W'(previous_q);
            wide_negate_y = 1'b1;
            wide_kind = W_SUM_IM;
          end
        end
        default: ;
      endcase
    end
  end

  // Rounding of each returning product
  function automatic int unsigned product_shift(phase_e phase, logic [SLOT_W-1:0] slot);
    case (phase)
      B_LAG: return slot < 2 ? RHO_FRAC : 0;
      B_TURN_FIRST: return slot == 12 ? WEIGHT_FRAC : TURN_SHIFT;
      B_TURN_SECOND: return slot >= 8 ? WEIGHT_FRAC : TURN_SHIFT;
      B_SCALE: return WEIGHT_FRAC;
      B_GATE: return slot[1] ? KAPPA_SHIFT : 0;
      default: return 0;
    endcase
  endfunction

  long_t rounded;
  int unsigned shift;

  always_comb begin
    shift   = product_shift(mult_phase, mult_slot);
    rounded = shift == 0 ? long_t'(product) : round_shift(long_t'(product), shift);
  end

  // Exact parts of the turns, taken for every job that did not need the multiplier
  function automatic long_t chain_rest(held_t re, held_t im, int unsigned v, int lag_value,
                                       logic part, logic with_first);
    long_t sum;
    sum = 0;
    for (int i = 0; i < 4; i++) begin
      if (i < lag_value && (i != 1 || with_first)) begin
        sum += exact_turn(long_t'(re), long_t'(im), angle(v, i), part);
      end
    end
    return sum;
  endfunction

  // Spread gate
  long_t sigma;

  assign sigma = long_t'(rho_two_q) - ((rounded_q <<< 1) + (long_t'(1) <<< (RHO_FRAC - 1)) >>> RHO_FRAC) +
      (long_t'(1) <<< RHO_FRAC);

  // Datapath
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q       <= B_IDLE;
      lag_q         <= '0;
      issued_q      <= '0;
      job_valid_q   <= 1'b0;
      job_q         <= '0;
      job_phase_q   <= B_IDLE;
      mult_valid_q  <= '0;
      mult_job_q    <= '0;
      back_valid_q  <= 1'b0;
      back_job_q    <= '0;
      back_phase_q  <= B_IDLE;
      rounded_q     <= '0;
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
      for (int i = 0; i < MULT_LATENCY; i++) begin
        mult_phase_q[i] <= B_IDLE;
      end
      for (int i = 0; i < WIDE_LATENCY; i++) begin
        wide_kind_q[i] <= W_GATE;
      end
    end else begin
      done        <= 1'b0;
      state_write <= 1'b0;

      // Issue one job per cycle
      job_valid_q <= pick_valid && busy;
      job_q       <= pick;
      job_phase_q <= phase_q;
      if (pick_valid) begin
        issued_q[pick] <= 1'b1;
      end

      // Products and wide results in flight
      mult_valid_q    <= {mult_valid_q[MULT_LATENCY-2:0], job_valid_q};
      mult_job_q      <= {mult_job_q[MULT_LATENCY-2:0], job_q};
      mult_phase_q[0] <= job_phase_q;
      for (int i = 1; i < MULT_LATENCY; i++) begin
        mult_phase_q[i] <= mult_phase_q[i-1];
      end
      back_valid_q <= mult_valid_q[MULT_LATENCY-1];
      back_job_q   <= mult_job_q[MULT_LATENCY-1];
      back_phase_q <= mult_phase;
      rounded_q    <= rounded;
      if (mult_valid_q[MULT_LATENCY-1]) begin
        previous_q <= product;
        if (mult_slot == 4'd0 || mult_slot == 4'd2 && mult_phase != B_GATE) begin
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

        // Set values, DFT halves and the stored sums of this set
        B_PREP: begin
          c0_q <= hold_held(round_shift(long_t'($signed(means[0])), MEAN_FRAC - TERM_FRAC));
          c_one_q <= hold_held(
              round_shift(long_t'($signed(means[row_c(1)])), MEAN_FRAC - TERM_FRAC)
          );
          c_lag_q <= hold_held(
              round_shift(long_t'($signed(means[row_c(int'(lag_q))])), MEAN_FRAC - TERM_FRAC)
          );
          d_one_q <= hold_held(
              round_shift(long_t'($signed(means[row_d(1)])), MEAN_FRAC - TERM_FRAC)
          );
          d_lag_q <= hold_held(
              round_shift(long_t'($signed(means[row_d(int'(lag_q))])), MEAN_FRAC - TERM_FRAC)
          );
          a_one_q <= hold_port(
              round_shift(long_t'($signed(means[row_w(1)])), MEAN_FRAC - WEIGHT_FRAC)
          );
          a_lag_q <= hold_port(
              round_shift(long_t'($signed(means[row_w(int'(lag_q))])), MEAN_FRAC - WEIGHT_FRAC)
          );
          rho_one_q <= $signed(rho[1]);
          rho_two_q <= $signed(rho[2]);
          rho_lag_q <= $signed(rho[lag_q]);
          bend_one_q <= (RHO_BITS + 3)'(2 * long_t'($signed(
              rho[1]
          )) - long_t'($signed(
              rho[2]
          )) - long_t'($signed(
              rho[0]
          )));
          bend_lag_q <= (RHO_BITS + 3)'(2 * long_t'($signed(
              rho[lag_q]
          )) - long_t'($signed(
              rho[lag_q+1]
          )) - long_t'($signed(
              rho[lag_q-1]
          )));
          passed_q <= '0;
          for (int m = 0; m < NUM_MODES; m++) begin
            long_t half[3][2][2];
            logic [GATE_W:0] others;
            others = '0;
            for (int l = 0; l < NUM_GATE_LAGS; l++) begin
              if (l + 2 != int'(lag_q)) begin
                others += (GATE_W + 1)'(gate_parts[l][m]);
              end
            end
            other_parts_q[m] <= others;
            half = '{default: 0};
            for (int k = 0; k < NUM_LANES; k++) begin
              logic [2:0] eighth;
              eighth = angle(m + 1, -2 * (k / 2));
              half[0][k%2][0] += exact_turn(long_t'($signed(x_now[k])), 0, eighth, 1'b0);
              half[0][k%2][1] += exact_turn(long_t'($signed(x_now[k])), 0, eighth, 1'b1);
              half[1][k%2][0] += exact_turn(long_t'($signed(x_one[k])), 0, eighth, 1'b0);
              half[1][k%2][1] += exact_turn(long_t'($signed(x_one[k])), 0, eighth, 1'b1);
              half[2][k%2][0] += exact_turn(
                  long_t'($signed(taps[k])) <<< TAP_DFT_FRAC, 0, eighth, 1'b0
              );
              half[2][k%2][1] += exact_turn(
                  long_t'($signed(taps[k])) <<< TAP_DFT_FRAC, 0, eighth, 1'b1
              );
            end
            for (int p = 0; p < 2; p++) begin
              dft_x_q[m][p] <= hold_held(half[0][0][p]);
              odd_x_q[m][p] <= hold_held(half[0][1][p]);
              dft_one_q[m][p] <= hold_held(half[1][0][p]);
              odd_one_q[m][p] <= hold_held(half[1][1][p]);
              dft_tap_q[m][p] <= hold_held(half[2][0][p]);
              odd_tap_q[m][p] <= hold_held(half[2][1][p]);
              numerator_q[m][p] <= $signed(summed_numerator[m][p]);
            end
            gain_sum_q[m] <= summed_gain[m];
          end
          issued_q <= '0;
          phase_q  <= B_LAG;
        end

        B_LAG: begin
          if (phase_end) begin
            issued_q <= '0;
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
              if (!odd(m + 1, 1)) begin
                one_q[m][0] <= hold_held(
                    long_t'(gain_one_q) + long_t'(d_one_q) + exact_turn(
                        long_t'(gain_one_q) - long_t'(d_one_q), 0, angle(m + 1, 1), 1'b0)
                );
                one_q[m][1] <= hold_held(
                    exact_turn(long_t'(gain_one_q) - long_t'(d_one_q), 0, angle(m + 1, 1), 1'b1)
                );
                one_tap_turn_q[m][0] <= hold_held(
                    long_t'(tap_one_q) + exact_turn(long_t'(tap_one_q), 0, angle(m + 1, 1), 1'b0)
                );
                one_tap_turn_q[m][1] <= hold_held(
                    exact_turn(long_t'(tap_one_q), 0, angle(m + 1, 1), 1'b1)
                );
              end
              if (!odd(m + 1, int'(lag_q))) begin
                own_q[m][0] <= hold_held(
                    long_t'(gain_lag_q) + long_t'(d_lag_q) + exact_turn(
                        long_t'(gain_lag_q) - long_t'(d_lag_q), 0, angle(m + 1, int'(lag_q)), 1'b0)
                );
                own_q[m][1] <= hold_held(
                    exact_turn(
                        long_t'(gain_lag_q) - long_t'(d_lag_q), 0, angle(m + 1, int'(lag_q)), 1'b1)
                );
              end
              if (!odd(m + 1, -1)) begin
                for (int p = 0; p < 2; p++) begin
                  dft_x_q[m][p] <= hold_held(
                      long_t'(dft_x_q[m][p]) + exact_turn(
                          long_t'(odd_x_q[m][0]), long_t'(odd_x_q[m][1]), angle(m + 1, -1), p[0])
                  );
                  dft_one_q[m][p] <= hold_held(
                      long_t'(dft_one_q[m][p]) + exact_turn(
                          long_t'(odd_one_q[m][0]),
                          long_t'(odd_one_q[m][1]),
                          angle(
                              m + 1, -1
                          ),
                          p[0])
                  );
                  dft_tap_q[m][p] <= hold_held(
                      long_t'(dft_tap_q[m][p]) + exact_turn(
                          long_t'(odd_tap_q[m][0]),
                          long_t'(odd_tap_q[m][1]),
                          angle(
                              m + 1, -1
                          ),
                          p[0])
                  );
                end
              end
            end
            issued_q <= '0;
            phase_q  <= B_TURN_SECOND;
          end
        end

        // Chains over i < m and the turn of the own tap term
        B_TURN_SECOND: begin
          if (phase_end) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              if (!odd(m + 1, 1)) begin
                for (int p = 0; p < 2; p++) begin
                  chain_gain_q[m][p] <= hold_held(
                      chain_rest(one_q[m][0], one_q[m][1], m + 1, int'(lag_q), p[0], 1'b1)
                  );
                  chain_x_q[m][p] <= hold_held(
                      chain_rest(dft_one_q[m][0], dft_one_q[m][1], m + 1, int'(lag_q), p[0], 1'b1)
                  );
                  chain_tap_q[m][p] <= hold_held(
                      chain_rest(
                          one_tap_turn_q[m][0],
                          one_tap_turn_q[m][1],
                          m + 1,
                          int'(lag_q),
                          p[0],
                          1'b1)
                  );
                end
              end
              if (!odd(m + 1, int'(lag_q))) begin
                own_tap_turn_q[m][0] <= hold_held(
                    long_t'(own_tap_q) + exact_turn(
                        long_t'(own_tap_q), 0, angle(m + 1, int'(lag_q)), 1'b0)
                );
                own_tap_turn_q[m][1] <= hold_held(
                    exact_turn(long_t'(own_tap_q), 0, angle(m + 1, int'(lag_q)), 1'b1)
                );
              end
            end
            issued_q <= '0;
            phase_q  <= B_SCALE;
          end
        end

        B_SCALE: begin
          if (phase_end) begin
            issued_q <= '0;
            phase_q  <= B_GATE;
          end
        end

        B_GATE: begin
          if (phase_end) begin
            issued_q <= '0;
            phase_q  <= B_TERMS;
          end
        end

        B_TERMS: begin
          if (phase_end) begin
            issued_q <= '0;
            phase_q  <= B_PARTS;
          end
        end

        B_PARTS: begin
          if (phase_end) begin
            phase_q <= B_STEP;
          end
        end

        // Signs of every mode that reached the step bound
        default: begin
          for (int m = 0; m < NUM_MODES; m++) begin
            gate_part_next[m] <= total_q[m];
            summed_gain_next[m] <= gain_sum_q[m];
            summed_numerator_next[m][0] <= numerator_q[m][0];
            summed_numerator_next[m][1] <= numerator_q[m][1];
            if (gain_sum_q[m] >= GAIN_W'(1) << STEP_BITS) begin
              summed_gain_next[m] <= '0;
              summed_numerator_next[m] <= '0;
            end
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

      // Products back from the multiplier
      if (back_valid_q) begin
        automatic logic [MODE_W-1:0] m = back_job_q[JOB_W-1:SLOT_W];
        automatic logic [SLOT_W-1:0] slot = back_job_q[SLOT_W-1:0];
        automatic logic part = slot[0];
        automatic int v = int'(m) + 1;
        case (back_phase_q)
          B_LAG: begin
            case (slot)
              4'd0: gain_one_q <= hold_held(long_t'(c_one_q) - rounded_q);
              4'd1: gain_lag_q <= hold_held(long_t'(c_lag_q) - rounded_q);
              4'd2:
              tap_one_q <= hold_held(
                  -round_shift((long_t'(bend_one_q) <<< RHO_FRAC) - (rounded_q <<< 1), TAP_SHIFT)
              );
              4'd3:
              tap_lag_q <= hold_held(
                  -round_shift((long_t'(bend_lag_q) <<< RHO_FRAC) - (rounded_q <<< 1), TAP_SHIFT)
              );
              default: spread_pass_q <= sigma > (long_t'(spread_threshold) <<< SPREAD_SHIFT);
            endcase
          end
          B_TURN_FIRST: begin
            case (slot[3:1])
              3'd0:
              one_q[m][part] <= hold_held(
                  (part ? 0 : long_t'(gain_one_q) + long_t'(d_one_q)) + rounded_q
              );
              3'd1:
              own_q[m][part] <= hold_held(
                  (part ? 0 : long_t'(gain_lag_q) + long_t'(d_lag_q)) + rounded_q
              );
              3'd2:
              one_tap_turn_q[m][part] <= hold_held((part ? 0 : long_t'(tap_one_q)) + rounded_q);
              3'd3: dft_x_q[m][part] <= hold_held(long_t'(dft_x_q[m][part]) + rounded_q);
              3'd4: dft_one_q[m][part] <= hold_held(long_t'(dft_one_q[m][part]) + rounded_q);
              3'd5: dft_tap_q[m][part] <= hold_held(long_t'(dft_tap_q[m][part]) + rounded_q);
              default: own_tap_q <= work_t'(rounded_q);
            endcase
          end
          B_TURN_SECOND: begin
            case (slot[3:1])
              3'd0:
              chain_gain_q[m][part] <= hold_held(
                  chain_rest(one_q[m][0], one_q[m][1], v, int'(lag_q), part, 1'b0) + rounded_q
              );
              3'd1:
              chain_x_q[m][part] <= hold_held(
                  chain_rest(
                      dft_one_q[m][0], dft_one_q[m][1], v, int'(lag_q), part, 1'b0) + rounded_q
              );
              3'd2:
              chain_tap_q[m][part] <= hold_held(
                  chain_rest(
                      one_tap_turn_q[m][0],
                      one_tap_turn_q[m][1],
                      v,
                      int'(lag_q),
                      part,
                      1'b0) + rounded_q
              );
              3'd3:
              own_tap_turn_q[m][part] <= hold_held((part ? 0 : long_t'(own_tap_q)) + rounded_q);
              3'd4: left_gain_q[m][part] <= work_t'(rounded_q);
              default: left_x_q[m][part] <= work_t'(rounded_q);
            endcase
          end
          B_SCALE: begin
            case (slot[2:1])
              2'd0: width_q[m][part] <= hold_held(long_t'(left_gain_q[m][part]) - rounded_q);
              2'd1: measured_q[m][part] <= work_t'(long_t'(left_x_q[m][part]) - rounded_q);
              default: one_tap_q[m][part] <= work_t'(rounded_q);
            endcase
          end
          B_GATE: begin
            if (slot[1]) begin
              combined_q[m][part] <= hold_held(
                  rounded_q + long_t'(own_tap_turn_q[m][part]) - long_t'(one_tap_q[m][part]));
            end
          end
          default: ;
        endcase
      end

      // Results back from the adder
      if (wide_valid_q[WIDE_LATENCY-1]) begin
        automatic logic [MODE_W-1:0] m = wide_mode_q[WIDE_LATENCY-1];
        case (wide_kind_q[WIDE_LATENCY-1])
          W_GATE:   passed_q[m] <= !wide_result[WIDE_W-1] && (|wide_result[WIDE_W-2:GATE_BITS]);
          W_TOTAL:  total_q[m] <= wide_result[GATE_W-1:0];
          W_RESIDUAL_RE, W_RESIDUAL_IM: begin
            residual_q[m][wide_kind_q[WIDE_LATENCY-1]==W_RESIDUAL_IM] <= hold_held(long_t'(measured_q[m][wide_kind_q[WIDE_LATENCY-1] == W_RESIDUAL_IM]) -
                          long_t'(wide_result >>> RESIDUAL_SHIFT));
          end
          W_GAIN:   gain_sum_q[m] <= wide_result[GAIN_W-1:0];
          W_SUM_RE: numerator_q[m][0] <= hold_sum(wide_result);
          default:  numerator_q[m][1] <= hold_sum(wide_result);
        endcase
      end
    end
  end

  // Step direction

  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      mode_due[m] = gain_sum_q[m] >= GAIN_W'(1) << STEP_BITS;
    end
  end

  rsl_cal_bw_direction #(
      .NUM_LANES(NUM_LANES)
  ) u_direction (
      .mode_due (mode_due),
      .numerator(numerator_sign),
      .direction(direction)
  );

  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      for (int p = 0; p < 2; p++) begin
        numerator_sign[m][p] = numerator_q[m][p] < 0 ? 2'b11 : (numerator_q[m][p] != 0 ? 2'b01 : 2'b00);
      end
    end
  end

endmodule
