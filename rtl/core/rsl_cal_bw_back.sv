// Back half of the bandwidth rule. After the front half has refreshed rho, the
// means and x_k(m) of one set, we form the lag terms, this lag's mode gains,
// the residual against the present taps and the sign products, and add them
// to the set's summed sums. A mode whose summed gain reaches the step bound
// gives the signs that step the taps. Products run one per cycle on the shared
// multiplier in phases over the modes, the wide sums run on the shared adder,
// and the wider local sums run in two halves with a registered carry.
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
  localparam int unsigned PREP_STEPS = NUM_LANES / 2;
  localparam int unsigned PREP_W = prep_width(NUM_LANES);
  localparam int unsigned MODE_W = mode_width(NUM_LANES);
  localparam int unsigned JOB_W = job_width(NUM_LANES);

  // Control
  phase_e phase_q;
  logic [LAG_W-1:0] lag_q;
  logic [PREP_W-1:0] prep_step_q;
  logic [EXACT_W-1:0] exact_step_q;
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
  work_t one_sum_q, one_difference_q, own_sum_q, own_difference_q;

  // Per mode values, complex as [re, im]
  work_t dft_x[NUM_MODES][2], dft_one[NUM_MODES][2], dft_tap[NUM_MODES][2];
  work_t odd_x[NUM_MODES][2], odd_one[NUM_MODES][2], odd_tap[NUM_MODES][2];
  held_t lag_term_1[NUM_MODES][2], lag_term_m[NUM_MODES][2], one_tap_turn[NUM_MODES][2];
  work_t own_tap;
  work_t chain_gain[NUM_MODES][2], chain_x[NUM_MODES][2], chain_tap[NUM_MODES][2];
  held_t own_tap_turn[NUM_MODES][2];
  work_t left_gain[NUM_MODES][2], left_x[NUM_MODES][2];
  held_t width[NUM_MODES][2];
  work_t measured[NUM_MODES][2], tap_difference[NUM_MODES][2];
  held_t combined[NUM_MODES][2];

  // Wide results
  held_t residual_q[NUM_MODES][2];
  logic [GATE_W-1:0] total_q[NUM_MODES];
  logic [NUM_MODES-1:0] passed_q;
  logic [GAIN_W-1:0] gain_sum_q[NUM_MODES];
  logic signed [SUM_W-1:0] numerator_q[NUM_MODES][2];

  // Step direction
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


  // Shared units
  logic signed [MULT_A_W-1:0] operand_a;
  held_t operand_b;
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
  assign arith.mult_a = operand_a;
  assign arith.mult_b = operand_b;
  assign product = arith.product;
  assign wide_result = $signed(arith.result);

  // Returning product
  logic [MODE_W-1:0] return_mode;
  logic [SLOT_W-1:0] return_slot;

  assign return_mode = return_job[JOB_W-1:SLOT_W];
  assign return_slot = return_job[SLOT_W-1:0];

  total_t rounded, addend, rounded_q, addend_q, term_q;
  logic subtract, subtract_q;

  rsl_cal_bw_operands #(
      .NUM_LANES(NUM_LANES)
  ) u_operands (
      .clk              (clk),
      .phase            (phase_q),
      .prep_step        (prep_step_q),
      .lag              (lag_q),
      .gate_parts       (gate_parts),
      .c0               (c0_q),
      .c_one            (c_one_q),
      .c_lag            (c_lag_q),
      .a_one            (a_one_q),
      .a_lag            (a_lag_q),
      .one_minus_rho    (one_minus_rho_q),
      .rho_one          (rho_one_q),
      .rho_lag          (rho_lag_q),
      .negative_bend_one(negative_bend_one_q),
      .negative_bend_lag(negative_bend_lag_q),
      .one_sum          (one_sum_q),
      .one_difference   (one_difference_q),
      .own_sum          (own_sum_q),
      .own_difference   (own_difference_q),
      .tap_one          (tap_one_q),
      .tap_lag          (tap_lag_q),
      .dft_x            (dft_x),
      .dft_one          (dft_one),
      .dft_tap          (dft_tap),
      .odd_x            (odd_x),
      .odd_one          (odd_one),
      .odd_tap          (odd_tap),
      .lag_term_1       (lag_term_1),
      .lag_term_m       (lag_term_m),
      .one_tap_turn     (one_tap_turn),
      .own_tap          (own_tap),
      .chain_gain       (chain_gain),
      .chain_x          (chain_x),
      .chain_tap        (chain_tap),
      .own_tap_turn     (own_tap_turn),
      .left_gain        (left_gain),
      .left_x           (left_x),
      .width            (width),
      .measured         (measured),
      .tap_difference   (tap_difference),
      .combined         (combined),
      .other_parts      (other_parts_q),
      .total            (total_q),
      .residual         (residual_q),
      .gain_sum         (gain_sum_q),
      .numerator        (numerator_q),
      .issue_phase      (issue_phase),
      .issue_job        (issue_job),
      .operand_a        (operand_a),
      .operand_b        (operand_b),
      .return_valid     (return_valid),
      .return_phase     (return_phase),
      .return_mode      (return_mode),
      .return_slot      (return_slot),
      .product          (product),
      .first            (first_q),
      .previous         (previous_q),
      .wide_operate     (wide_operate),
      .wide_base        (wide_base),
      .wide_x           (wide_x),
      .wide_y           (wide_y),
      .wide_negate_x    (wide_negate_x),
      .wide_negate_y    (wide_negate_y),
      .wide_kind        (wide_kind),
      .wide_mode        (wide_mode),
      .rounded          (rounded),
      .addend           (addend),
      .subtract         (subtract)
  );

  // The sum before a store is formed in two halves, and the high half takes the
  // low half's carry in the store cycle
  localparam int unsigned STORE_LOW_W = TOTAL_W / 2;

  logic [STORE_LOW_W:0] store_low_q;
  logic [TOTAL_W-STORE_LOW_W-1:0] store_high_q;
  total_t store_sum;
  held_t held;

  assign store_sum = {
    store_high_q + (TOTAL_W - STORE_LOW_W)'(store_low_q[STORE_LOW_W]), store_low_q[STORE_LOW_W-1:0]
  };
  assign held = hold_held(store_sum);

  rsl_cal_bw_turns #(
      .NUM_LANES(NUM_LANES)
  ) u_turns (
      .clk           (clk),
      .phase         (phase_q),
      .prep_step     (prep_step_q),
      .exact_step    (exact_step_q),
      .lag           (lag_q),
      .x_now         (x_now),
      .x_one         (x_one),
      .taps          (taps),
      .one_sum       (one_sum_q),
      .one_difference(one_difference_q),
      .own_sum       (own_sum_q),
      .own_difference(own_difference_q),
      .tap_one       (tap_one_q),
      .store_valid   (store_valid),
      .store_job     (store_job),
      .store_phase   (store_phase),
      .store_sum     (work_t'(store_sum)),
      .held          (held),
      .dft_x         (dft_x),
      .dft_one       (dft_one),
      .dft_tap       (dft_tap),
      .odd_x         (odd_x),
      .odd_one       (odd_one),
      .odd_tap       (odd_tap),
      .lag_term_1    (lag_term_1),
      .lag_term_m    (lag_term_m),
      .one_tap_turn  (one_tap_turn),
      .own_tap       (own_tap),
      .chain_gain    (chain_gain),
      .chain_x       (chain_x),
      .chain_tap     (chain_tap),
      .own_tap_turn  (own_tap_turn),
      .left_gain     (left_gain),
      .left_x        (left_x),
      .width         (width),
      .measured      (measured),
      .tap_difference(tap_difference),
      .combined      (combined)
  );

  // Sequencing, loads of the set values and the wide results
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_q       <= B_IDLE;
      lag_q         <= '0;
      prep_step_q   <= '0;
      exact_step_q  <= '0;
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
        wide_kind_q[i] <= WIDE_OTHERS;
      end
    end else begin
      done <= 1'b0;
      state_write <= 1'b0;

      // Pipelines. A subtracted product is inverted a cycle ahead of its sum,
      // so the carry chains start at flops.
      rounded_q <= rounded;
      addend_q <= addend;
      term_q <= subtract ? ~rounded : rounded;
      subtract_q <= subtract;
      store_low_q  <= {1'b0, addend_q[STORE_LOW_W-1:0]} + {1'b0, term_q[STORE_LOW_W-1:0]} +
          (STORE_LOW_W + 1)'(subtract_q);
      store_high_q <= addend_q[TOTAL_W-1:STORE_LOW_W] + term_q[TOTAL_W-1:STORE_LOW_W];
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
          exact_step_q <= '0;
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

        // Means and sums of the set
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
          prep_step_q <= prep_step_q + PREP_W'(1);
          if (prep_last) begin
            phase_q <= B_LAG;
          end
        end

        // Lag terms and the spread gate
        B_LAG: begin
          prep_step_q <= '0;
          if (phase_end) begin
            one_sum_q        <= work_t'(pair_sum(gain_one_q, d_one_q));
            one_difference_q <= work_t'(pair_difference(gain_one_q, d_one_q));
            own_sum_q        <= work_t'(pair_sum(gain_lag_q, d_lag_q));
            own_difference_q <= work_t'(pair_difference(gain_lag_q, d_lag_q));
            if (spread_pass_q) begin
              phase_q <= B_TURN_FIRST;
            end else begin
              gated   <= 1'b1;
              done    <= 1'b1;
              phase_q <= B_IDLE;
            end
          end
        end

        B_TURN_FIRST: if (phase_end) phase_q <= B_EXACT;
        B_EXACT: begin
          exact_step_q <= exact_step_q + EXACT_W'(1);
          if (exact_step_q == EXACT_W'(EXACT_STEPS - 1)) begin
            phase_q <= B_TURN_SECOND;
          end
        end
        B_TURN_SECOND: if (phase_end) phase_q <= B_SCALE;
        B_SCALE: if (phase_end) phase_q <= B_GATE;
        B_GATE: if (phase_end) phase_q <= B_TERMS;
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

      // Lag gains
      if (store_valid && store_phase == B_LAG) begin
        case (store_job[SLOT_W-1:0])
          4'd0: gain_one_q <= held;
          4'd1: gain_lag_q <= held;
          default: ;
        endcase
      end

      // Wide results
      if (wide_valid_q[WIDE_LATENCY-1]) begin
        automatic logic [MODE_W-1:0] m = wide_mode_q[WIDE_LATENCY-1];
        automatic held_t residual = hold_held(total_t'(wide_result >>> RESIDUAL_SHIFT));
        automatic held_t tap_term = hold_held(total_t'(wide_result >>> TAP_SHIFT));
        case (wide_kind_q[WIDE_LATENCY-1])
          WIDE_OTHERS: other_parts_q[m] <= wide_result[GATE_W:0];
          WIDE_TAP_ONE: tap_one_q <= tap_term;
          WIDE_TAP_LAG: tap_lag_q <= tap_term;
          WIDE_GATE: passed_q[m] <= !wide_result[WIDE_W-1] && (|wide_result[WIDE_W-2:GATE_BITS]);
          WIDE_TOTAL: total_q[m] <= wide_result[GATE_W-1:0];
          WIDE_RESIDUAL_RE: residual_q[m][0] <= residual;
          WIDE_RESIDUAL_IM: residual_q[m][1] <= residual;
          WIDE_GAIN: gain_sum_q[m] <= wide_result[GAIN_W-1:0];
          WIDE_SUM_RE: numerator_q[m][0] <= hold_sum(wide_result);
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
