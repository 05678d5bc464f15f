// Per mode registers of the bandwidth rule's back half. While the back half
// loads, we sum the DFT halves of x, x one window back and the taps over two
// sub-ADCs a cycle. After the first turn phase a small accumulator per mode and
// part forms the exact turns and the chains, one sum after another, and every
// product stored by the shared units lands here except the two lag gains.
module rsl_cal_bw_turns
  import rsl_pkg::TAP_W;
  import rsl_bw_pkg::*;
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned NUM_MODES = NUM_LANES / 2,
    localparam int unsigned MODE_W    = mode_width(NUM_LANES),
    localparam int unsigned JOB_W     = job_width(NUM_LANES),
    localparam int unsigned PREP_W    = prep_width(NUM_LANES)
) (
    input logic clk,

    // Sequencing
    input phase_e               phase,
    input logic   [ PREP_W-1:0] prep_step,
    input logic   [EXACT_W-1:0] exact_step,
    input logic   [  LAG_W-1:0] lag,

    // Sub-ADC values of the set
    input x_t   [NUM_LANES-1:0]            x_now,
    input x_t   [NUM_LANES-1:0]            x_one,
    input logic [NUM_LANES-1:0][TAP_W-1:0] taps,

    // Lag terms
    input work_t one_sum,
    input work_t one_difference,
    input work_t own_sum,
    input work_t own_difference,
    input held_t tap_one,

    // Stored product
    input logic               store_valid,
    input logic   [JOB_W-1:0] store_job,
    input phase_e             store_phase,
    input work_t              store_sum,
    input held_t              held,

    // Per mode values, complex as [re, im]
    output work_t dft_x         [NUM_MODES][2],
    output work_t dft_one       [NUM_MODES][2],
    output work_t dft_tap       [NUM_MODES][2],
    output work_t odd_x         [NUM_MODES][2],
    output work_t odd_one       [NUM_MODES][2],
    output work_t odd_tap       [NUM_MODES][2],
    output held_t lag_term_1    [NUM_MODES][2],
    output held_t lag_term_m    [NUM_MODES][2],
    output held_t one_tap_turn  [NUM_MODES][2],
    output work_t own_tap,
    output work_t chain_gain    [NUM_MODES][2],
    output work_t chain_x       [NUM_MODES][2],
    output work_t chain_tap     [NUM_MODES][2],
    output held_t own_tap_turn  [NUM_MODES][2],
    output work_t left_gain     [NUM_MODES][2],
    output work_t left_x        [NUM_MODES][2],
    output held_t width         [NUM_MODES][2],
    output work_t measured      [NUM_MODES][2],
    output work_t tap_difference[NUM_MODES][2],
    output held_t combined      [NUM_MODES][2]
);

  // Per mode registers
  work_t dft_x_q[NUM_MODES][2];
  work_t dft_one_q[NUM_MODES][2];
  work_t dft_tap_q[NUM_MODES][2];
  work_t odd_x_q[NUM_MODES][2];
  work_t odd_one_q[NUM_MODES][2];
  work_t odd_tap_q[NUM_MODES][2];
  held_t lag_term_1_q[NUM_MODES][2];
  held_t lag_term_m_q[NUM_MODES][2];
  held_t one_tap_turn_q[NUM_MODES][2];
  work_t own_tap_q;
  work_t chain_gain_q[NUM_MODES][2];
  work_t chain_x_q[NUM_MODES][2];
  work_t chain_tap_q[NUM_MODES][2];
  held_t own_tap_turn_q[NUM_MODES][2];
  work_t left_gain_q[NUM_MODES][2];
  work_t left_x_q[NUM_MODES][2];
  held_t width_q[NUM_MODES][2];
  work_t measured_q[NUM_MODES][2];
  work_t tap_difference_q[NUM_MODES][2];
  held_t combined_q[NUM_MODES][2];

  // The term that turns part of (re, im) by an even eighth adds, inverted with a
  // carry in when it is negative, and zero where the sum has no such term
  function automatic logic [WORK_W:0] turn_term(work_t re, work_t im, logic [2:0] eighth,
                                                logic part, logic present);
    work_t picked;
    logic  negative;
    picked   = pick_im(eighth, part) ? im : re;
    negative = pick_negative(eighth, part);
    if (!present) return '0;
    return {negative, negative ? ~picked : picked};
  endfunction

  // DFT half-sums
  work_t x_pick_q[2], one_pick_q[2], tap_pick_q[2];
  logic [NUM_MODES-1:0][1:0] prep_take_q, prep_negative_q;
  logic [NUM_MODES-1:0][1:0] dft_x_carry_q, dft_one_carry_q, dft_tap_carry_q;
  logic [NUM_MODES-1:0][1:0] odd_x_carry_q, odd_one_carry_q, odd_tap_carry_q;

  // A picked sub-ADC value, or its inverse with a carry in, or zero
  function automatic logic [WORK_W:0] prep_term(work_t value, logic take, logic negative);
    work_t picked;
    picked = {WORK_W{take}} & (value ^ {WORK_W{negative}});
    return {take && negative, picked};
  endfunction

  // One step of a half-sum
  function automatic logic [WORK_W:0] prep_add(work_t base, logic base_carry, work_t value,
                                               logic take, logic negative);
    logic [WORK_W:0] term;
    term = prep_term(value, take, negative);
    return limb_add(base, term[WORK_W-1:0], term[WORK_W], base_carry);
  endfunction

  // Exact sums
  exact_e exact_sum, copy_sum;
  logic [1:0] exact_position;
  logic exact_load, exact_add;
  work_t exact_q[NUM_MODES][2];
  logic [NUM_MODES-1:0][1:0] exact_carry_q;
  work_t exact_term_q[NUM_MODES][2];
  logic [NUM_MODES-1:0][1:0] exact_term_carry_q;
  logic [NUM_MODES-1:0] own_exact;

  // The sum running at a step, the step's place in it, and the sum copied out
  always_comb begin
    exact_sum = X_NONE;
    exact_position = '0;
    copy_sum = X_NONE;
    if (phase == B_EXACT) begin
      for (int unsigned i = 0; i < NUM_EXACT; i++) begin
        if (int'(exact_step) >= exact_start(i) && int'(exact_step) < exact_start(i + 1)) begin
          exact_sum = exact_e'(i);
          exact_position = 2'(int'(exact_step) - exact_start(i));
        end
        if (int'(exact_step) == exact_start(i + 1)) begin
          copy_sum = exact_e'(i);
        end
      end
    end
  end

  assign exact_load = exact_sum != X_NONE && exact_position == '0;
  assign exact_add  = exact_sum != X_NONE && exact_position != '0;

  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      own_exact[m] = !odd(NUM_LANES, m + 1, int'(lag));
    end
  end

  // Base of a sum
  function automatic work_t exact_base(
      exact_e sum, work_t dft_x_value, work_t dft_one_value, work_t dft_tap_value,
      held_t lag_term_value, held_t one_tap_value, work_t one_sum_value, work_t tap_one_value,
      work_t own_sum_value, work_t own_tap_value, logic part);
    case (sum)
      X_DFT_X: return dft_x_value;
      X_DFT_ONE: return dft_one_value;
      X_DFT_TAP: return dft_tap_value;
      X_LAG_ONE: return part ? '0 : one_sum_value;
      X_TAP_ONE: return part ? '0 : tap_one_value;
      X_LAG_OWN: return part ? '0 : own_sum_value;
      X_TAP_OWN: return part ? '0 : own_tap_value;
      X_CHAIN_GAIN: return work_t'(lag_term_value);
      X_CHAIN_X: return dft_one_value;
      default: return work_t'(one_tap_value);
    endcase
  endfunction

  // Half-sums, exact turns and stored products
  always_ff @(posedge clk) begin
    case (phase)
      // DFT half-sums over two sub-ADCs a cycle, a cycle after their pick. We decode the turn
      // of each part at the pick, so that only the limb adders sit in the accumulate.
      B_PREP: begin
        for (int m = 0; m < NUM_MODES; m++) begin
          automatic logic [2:0] prep_eighth = angle(NUM_LANES, m + 1, -2 * int'(prep_step));
          for (int p = 0; p < 2; p++) begin
            prep_take_q[m][p]     <= !pick_im(prep_eighth, p[0]);
            prep_negative_q[m][p] <= pick_negative(prep_eighth, p[0]);
          end
        end
        for (int h = 0; h < 2; h++) begin
          automatic int k = 2 * int'(prep_step) + h;
          if (k < NUM_LANES) begin
            x_pick_q[h]   <= work_t'($signed(x_now[k]));
            one_pick_q[h] <= work_t'($signed(x_one[k]));
            tap_pick_q[h] <= work_t'($signed(taps[k])) <<< TAP_DFT_FRAC;
          end
        end
        for (int m = 0; m < NUM_MODES; m++) begin
          for (int p = 0; p < 2; p++) begin
            if (prep_step == '0) begin
              dft_x_q[m][p]         <= '0;
              dft_one_q[m][p]       <= '0;
              dft_tap_q[m][p]       <= '0;
              odd_x_q[m][p]         <= '0;
              odd_one_q[m][p]       <= '0;
              odd_tap_q[m][p]       <= '0;
              dft_x_carry_q[m][p]   <= 1'b0;
              dft_one_carry_q[m][p] <= 1'b0;
              dft_tap_carry_q[m][p] <= 1'b0;
              odd_x_carry_q[m][p]   <= 1'b0;
              odd_one_carry_q[m][p] <= 1'b0;
              odd_tap_carry_q[m][p] <= 1'b0;
            end else begin
              {dft_x_carry_q[m][p], dft_x_q[m][p]} <= prep_add(
                  dft_x_q[m][p],
                  dft_x_carry_q[m][p],
                  x_pick_q[0],
                  prep_take_q[m][p],
                  prep_negative_q[m][p]
              );
              {dft_one_carry_q[m][p], dft_one_q[m][p]} <= prep_add(
                  dft_one_q[m][p],
                  dft_one_carry_q[m][p],
                  one_pick_q[0],
                  prep_take_q[m][p],
                  prep_negative_q[m][p]
              );
              {dft_tap_carry_q[m][p], dft_tap_q[m][p]} <= prep_add(
                  dft_tap_q[m][p],
                  dft_tap_carry_q[m][p],
                  tap_pick_q[0],
                  prep_take_q[m][p],
                  prep_negative_q[m][p]
              );
              {odd_x_carry_q[m][p], odd_x_q[m][p]} <= prep_add(
                  odd_x_q[m][p],
                  odd_x_carry_q[m][p],
                  x_pick_q[1],
                  prep_take_q[m][p],
                  prep_negative_q[m][p]
              );
              {odd_one_carry_q[m][p], odd_one_q[m][p]} <= prep_add(
                  odd_one_q[m][p],
                  odd_one_carry_q[m][p],
                  one_pick_q[1],
                  prep_take_q[m][p],
                  prep_negative_q[m][p]
              );
              {odd_tap_carry_q[m][p], odd_tap_q[m][p]} <= prep_add(
                  odd_tap_q[m][p],
                  odd_tap_carry_q[m][p],
                  tap_pick_q[1],
                  prep_take_q[m][p],
                  prep_negative_q[m][p]
              );
            end
          end
        end
      end

      // The half-sums take their last carries and are held once, in the first cycle of the
      // lag terms
      B_LAG: begin
        if (prep_step != '0) begin
          for (int m = 0; m < NUM_MODES; m++) begin
            for (int p = 0; p < 2; p++) begin
              dft_x_q[m][p] <= work_t'(hold_held(
                  total_t'(resolve(dft_x_q[m][p], dft_x_carry_q[m][p]))
              ));
              dft_one_q[m][p] <= work_t'(hold_held(
                  total_t'(resolve(dft_one_q[m][p], dft_one_carry_q[m][p]))
              ));
              dft_tap_q[m][p] <= work_t'(hold_held(
                  total_t'(resolve(dft_tap_q[m][p], dft_tap_carry_q[m][p]))
              ));
              odd_x_q[m][p] <= work_t'(hold_held(
                  total_t'(resolve(odd_x_q[m][p], odd_x_carry_q[m][p]))
              ));
              odd_one_q[m][p] <= work_t'(hold_held(
                  total_t'(resolve(odd_one_q[m][p], odd_one_carry_q[m][p]))
              ));
              odd_tap_q[m][p] <= work_t'(hold_held(
                  total_t'(resolve(odd_tap_q[m][p], odd_tap_carry_q[m][p]))
              ));
            end
          end
        end
      end

      // Exact sums. The term of each add is formed a cycle ahead, so the accumulate starts at
      // flops. A sum whose mode and part turn by an odd eighth was stored by a product and is
      // not copied out. A chain is held at the copy unless its i = 1 term is still to come.
      B_EXACT: begin
        for (int m = 0; m < NUM_MODES; m++) begin
          automatic logic [2:0] back_eighth = angle(NUM_LANES, m + 1, -1);
          automatic logic [2:0] first_eighth = angle(NUM_LANES, m + 1, 1);
          automatic logic [2:0] own_eighth = angle(NUM_LANES, m + 1, int'(lag));
          for (int p = 0; p < 2; p++) begin
            automatic logic [WORK_W:0] term = '0;
            automatic work_t resolved = resolve(exact_q[m][p], exact_carry_q[m][p]);
            automatic held_t resolved_held = hold_held(total_t'(resolved));

            // Term of the next add
            case (exact_sum)
              X_DFT_X: term = turn_term(odd_x_q[m][0], odd_x_q[m][1], back_eighth, p[0], 1'b1);
              X_DFT_ONE:
              term = turn_term(odd_one_q[m][0], odd_one_q[m][1], back_eighth, p[0], 1'b1);
              X_DFT_TAP:
              term = turn_term(odd_tap_q[m][0], odd_tap_q[m][1], back_eighth, p[0], 1'b1);
              X_LAG_ONE: term = turn_term(one_difference, '0, first_eighth, p[0], 1'b1);
              X_TAP_ONE: term = turn_term(work_t'(tap_one), '0, first_eighth, p[0], 1'b1);
              X_LAG_OWN: term = turn_term(own_difference, '0, own_eighth, p[0], 1'b1);
              X_TAP_OWN: term = turn_term(own_tap_q, '0, own_eighth, p[0], 1'b1);
              X_CHAIN_GAIN, X_CHAIN_X, X_CHAIN_TAP: begin
                // Terms i = 2, 3 and 1 of the chain, in that order
                automatic
                int unsigned
                power = exact_position == 2'd0 ? 2 : (exact_position == 2'd1 ? 3 : 1);
                automatic
                logic
                present = !odd(
                    NUM_LANES, m + 1, int'(power)
                ) && (power == 1 || int'(lag) > int'(power));
                automatic logic [2:0] chain_eighth = angle(NUM_LANES, m + 1, int'(power));
                case (exact_sum)
                  X_CHAIN_GAIN:
                  term = turn_term(
                    work_t'(lag_term_1_q[m][0]),
                    work_t'(lag_term_1_q[m][1]),
                    chain_eighth,
                    p[0],
                    present
                  );
                  X_CHAIN_X:
                  term = turn_term(dft_one_q[m][0], dft_one_q[m][1], chain_eighth, p[0], present);
                  default:
                  term = turn_term(
                    work_t'(one_tap_turn_q[m][0]),
                    work_t'(one_tap_turn_q[m][1]),
                    chain_eighth,
                    p[0],
                    present
                  );
                endcase
              end
              default: ;
            endcase
            if (int'(exact_position) == exact_terms(int'(exact_sum))) begin
              term = '0;
            end
            {exact_term_carry_q[m][p], exact_term_q[m][p]} <= term;

            // Load or add
            if (exact_load) begin
              exact_q[m][p] <= exact_base(
                  exact_sum,
                  dft_x_q[m][p],
                  dft_one_q[m][p],
                  dft_tap_q[m][p],
                  lag_term_1_q[m][p],
                  one_tap_turn_q[m][p],
                  one_sum,
                  work_t'(tap_one),
                  own_sum,
                  own_tap_q,
                  p[0]
              );
              exact_carry_q[m][p] <= 1'b0;
            end else if (exact_add) begin
              {exact_carry_q[m][p], exact_q[m][p]} <= limb_add(
                  exact_q[m][p], exact_term_q[m][p], exact_term_carry_q[m][p], exact_carry_q[m][p]);
            end

            // Copy out
            case (copy_sum)
              X_DFT_X: if (!odd(NUM_LANES, m + 1, -1)) dft_x_q[m][p] <= work_t'(resolved_held);
              X_DFT_ONE: if (!odd(NUM_LANES, m + 1, -1)) dft_one_q[m][p] <= work_t'(resolved_held);
              X_DFT_TAP: if (!odd(NUM_LANES, m + 1, -1)) dft_tap_q[m][p] <= work_t'(resolved_held);
              X_LAG_ONE: if (!odd(NUM_LANES, m + 1, 1)) lag_term_1_q[m][p] <= resolved_held;
              X_TAP_ONE: if (!odd(NUM_LANES, m + 1, 1)) one_tap_turn_q[m][p] <= resolved_held;
              X_LAG_OWN: if (own_exact[m]) lag_term_m_q[m][p] <= resolved_held;
              X_TAP_OWN: if (own_exact[m]) own_tap_turn_q[m][p] <= resolved_held;
              X_CHAIN_GAIN:
              chain_gain_q[m][p] <= odd(NUM_LANES, m + 1, 1) ? resolved : work_t'(resolved_held);
              X_CHAIN_X:
              chain_x_q[m][p] <= odd(NUM_LANES, m + 1, 1) ? resolved : work_t'(resolved_held);
              X_CHAIN_TAP:
              chain_tap_q[m][p] <= odd(NUM_LANES, m + 1, 1) ? resolved : work_t'(resolved_held);
              default: ;
            endcase
          end
        end
      end
      default: ;
    endcase

    // Stored products
    if (store_valid) begin
      automatic logic [MODE_W-1:0] m = store_job[JOB_W-1:SLOT_W];
      automatic logic [SLOT_W-1:0] slot = store_job[SLOT_W-1:0];
      automatic logic part = slot[0];
      case (store_phase)
        B_TURN_FIRST: begin
          case (slot[3:1])
            3'd0: lag_term_1_q[m][part] <= held;
            3'd1: lag_term_m_q[m][part] <= held;
            3'd2: one_tap_turn_q[m][part] <= held;
            3'd3: dft_x_q[m][part] <= work_t'(held);
            3'd4: dft_one_q[m][part] <= work_t'(held);
            3'd5: dft_tap_q[m][part] <= work_t'(held);
            default: own_tap_q <= work_t'(store_sum);
          endcase
        end
        B_TURN_SECOND: begin
          case (slot[3:1])
            3'd0: chain_gain_q[m][part] <= work_t'(held);
            3'd1: chain_x_q[m][part] <= work_t'(held);
            3'd2: chain_tap_q[m][part] <= work_t'(held);
            3'd3: own_tap_turn_q[m][part] <= held;
            3'd4: left_gain_q[m][part] <= work_t'(store_sum);
            default: left_x_q[m][part] <= work_t'(store_sum);
          endcase
        end
        B_SCALE: begin
          case (slot[2:1])
            2'd0: width_q[m][part] <= held;
            2'd1: measured_q[m][part] <= work_t'(store_sum);
            default: tap_difference_q[m][part] <= work_t'(store_sum);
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
  end

  // Outputs
  assign dft_x = dft_x_q;
  assign dft_one = dft_one_q;
  assign dft_tap = dft_tap_q;
  assign odd_x = odd_x_q;
  assign odd_one = odd_one_q;
  assign odd_tap = odd_tap_q;
  assign lag_term_1 = lag_term_1_q;
  assign lag_term_m = lag_term_m_q;
  assign one_tap_turn = one_tap_turn_q;
  assign own_tap = own_tap_q;
  assign chain_gain = chain_gain_q;
  assign chain_x = chain_x_q;
  assign chain_tap = chain_tap_q;
  assign own_tap_turn = own_tap_turn_q;
  assign left_gain = left_gain_q;
  assign left_x = left_x_q;
  assign width = width_q;
  assign measured = measured_q;
  assign tap_difference = tap_difference_q;
  assign combined = combined_q;

endmodule
