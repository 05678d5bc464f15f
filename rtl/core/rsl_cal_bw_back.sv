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
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_ROWS      = num_rows(NUM_LANES),
    localparam int unsigned NUM_GATE_LAGS = num_gate_lags(NUM_LANES)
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
  localparam int unsigned TERM_FRAC = 23;
  localparam int unsigned WEIGHT_FRAC = 17;
  localparam int unsigned TURN_SHIFT = 19;
  localparam int unsigned KAPPA_SHIFT = 12;
  localparam int unsigned RESIDUAL_SHIFT = 19;
  localparam int unsigned TAP_SHIFT = 2 * RHO_FRAC - TERM_FRAC;
  localparam int unsigned GATE_SHIFT = 7;
  localparam int unsigned SPREAD_SHIFT = 9;
  localparam int unsigned GATE_BITS = 12;
  localparam int unsigned STEP_BITS = 16;

  localparam logic signed [MULT_A_W-1:0] HALF_ROOT = 20'sd370728;
  localparam logic signed [MULT_A_W-1:0] INVERSE_KAPPA = 20'sd346368;
  localparam logic signed [MULT_A_W-1:0] RHO_UNITY = 20'sd131072;

  localparam int unsigned MODE_W = $clog2(NUM_MODES);
  localparam int unsigned JOB_W = MODE_W + SLOT_W;

  typedef enum logic [2:0] {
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
  logic issue_valid, return_valid, store_valid, phase_end;
  logic [JOB_W-1:0] issue_job, return_job, store_job;
  phase_e issue_phase, return_phase, store_phase;
  long_t rounded_q;
  logic [WIDE_LATENCY-1:0] wide_valid_q;
  wide_e wide_kind_q[WIDE_LATENCY];
  logic [WIDE_LATENCY-1:0][MODE_W-1:0] wide_mode_q;

  assign busy = phase_q != B_IDLE;

  // Set values of this window
  held_t c0_q, c_one_q, c_lag_q, d_one_q, d_lag_q;
  logic signed [MULT_A_W-1:0] a_one_q, a_lag_q;
  logic signed [RHO_BITS-1:0] rho_one_q, rho_lag_q;
  logic signed [RHO_BITS+2:0] bend_one_q, bend_lag_q;
  logic [GATE_W:0] other_parts_q[NUM_MODES];

  // Lag terms
  held_t gain_one_q, gain_lag_q, tap_one_q, tap_lag_q;
  logic spread_pass_q;
  long_t spread_limit_q, inner_one_q, inner_lag_q;
  long_t one_sum_q, one_difference_q, own_sum_q, own_difference_q;
  work_t own_tap_q;

  // Per mode values, complex as [re, im]
  held_t dft_x_q[NUM_MODES][2], dft_one_q[NUM_MODES][2], dft_tap_q[NUM_MODES][2];
  held_t odd_x_q[NUM_MODES][2], odd_one_q[NUM_MODES][2], odd_tap_q[NUM_MODES][2];
  held_t one_q[NUM_MODES][2], own_q[NUM_MODES][2], one_tap_turn_q[NUM_MODES][2];
  work_t chain_gain_q[NUM_MODES][2], chain_x_q[NUM_MODES][2], chain_tap_q[NUM_MODES][2];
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

  rsl_cal_bw_jobs #(
      .NUM_LANES(NUM_LANES)
  ) u_jobs (
      .clk         (clk),
      .rst_n       (rst_n),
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
      .store_valid (store_valid),
      .store_job   (store_job),
      .store_phase (store_phase),
      .phase_end   (phase_end)
  );

  // Values loaded at the start
  held_t c0, c_one, c_lag, d_one, d_lag;
  logic signed [MULT_A_W-1:0] a_one, a_lag;
  rho_t rho_one, rho_two, rho_lag;
  logic signed [RHO_BITS+2:0] bend_one, bend_lag;
  logic [GATE_W:0] other_parts[NUM_MODES];
  held_t dft_x[NUM_MODES][2], dft_one[NUM_MODES][2], dft_tap[NUM_MODES][2];
  held_t odd_x[NUM_MODES][2], odd_one[NUM_MODES][2], odd_tap[NUM_MODES][2];

  rsl_cal_bw_prep #(
      .NUM_LANES(NUM_LANES)
  ) u_prep (
      .lag        (lag_q),
      .rho        (rho),
      .means      (means),
      .x_now      (x_now),
      .x_one      (x_one),
      .taps       (taps),
      .gate_parts (gate_parts),
      .c0         (c0),
      .c_one      (c_one),
      .c_lag      (c_lag),
      .d_one      (d_one),
      .d_lag      (d_lag),
      .a_one      (a_one),
      .a_lag      (a_lag),
      .rho_one    (rho_one),
      .rho_two    (rho_two),
      .rho_lag    (rho_lag),
      .bend_one   (bend_one),
      .bend_lag   (bend_lag),
      .other_parts(other_parts),
      .dft_x      (dft_x),
      .odd_x      (odd_x),
      .dft_one    (dft_one),
      .odd_one    (odd_one),
      .dft_tap    (dft_tap),
      .odd_tap    (odd_tap)
  );

  // Operands of the registered job

  logic [MODE_W-1:0] job_mode;
  logic [SLOT_W-1:0] job_slot;
  logic [2:0] job_eighth;
  logic job_part;
  logic signed [MULT_A_W-1:0] operand_a;
  held_t operand_b;

  assign job_mode = issue_job[JOB_W-1:SLOT_W];
  assign job_slot = issue_job[SLOT_W-1:0];
  assign job_part = job_slot[0];

  always_comb begin
    int v;
    v = int'(job_mode) + 1;
    operand_a = HALF_ROOT;
    operand_b = '0;
    job_eighth = '0;
    case (issue_phase)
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
            job_eighth = angle(NUM_LANES, v, 1);
            operand_b  = odd_turn_operand(one_difference_q, 0, job_eighth, job_part);
          end
          3'd1: begin
            job_eighth = angle(NUM_LANES, v, int'(lag_q));
            operand_b  = odd_turn_operand(own_difference_q, 0, job_eighth, job_part);
          end
          3'd2: begin
            job_eighth = angle(NUM_LANES, v, 1);
            operand_b  = odd_turn_operand(long_t'(tap_one_q), 0, job_eighth, job_part);
          end
          3'd3: begin
            job_eighth = angle(NUM_LANES, v, -1);
            operand_b = odd_turn_operand(long_t'(odd_x_q[job_mode][0]),
                                         long_t'(odd_x_q[job_mode][1]), job_eighth, job_part);
          end
          3'd4: begin
            job_eighth = angle(NUM_LANES, v, -1);
            operand_b = odd_turn_operand(long_t'(odd_one_q[job_mode][0]),
                                         long_t'(odd_one_q[job_mode][1]), job_eighth, job_part);
          end
          3'd5: begin
            job_eighth = angle(NUM_LANES, v, -1);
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
        job_eighth = angle(NUM_LANES, v, 1);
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
            job_eighth = angle(NUM_LANES, v, int'(lag_q));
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
          2'd0: operand_b = HELD_W'(chain_gain_q[job_mode][job_part]);
          2'd1: operand_b = HELD_W'(chain_x_q[job_mode][job_part]);
          default: operand_b = HELD_W'(chain_tap_q[job_mode][job_part]);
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

  assign mult_mode  = return_job[JOB_W-1:SLOT_W];
  assign mult_slot  = return_job[SLOT_W-1:0];
  assign mult_phase = return_phase;

  always_comb begin
    wide_operate = 1'b0;
    wide_base = '0;
    wide_x = WIDE_W'(first_q);
    wide_y = WIDE_W'(product);
    wide_negate_y = 1'b0;
    wide_kind = W_GATE;
    wide_mode = mult_mode;
    if (return_valid) begin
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

  // tap_m = -((inner + 2^10) >> 11) with inner = (bend << 17) - 2 curve, taken as (~inner + 2^10) >> 11
  function automatic held_t tap_term(long_t inner);
    return hold_held(((~inner) + (long_t'(1) <<< (TAP_SHIFT - 1))) >>> TAP_SHIFT);
  endfunction

  // Spread part: (sum + a, b) for the turn (a, b) of the difference
  function automatic held_t spread_part(long_t sum, long_t turned, logic part);
    return hold_held(part ? turned : sum + turned);
  endfunction

  // Control and the exact turns at the end of each phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q       <= B_IDLE;
      lag_q         <= '0;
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
      for (int i = 0; i < WIDE_LATENCY; i++) begin
        wide_kind_q[i] <= W_GATE;
      end
    end else begin
      done        <= 1'b0;
      state_write <= 1'b0;

      // Products and wide results in flight
      rounded_q   <= rounded;
      if (return_valid) begin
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

        B_PREP: begin
          c0_q <= c0;
          c_one_q <= c_one;
          c_lag_q <= c_lag;
          d_one_q <= d_one;
          d_lag_q <= d_lag;
          a_one_q <= a_one;
          a_lag_q <= a_lag;
          rho_one_q <= rho_one;
          rho_lag_q <= rho_lag;
          bend_one_q <= bend_one;
          bend_lag_q <= bend_lag;
          spread_limit_q <= long_t'(rho_two) + (long_t'(1) <<< RHO_FRAC) -
              (long_t'(spread_threshold) <<< SPREAD_SHIFT);
          passed_q <= '0;
          for (int m = 0; m < NUM_MODES; m++) begin
            other_parts_q[m] <= other_parts[m];
            gain_sum_q[m]    <= summed_gain[m];
            for (int p = 0; p < 2; p++) begin
              dft_x_q[m][p]     <= dft_x[m][p];
              odd_x_q[m][p]     <= odd_x[m][p];
              dft_one_q[m][p]   <= dft_one[m][p];
              odd_one_q[m][p]   <= odd_one[m][p];
              dft_tap_q[m][p]   <= dft_tap[m][p];
              odd_tap_q[m][p]   <= odd_tap[m][p];
              numerator_q[m][p] <= $signed(summed_numerator[m][p]);
            end
          end
          phase_q <= B_LAG;
        end

        B_LAG: begin
          if (phase_end) begin
            tap_one_q        <= tap_term(inner_one_q);
            tap_lag_q        <= tap_term(inner_lag_q);
            one_sum_q        <= long_t'(gain_one_q) + long_t'(d_one_q);
            one_difference_q <= long_t'(gain_one_q) - long_t'(d_one_q);
            own_sum_q        <= long_t'(gain_lag_q) + long_t'(d_lag_q);
            own_difference_q <= long_t'(gain_lag_q) - long_t'(d_lag_q);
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
                  one_q[m][p] <= spread_part(
                      one_sum_q, exact_turn(one_difference_q, 0, first, p[0]), p[0]
                  );
                  one_tap_turn_q[m][p] <= spread_part(
                      long_t'(tap_one_q), exact_turn(long_t'(tap_one_q), 0, first, p[0]), p[0]
                  );
                end
                if (!odd(NUM_LANES, m + 1, int'(lag_q))) begin
                  own_q[m][p] <=
                      spread_part(own_sum_q, exact_turn(own_difference_q, 0, own, p[0]), p[0]);
                end
                if (!odd(NUM_LANES, m + 1, -1)) begin
                  dft_x_q[m][p] <= hold_held(
                      long_t'(dft_x_q[m][p]) + exact_turn(
                          long_t'(odd_x_q[m][0]), long_t'(odd_x_q[m][1]), back, p[0])
                  );
                  dft_one_q[m][p] <= hold_held(
                      long_t'(dft_one_q[m][p]) + exact_turn(
                          long_t'(odd_one_q[m][0]), long_t'(odd_one_q[m][1]), back, p[0])
                  );
                  dft_tap_q[m][p] <= hold_held(
                      long_t'(dft_tap_q[m][p]) + exact_turn(
                          long_t'(odd_tap_q[m][0]), long_t'(odd_tap_q[m][1]), back, p[0])
                  );
                end
              end
            end
            phase_q <= B_CHAIN;
          end
        end

        // Exact terms of the chains, leaving out i = 1
        B_CHAIN: begin
          for (int m = 0; m < NUM_MODES; m++) begin
            for (int p = 0; p < 2; p++) begin
              chain_gain_q[m][p] <= work_t'(chain_rest(
                  NUM_LANES, one_q[m][0], one_q[m][1], m + 1, int'(lag_q), p[0], 1'b0
              ));
              chain_x_q[m][p] <= work_t'(chain_rest(
                  NUM_LANES, dft_one_q[m][0], dft_one_q[m][1], m + 1, int'(lag_q), p[0], 1'b0
              ));
              chain_tap_q[m][p] <= work_t'(chain_rest(
                  NUM_LANES,
                  one_tap_turn_q[m][0],
                  one_tap_turn_q[m][1],
                  m + 1,
                  int'(lag_q),
                  p[0],
                  1'b0
              ));
            end
          end
          phase_q <= B_TURN_SECOND;
        end

        // Chains over i < m and the turn of the own tap term
        B_TURN_SECOND: begin
          if (phase_end) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              automatic logic [2:0] first = angle(NUM_LANES, m + 1, 1);
              automatic logic [2:0] own = angle(NUM_LANES, m + 1, int'(lag_q));
              for (int p = 0; p < 2; p++) begin
                if (!odd(NUM_LANES, m + 1, 1)) begin
                  chain_gain_q[m][p] <= work_t'(hold_held(
                      long_t'(chain_gain_q[m][p]) + exact_turn(
                          long_t'(one_q[m][0]), long_t'(one_q[m][1]), first, p[0])
                  ));
                  chain_x_q[m][p] <= work_t'(hold_held(
                      long_t'(chain_x_q[m][p]) + exact_turn(
                          long_t'(dft_one_q[m][0]), long_t'(dft_one_q[m][1]), first, p[0])
                  ));
                  chain_tap_q[m][p] <= work_t'(hold_held(
                      long_t'(chain_tap_q[m][p]) + exact_turn(
                          long_t'(one_tap_turn_q[m][0]), long_t'(one_tap_turn_q[m][1]), first, p[0])
                  ));
                end
                if (!odd(NUM_LANES, m + 1, int'(lag_q))) begin
                  own_tap_turn_q[m][p] <= spread_part(
                      long_t'(own_tap_q), exact_turn(long_t'(own_tap_q), 0, own, p[0]), p[0]);
                end
              end
            end
            phase_q <= B_SCALE;
          end
        end

        B_SCALE: if (phase_end) phase_q <= B_GATE;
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

      // Rounded products
      if (store_valid) begin
        automatic logic [MODE_W-1:0] m = store_job[JOB_W-1:SLOT_W];
        automatic logic [SLOT_W-1:0] slot = store_job[SLOT_W-1:0];
        automatic logic part = slot[0];
        case (store_phase)
          B_LAG: begin
            case (slot)
              4'd0: gain_one_q <= hold_held(long_t'(c_one_q) - rounded_q);
              4'd1: gain_lag_q <= hold_held(long_t'(c_lag_q) - rounded_q);
              4'd2: inner_one_q <= (long_t'(bend_one_q) <<< RHO_FRAC) - (rounded_q <<< 1);
              4'd3: inner_lag_q <= (long_t'(bend_lag_q) <<< RHO_FRAC) - (rounded_q <<< 1);
              default:
              spread_pass_q <= ((rounded_q <<< 1) + (long_t'(1) <<< (RHO_FRAC - 1)) >>> RHO_FRAC) <
                  spread_limit_q;
            endcase
          end
          B_TURN_FIRST: begin
            case (slot[3:1])
              3'd0: one_q[m][part] <= spread_part(one_sum_q, rounded_q, part);
              3'd1: own_q[m][part] <= spread_part(own_sum_q, rounded_q, part);
              3'd2: one_tap_turn_q[m][part] <= spread_part(long_t'(tap_one_q), rounded_q, part);
              3'd3: dft_x_q[m][part] <= hold_held(long_t'(dft_x_q[m][part]) + rounded_q);
              3'd4: dft_one_q[m][part] <= hold_held(long_t'(dft_one_q[m][part]) + rounded_q);
              3'd5: dft_tap_q[m][part] <= hold_held(long_t'(dft_tap_q[m][part]) + rounded_q);
              default: own_tap_q <= work_t'(rounded_q);
            endcase
          end
          B_TURN_SECOND: begin
            case (slot[3:1])
              3'd0:
              chain_gain_q[m][part] <= work_t'(hold_held(
                  rounded_q + long_t'(chain_gain_q[m][part])
              ));
              3'd1:
              chain_x_q[m][part] <= work_t'(hold_held(rounded_q + long_t'(chain_x_q[m][part])));
              3'd2:
              chain_tap_q[m][part] <= work_t'(hold_held(rounded_q + long_t'(chain_tap_q[m][part])));
              3'd3: own_tap_turn_q[m][part] <= spread_part(long_t'(own_tap_q), rounded_q, part);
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

      // Wide results
      if (wide_valid_q[WIDE_LATENCY-1]) begin
        automatic logic [MODE_W-1:0] m = wide_mode_q[WIDE_LATENCY-1];
        automatic long_t residual_term = long_t'(wide_result >>> RESIDUAL_SHIFT);
        case (wide_kind_q[WIDE_LATENCY-1])
          W_GATE: passed_q[m] <= !wide_result[WIDE_W-1] && (|wide_result[WIDE_W-2:GATE_BITS]);
          W_TOTAL: total_q[m] <= wide_result[GATE_W-1:0];
          W_RESIDUAL_RE: residual_q[m][0] <= hold_held(long_t'(measured_q[m][0]) - residual_term);
          W_RESIDUAL_IM: residual_q[m][1] <= hold_held(long_t'(measured_q[m][1]) - residual_term);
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
