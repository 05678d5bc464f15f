// Drift test of one calibration group, run after every squares window. For each
// reference set it forms M_k = 1025 SUM_k - 2 RAMP_k from the lane accumulators, then
// E = sum |Lr * M_k - sum M_j| and Q = sum SQ_k, and flags the set when Q is above the
// floor and lead8(E)^2 > lead8(Q) << (w + 3 log2 Lr - 8 + (w - 10) / 2). Two serial
// passes read one sub-ADC per cycle, the first for sum M and Q and the second for E.
module rsl_stats_drift #(
    parameter  int unsigned NUM_LANES  = 8,
    parameter  int unsigned SUM_W      = 38,
    parameter  int unsigned RAMP_W     = 44,
    parameter  int unsigned SQ_W       = 52,
    localparam int unsigned NUM_SUBADC = 2 * NUM_LANES
) (
    input logic clk,
    input logic rst_n,

    // One evaluation per start, with the window's length and pairing
    input logic       start,
    input logic       pair_mode,
    input logic [3:0] window_log2_m10,

    // Lane accumulators, stable from the end of the window until the next start
    input logic [NUM_SUBADC-1:0][ SUM_W-1:0] lane_sum,
    input logic [NUM_SUBADC-1:0][RAMP_W-1:0] lane_ramp,
    input logic [NUM_SUBADC-1:0][  SQ_W-1:0] lane_sq,

    // Flags per reference set, valid while busy is low
    output logic       busy,
    output logic [1:0] drift
);

  localparam int unsigned SUBADC_W = $clog2(NUM_SUBADC);
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam int unsigned COUNT_W = SUBADC_W + 4;

  // M_k is below 2^41.4 in magnitude, so the terms that form it can be kept modulo
  // 2^MOMENT_W. Lr * M_k and sum M_j are below 2^45.4, E / 2 below 2^49.4.
  localparam int unsigned TAPER_LOG2 = 10;
  localparam int unsigned MOMENT_W = 44;
  localparam int unsigned MEAN_W = 47;
  localparam int unsigned DEVIATION_W = 48;
  localparam int unsigned SPREAD_W = 51;
  localparam int unsigned POWER_W = SQ_W + 5;
  localparam int unsigned LENGTH_W = 7;
  localparam int unsigned LEAD_BITS = 8;
  localparam int unsigned DRIFT_LOG2 = 28;
  localparam int unsigned DRIFT_FLOOR_LOG2 = 18;

  // Cycles from the last read until the pass totals are exact
  localparam int unsigned PASS_TAIL = 10;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_MEAN,
    PH_SPREAD,
    PH_TEST,
    PH_NEXT
  } phase_e;

  phase_e                phase_q;
  logic   [ COUNT_W-1:0] count_q;
  logic                  set_q;
  logic                  pair_q;
  logic   [         4:0] log2n_q;
  logic   [         1:0] drift_q;
  logic                  done_q;

  // Observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic                  done;
  // verilator lint_on UNUSEDSIGNAL

  // Set geometry
  logic   [  SUBADC_W:0] members;
  logic   [SUBADC_W-1:0] first_member;
  logic   [         2:0] set_bits;
  logic                  pass_read;
  logic                  pass_end;
  logic                  pass_start;

  assign members = pair_q ? (SUBADC_W + 1)'(NUM_SUBADC) : (SUBADC_W + 1)'(NUM_LANES);
  assign first_member = (!pair_q && set_q) ? SUBADC_W'(NUM_LANES) : '0;
  assign set_bits = pair_q ? 3'(LANE_BITS + 1) : 3'(LANE_BITS);
  assign pass_read = (phase_q == PH_MEAN || phase_q == PH_SPREAD) && count_q < COUNT_W'(members);
  assign pass_end = count_q == COUNT_W'(members) + COUNT_W'(PASS_TAIL);
  assign pass_start = (phase_q == PH_MEAN || phase_q == PH_SPREAD) && count_q == '0;

  // Read, then M_k = (SUM_k << 10) + SUM_k - 2 RAMP_k. One 44-bit carry chain does
  // not fit in a cycle, so we compress the three terms into a carry-save pair and add
  // the pair in two halves with a registered carry.
  localparam int unsigned HALF_W = MOMENT_W / 2;
  localparam int unsigned UPPER_W = MOMENT_W - HALF_W;

  logic [SUBADC_W-1:0] read_index;
  logic [4:0] valid_q;
  logic signed [MOMENT_W-1:0] shifted_q, sum_q, ramp_q, moment_q;
  logic [MOMENT_W-1:0] term_a, term_b, term_c, save_q, carry_q;
  logic [HALF_W:0] low_q;
  logic [UPPER_W-1:0] save_upper_q, carry_upper_q;
  logic [SQ_W-1:0] sq_q;

  assign read_index = first_member + SUBADC_W'(count_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[3:0], pass_read};
    end
  end

  // -2 RAMP_k is the complement of 2 RAMP_k plus one, and the one goes into the
  // free low bit of the carry word
  assign term_a = shifted_q;
  assign term_b = sum_q;
  assign term_c = ~(ramp_q <<< 1);

  always_ff @(posedge clk) begin
    if (pass_read) begin
      shifted_q <= MOMENT_W'($signed(lane_sum[read_index])) <<< TAPER_LOG2;
      sum_q     <= MOMENT_W'($signed(lane_sum[read_index]));
      ramp_q    <= MOMENT_W'($signed(lane_ramp[read_index]));
      sq_q      <= lane_sq[read_index];
    end
    if (valid_q[0]) begin
      save_q <= term_a ^ term_b ^ term_c;
      carry_q <= {
        (term_a[MOMENT_W-2:0] & term_b[MOMENT_W-2:0]) |
                  (term_a[MOMENT_W-2:0] & term_c[MOMENT_W-2:0]) |
                  (term_b[MOMENT_W-2:0] & term_c[MOMENT_W-2:0]),
        1'b1
      };
    end
    if (valid_q[1]) begin
      low_q         <= {1'b0, save_q[HALF_W-1:0]} + {1'b0, carry_q[HALF_W-1:0]};
      save_upper_q  <= save_q[MOMENT_W-1:HALF_W];
      carry_upper_q <= carry_q[MOMENT_W-1:HALF_W];
    end
    if (valid_q[2]) begin
      moment_q <= {save_upper_q + carry_upper_q + UPPER_W'(low_q[HALF_W]), low_q[HALF_W-1:0]};
    end
  end

  // First pass, sum M and Q
  logic mean_enable, power_enable;
  logic [ MEAN_W-1:0] mean_total;
  logic [POWER_W-1:0] power_total;

  // Observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic mean_carry, power_carry, spread_carry;
  // verilator lint_on UNUSEDSIGNAL

  assign mean_enable  = valid_q[3] && phase_q == PH_MEAN;
  assign power_enable = valid_q[0] && phase_q == PH_MEAN;

  rsl_stats_acc #(
      .WIDTH   (MEAN_W),
      .ADDEND_W(MOMENT_W)
  ) u_mean (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (pass_start && phase_q == PH_MEAN),
      .flush        (1'b0),
      .enable       (mean_enable),
      .addend       (moment_q),
      .total        (mean_total),
      .carry_pending(mean_carry)
  );

  rsl_stats_acc #(
      .WIDTH   (POWER_W),
      .ADDEND_W(SQ_W + 1)
  ) u_power (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (pass_start && phase_q == PH_MEAN),
      .flush        (1'b0),
      .enable       (power_enable),
      .addend       ($signed({1'b0, sq_q})),
      .total        (power_total),
      .carry_pending(power_carry)
  );

  // Second pass, E / 2 as the sum of the positive deviations. The deviations of a
  // set sum to zero, so their positive part is half their absolute sum.
  // The subtraction is split in two halves with a registered carry, like M_k,
  // and takes the complement of the mean with a carry in of one. The mean does
  // not change during the pass.
  localparam int unsigned DEVIATION_HALF_W = DEVIATION_W / 2;
  localparam int unsigned DEVIATION_UPPER_W = DEVIATION_W - DEVIATION_HALF_W;

  logic signed [DEVIATION_W-1:0] deviation_q;
  logic [DEVIATION_W-1:0] scaled, mean_complement;
  logic [DEVIATION_HALF_W:0] deviation_low_q;
  logic [DEVIATION_UPPER_W-1:0] scaled_upper_q;
  logic spread_valid_q;
  logic spread_enable;
  logic [SPREAD_W-1:0] spread_total;

  assign scaled = DEVIATION_W'(moment_q) <<< set_bits;
  assign mean_complement = ~DEVIATION_W'($signed(mean_total));

  always_ff @(posedge clk) begin
    if (valid_q[3]) begin
      deviation_low_q <= {1'b0, scaled[DEVIATION_HALF_W-1:0]} +
          {1'b0, mean_complement[DEVIATION_HALF_W-1:0]} + (DEVIATION_HALF_W + 1)'(1);
      scaled_upper_q <= scaled[DEVIATION_W-1:DEVIATION_HALF_W];
    end
    if (valid_q[4]) begin
      deviation_q <= {
        scaled_upper_q + mean_complement[DEVIATION_W-1:DEVIATION_HALF_W] +
            DEVIATION_UPPER_W'(deviation_low_q[DEVIATION_HALF_W]),
        deviation_low_q[DEVIATION_HALF_W-1:0]
      };
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spread_valid_q <= 1'b0;
    end else begin
      spread_valid_q <= valid_q[4] && phase_q == PH_SPREAD;
    end
  end

  assign spread_enable = spread_valid_q && !deviation_q[DEVIATION_W-1];

  rsl_stats_acc #(
      .WIDTH   (SPREAD_W),
      .ADDEND_W(DEVIATION_W)
  ) u_spread (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (pass_start && phase_q == PH_SPREAD),
      .flush        (1'b0),
      .enable       (spread_enable),
      .addend       (deviation_q),
      .total        (spread_total),
      .carry_pending(spread_carry)
  );

  // Test, bit lengths, eight leading bits, then the compare
  function automatic logic [LENGTH_W-1:0] bit_length(logic [POWER_W-1:0] value);
    bit_length = '0;
    for (int i = 0; i < POWER_W; i++) begin
      if (value[i]) begin
        bit_length = LENGTH_W'(i + 1);
      end
    end
  endfunction

  function automatic logic [LEAD_BITS-1:0] lead(logic [POWER_W-1:0] value,
                                                logic [LENGTH_W-1:0] length);
    if (length > LENGTH_W'(LEAD_BITS)) begin
      lead = LEAD_BITS'(value >> (length - LENGTH_W'(LEAD_BITS)));
    end else begin
      lead = LEAD_BITS'(value);
    end
  endfunction

  function automatic logic [LENGTH_W-1:0] exponent(logic [LENGTH_W-1:0] length);
    exponent = length > LENGTH_W'(LEAD_BITS) ? length - LENGTH_W'(LEAD_BITS) : '0;
  endfunction

  logic [LENGTH_W-1:0] spread_length_q, power_length_q;
  logic [LEAD_BITS-1:0] spread_lead_q, power_lead_q;
  logic [LENGTH_W-1:0] spread_exponent_q, power_exponent_q;
  logic [2*LEAD_BITS-1:0] square_q;
  logic signed [LENGTH_W+1:0] distance_q;
  logic [LENGTH_W-1:0] scale;
  logic [4:0] steps;

  // Scale of the compare, w + 20 + 3 log2 Lr - 28 + (w - 10) / 2, less 2 because E is
  // twice the spread total
  assign steps = log2n_q - 5'd10;
  assign scale = LENGTH_W'(log2n_q) + LENGTH_W'(3 * set_bits) + LENGTH_W'(steps >> 1) +
      LENGTH_W'(2 * TAPER_LOG2) - LENGTH_W'(DRIFT_LOG2 + 2);

  // Q of at least 2^(w + log2 Lr + 18), which is a bit length above that exponent
  logic [LENGTH_W-1:0] floor_length;
  logic power_floor_q;

  assign floor_length = LENGTH_W'(log2n_q) + LENGTH_W'(set_bits) + LENGTH_W'(DRIFT_FLOOR_LOG2);

  localparam logic [COUNT_W-1:0] T_LENGTH = COUNT_W'(1);
  localparam logic [COUNT_W-1:0] T_LEAD = COUNT_W'(2);
  localparam logic [COUNT_W-1:0] T_SQUARE = COUNT_W'(3);
  localparam logic [COUNT_W-1:0] T_RESULT = COUNT_W'(4);

  always_ff @(posedge clk) begin
    if (phase_q == PH_TEST) begin
      if (count_q == T_LENGTH) begin
        spread_length_q <= bit_length(POWER_W'(spread_total));
        power_length_q  <= bit_length(power_total);
      end
      if (count_q == T_LEAD) begin
        power_floor_q <= power_length_q > floor_length;
        spread_lead_q <= lead(POWER_W'(spread_total), spread_length_q);
        power_lead_q <= lead(power_total, power_length_q);
        spread_exponent_q <= exponent(spread_length_q);
        power_exponent_q <= exponent(power_length_q);
      end
      if (count_q == T_SQUARE) begin
        square_q <= spread_lead_q * spread_lead_q;
        distance_q <= $signed(
            {2'b00, power_exponent_q}
        ) + $signed(
            {2'b00, scale}
        ) - $signed(
            {1'b0, spread_exponent_q, 1'b0}
        );
      end
    end
  end

  // lead8(E/2)^2 > lead8(Q) << (scale + 2 e_Q - 2 e_E) in 24 bits, with the shifts
  // that leave that range decided by the exponents alone
  localparam int unsigned COMPARE_W = 3 * LEAD_BITS;
  logic [COMPARE_W-1:0] compare_left, compare_right;
  logic [LENGTH_W+1:0] distance_magnitude;
  logic compare_result;

  assign distance_magnitude = distance_q[LENGTH_W+1] ? -distance_q : distance_q;

  always_comb begin
    compare_left  = COMPARE_W'(square_q);
    compare_right = COMPARE_W'(power_lead_q);
    if (distance_q[LENGTH_W+1]) begin
      if (distance_magnitude >= (LENGTH_W + 2)'(LEAD_BITS)) begin
        compare_result = square_q != '0;
      end else begin
        compare_left   = COMPARE_W'(square_q) << distance_magnitude[2:0];
        compare_result = compare_left > compare_right;
      end
    end else if (power_lead_q == '0) begin
      compare_result = square_q != '0;
    end else if (distance_magnitude >= (LENGTH_W + 2)'(2 * LEAD_BITS)) begin
      compare_result = 1'b0;
    end else begin
      compare_right  = COMPARE_W'(power_lead_q) << distance_magnitude[3:0];
      compare_result = compare_left > compare_right;
    end
  end

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PH_IDLE;
      count_q <= '0;
      set_q   <= 1'b0;
      pair_q  <= 1'b0;
      log2n_q <= 5'd10;
      drift_q <= '0;
      done_q  <= 1'b0;
    end else begin
      done_q <= 1'b0;

      unique case (phase_q)
        PH_IDLE: begin
          if (start) begin
            pair_q  <= pair_mode;
            log2n_q <= 5'd10 + 5'(window_log2_m10);
            set_q   <= 1'b0;
            drift_q <= '0;
            count_q <= '0;
            phase_q <= PH_MEAN;
          end
        end

        PH_MEAN, PH_SPREAD: begin
          count_q <= count_q + 1'b1;
          if (pass_end) begin
            count_q <= '0;
            phase_q <= phase_q == PH_MEAN ? PH_SPREAD : PH_TEST;
          end
        end

        PH_TEST: begin
          count_q <= count_q + 1'b1;
          if (count_q == T_RESULT) begin
            drift_q[set_q] <= compare_result && power_floor_q;
            count_q <= '0;
            phase_q <= PH_NEXT;
          end
        end

        PH_NEXT: begin
          if (!pair_q && !set_q) begin
            set_q   <= 1'b1;
            phase_q <= PH_MEAN;
          end else begin
            done_q  <= 1'b1;
            phase_q <= PH_IDLE;
          end
        end

        default: phase_q <= PH_IDLE;
      endcase
    end
  end

  assign busy  = phase_q != PH_IDLE;
  assign done  = done_q;
  assign drift = drift_q;

endmodule
