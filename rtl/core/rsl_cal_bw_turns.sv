// Per mode registers of the bandwidth rule's back half. While the back half
// loads, we sum the DFT halves of x, x one window back and the taps over two
// sub-ADCs a cycle. At the end of the turn phases we apply the exact turns and
// build the chains, and every product stored by the shared units lands here
// except the two lag gains.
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
    input logic rst_n,
    input logic clear,

    // Sequencing
    input phase_e              phase,
    input logic   [PREP_W-1:0] prep_step,
    input logic   [       1:0] chain_step,
    input logic   [ LAG_W-1:0] lag,
    input logic                phase_end,

    // Sub-ADC values of the set
    input x_t   [NUM_LANES-1:0]            x_now,
    input x_t   [NUM_LANES-1:0]            x_one,
    input logic [NUM_LANES-1:0][TAP_W-1:0] taps,

    // Lag terms
    input total_t one_sum,
    input total_t one_difference,
    input total_t own_sum,
    input total_t own_difference,
    input held_t  tap_one,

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

  // Prep picks and chain controls
  total_t x_pick_q[2], one_pick_q[2], tap_pick_q[2];
  total_t x_negated_q[2], one_negated_q[2], tap_negated_q[2];
  logic [NUM_MODES-1:0][1:0] prep_add_q, prep_subtract_q;
  logic [NUM_MODES-1:0] chain_load_q, chain_add_q;
  logic [NUM_MODES-1:0][1:0] chain_im_q, chain_negative_q;
  logic chain_hold_q;

  // base plus re or im, with the pick and sign registered ahead
  function automatic total_t turn_pick(total_t base, total_t re, total_t im, logic take_im,
                                       logic negative);
    total_t picked;
    picked = take_im ? im : re;
    return negative ? base - picked : base + picked;
  endfunction

  // base plus the value, its negated copy or zero, as one plain add
  function automatic work_t prep_pick(work_t base, total_t value, total_t negated, logic add,
                                      logic subtract);
    total_t picked;
    picked = ({TOTAL_W{add}} & value) | ({TOTAL_W{subtract}} & negated);
    return work_t'(total_t'(base) + picked);
  endfunction

  // Half-sums, exact turns and stored products
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      chain_load_q <= '0;
      chain_add_q  <= '0;
      chain_hold_q <= 1'b0;
    end else begin
      chain_load_q <= '0;
      chain_add_q  <= '0;
      chain_hold_q <= 1'b0;

      case (phase)
        // DFT half-sums over two sub-ADCs a cycle, a cycle after their pick. We decode the turn
        // of each part and negate the picks at the load, to keep the sign select out of the
        // accumulate, which sits close to the clock period.
        B_PREP: begin
          for (int m = 0; m < NUM_MODES; m++) begin
            automatic logic [2:0] prep_eighth = angle(NUM_LANES, m + 1, -2 * int'(prep_step));
            for (int p = 0; p < 2; p++) begin
              automatic logic take_re = !pick_im(prep_eighth, p[0]);
              automatic logic negative = pick_negative(prep_eighth, p[0]);
              prep_add_q[m][p]      <= take_re && !negative;
              prep_subtract_q[m][p] <= take_re && negative;
            end
          end
          for (int h = 0; h < 2; h++) begin
            automatic int k = 2 * int'(prep_step) + h;
            if (k < NUM_LANES) begin
              x_pick_q[h]      <= total_t'($signed(x_now[k]));
              one_pick_q[h]    <= total_t'($signed(x_one[k]));
              tap_pick_q[h]    <= total_t'($signed(taps[k])) <<< TAP_DFT_FRAC;
              x_negated_q[h]   <= -total_t'($signed(x_now[k]));
              one_negated_q[h] <= -total_t'($signed(x_one[k]));
              tap_negated_q[h] <= -(total_t'($signed(taps[k])) <<< TAP_DFT_FRAC);
            end
          end
          for (int m = 0; m < NUM_MODES; m++) begin
            for (int p = 0; p < 2; p++) begin
              if (prep_step == '0) begin
                dft_x_q[m][p]   <= '0;
                dft_one_q[m][p] <= '0;
                dft_tap_q[m][p] <= '0;
                odd_x_q[m][p]   <= '0;
                odd_one_q[m][p] <= '0;
                odd_tap_q[m][p] <= '0;
              end else begin
                dft_x_q[m][p] <= prep_pick(
                    dft_x_q[m][p],
                    x_pick_q[0],
                    x_negated_q[0],
                    prep_add_q[m][p],
                    prep_subtract_q[m][p]
                );
                dft_one_q[m][p] <= prep_pick(
                    dft_one_q[m][p],
                    one_pick_q[0],
                    one_negated_q[0],
                    prep_add_q[m][p],
                    prep_subtract_q[m][p]
                );
                dft_tap_q[m][p] <= prep_pick(
                    dft_tap_q[m][p],
                    tap_pick_q[0],
                    tap_negated_q[0],
                    prep_add_q[m][p],
                    prep_subtract_q[m][p]
                );
                odd_x_q[m][p] <= prep_pick(
                    odd_x_q[m][p],
                    x_pick_q[1],
                    x_negated_q[1],
                    prep_add_q[m][p],
                    prep_subtract_q[m][p]
                );
                odd_one_q[m][p] <= prep_pick(
                    odd_one_q[m][p],
                    one_pick_q[1],
                    one_negated_q[1],
                    prep_add_q[m][p],
                    prep_subtract_q[m][p]
                );
                odd_tap_q[m][p] <= prep_pick(
                    odd_tap_q[m][p],
                    tap_pick_q[1],
                    tap_negated_q[1],
                    prep_add_q[m][p],
                    prep_subtract_q[m][p]
                );
              end
            end
          end
        end

        // The half-sums are held once, in the first cycle of the lag terms
        B_LAG: begin
          if (prep_step != '0) begin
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
        end

        // Turns with z, z^m and z^-1
        B_TURN_FIRST: begin
          if (phase_end) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              automatic logic [2:0] first_eighth = angle(NUM_LANES, m + 1, 1);
              automatic logic [2:0] own_eighth = angle(NUM_LANES, m + 1, int'(lag));
              automatic logic [2:0] back_eighth = angle(NUM_LANES, m + 1, -1);
              for (int p = 0; p < 2; p++) begin
                if (!odd(NUM_LANES, m + 1, 1)) begin
                  lag_term_1_q[m][p] <= hold_held(
                      turn_add(p == 0 ? one_sum : '0, one_difference, '0, first_eighth, p[0])
                  );
                  one_tap_turn_q[m][p] <= hold_held(
                      turn_add(
                          p == 0 ? total_t'(tap_one) : '0,
                          total_t'(tap_one),
                          '0,
                          first_eighth,
                          p[0])
                  );
                end
                if (!odd(NUM_LANES, m + 1, int'(lag))) begin
                  lag_term_m_q[m][p] <= hold_held(
                      turn_add(p == 0 ? own_sum : '0, own_difference, '0, own_eighth, p[0]));
                end
                if (!odd(NUM_LANES, m + 1, -1)) begin
                  dft_x_q[m][p] <= work_t'(hold_held(
                      turn_add(
                          total_t'(dft_x_q[m][p]),
                          total_t'(odd_x_q[m][0]),
                          total_t'(odd_x_q[m][1]),
                          back_eighth,
                          p[0])
                  ));
                  dft_one_q[m][p] <= work_t'(hold_held(
                      turn_add(
                          total_t'(dft_one_q[m][p]),
                          total_t'(odd_one_q[m][0]),
                          total_t'(odd_one_q[m][1]),
                          back_eighth,
                          p[0])
                  ));
                  dft_tap_q[m][p] <= work_t'(hold_held(
                      turn_add(
                          total_t'(dft_tap_q[m][p]),
                          total_t'(odd_tap_q[m][0]),
                          total_t'(odd_tap_q[m][1]),
                          back_eighth,
                          p[0])
                  ));
                end
              end
            end
            chain_load_q <= '1;
          end
        end

        // Exact terms of the chains: the value, then i = 2 and i = 3, leaving i = 1 to the next phase.
        // The step counter would fan out to every chain bit, so its decode is registered a cycle
        // ahead as the load and add enables and the turn picks of each mode.
        B_CHAIN: begin
          for (int m = 0; m < NUM_MODES; m++) begin
            automatic logic [2:0] next_eighth = angle(NUM_LANES, m + 1, chain_step == '0 ? 2 : 3);
            chain_add_q[m] <= chain_step != 2'd2 && int'(lag) > int'(chain_step) + 2;
            for (int p = 0; p < 2; p++) begin
              chain_im_q[m][p]       <= pick_im(next_eighth, p[0]);
              chain_negative_q[m][p] <= pick_negative(next_eighth, p[0]);
              if (chain_load_q[m]) begin
                chain_gain_q[m][p] <= work_t'(lag_term_1_q[m][p]);
                chain_x_q[m][p]    <= work_t'(dft_one_q[m][p]);
                chain_tap_q[m][p]  <= work_t'(one_tap_turn_q[m][p]);
              end else if (chain_add_q[m]) begin
                chain_gain_q[m][p] <= work_t'(turn_pick(
                    total_t'(chain_gain_q[m][p]),
                    total_t'(lag_term_1_q[m][0]),
                    total_t'(lag_term_1_q[m][1]),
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
        end

        // Chain terms at i = 1 and the turn of the lag_term_m_q tap term
        B_TURN_SECOND: begin
          if (phase_end) begin
            for (int m = 0; m < NUM_MODES; m++) begin
              automatic logic [2:0] first_eighth = angle(NUM_LANES, m + 1, 1);
              automatic logic [2:0] own_eighth = angle(NUM_LANES, m + 1, int'(lag));
              for (int p = 0; p < 2; p++) begin
                if (!odd(NUM_LANES, m + 1, 1)) begin
                  chain_gain_q[m][p] <= work_t'(turn_add(
                      total_t'(chain_gain_q[m][p]),
                      total_t'(lag_term_1_q[m][0]),
                      total_t'(lag_term_1_q[m][1]),
                      first_eighth,
                      p[0]
                  ));
                  chain_x_q[m][p] <= work_t'(turn_add(
                      total_t'(chain_x_q[m][p]),
                      total_t'(dft_one_q[m][0]),
                      total_t'(dft_one_q[m][1]),
                      first_eighth,
                      p[0]
                  ));
                  chain_tap_q[m][p] <= work_t'(turn_add(
                      total_t'(chain_tap_q[m][p]),
                      total_t'(one_tap_turn_q[m][0]),
                      total_t'(one_tap_turn_q[m][1]),
                      first_eighth,
                      p[0]
                  ));
                end
                if (!odd(NUM_LANES, m + 1, int'(lag))) begin
                  own_tap_turn_q[m][p] <= hold_held(
                      turn_add(
                          p == 0 ? total_t'(own_tap_q) : '0,
                          total_t'(own_tap_q),
                          '0,
                          own_eighth,
                          p[0])
                  );
                end
              end
            end
            chain_hold_q <= 1'b1;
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
