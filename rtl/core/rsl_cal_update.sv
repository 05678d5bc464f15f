// Sign-sign LMS update datapath of one calibration group. On each start it
// updates one reference set from the result bank: offsets, then gains, then
// trim moves. The work is serial over the set's sub-ADCs on one wide adder,
// one comparator and a pair of narrow multipliers, and every flop enable is
// low outside an update.
module rsl_cal_update
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    localparam int unsigned SUBADC_W   = $clog2(2 * NUM_LANES),
    localparam int unsigned QUANTITY_W = 3,
    localparam int unsigned RESULT_W   = 54,
    localparam int unsigned STEP_W     = 5
) (
    input logic clk,
    input logic rst_n,

    // Loop control
    input logic                                    init,
    input logic                                    restart,
    input logic                                    drop_average,
    input logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] active_gain,

    // One reference set per start
    input logic     start,
    input logic     set,
    input logic     pair_mode,
    input logic     shifting,
    input logic     run_offset,
    input logic     run_gain,
    input logic     run_skew,
    // The update reads the gear tables, thresholds and enables of the register copy only
    // verilator lint_off UNUSEDSIGNAL
    input cal_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic     clear_changes,

    input logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,

    // Result bank
    output logic                         read_en,
    output logic        [  SUBADC_W-1:0] read_subadc,
    output logic        [QUANTITY_W-1:0] read_quantity,
    input  logic signed [  RESULT_W-1:0] read_data,

    // Results
    output logic                                    active,
    output logic                                    done,
    output logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] offset,
    output logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] gain,
    output logic [1:0]                              coef_changed,
    output logic [1:0][NUM_LANES-1:0][  STEP_W-1:0] trim_step,
    output logic [1:0]                              trim_changed,
    output logic [1:0]                              skew_updated,
    output logic [1:0][          2:0][         1:0] gear,
    output logic [1:0]                              converged
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam logic [QUANTITY_W-1:0] QUANTITY_SUM = 3'd0;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SQ = 3'd1;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ADJ = 3'd2;

  localparam int unsigned WIDE_W = 96;
  localparam int unsigned WIDE_LATENCY = 5;
  localparam int unsigned MULT_LATENCY = 4;
  localparam int unsigned LIMB_W = 32;
  localparam int unsigned NUM_LIMBS = WIDE_W / LIMB_W;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned MULT_A_W = 18;
  localparam int unsigned MULT_B_W = 27;
  localparam int unsigned PRODUCT_W = MULT_A_W + MULT_B_W;
  localparam int unsigned CHUNK_W = 26;
  localparam int unsigned LAST_GEAR = 3;

  // Band products return in this cycle of the band phase
  localparam logic [COUNT_W-1:0] BAND_PRODUCT = COUNT_W'(MULT_LATENCY);
  localparam logic [COUNT_W-1:0] BAND_GAIN_END = BAND_PRODUCT + 7'd2 + COUNT_W'(WIDE_LATENCY);

  // Taper sum of a 1024-sample window
  localparam logic [MULT_B_W-1:0] TAPER_SUM = 27'd24074974;
  localparam int unsigned GAIN_BAND_SHIFT = 14;
  localparam int unsigned POWER_BITS = 16;
  localparam int unsigned CROSS_MAX = 2 ** (MULT_A_W - 1) - 1;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef enum logic [1:0] {
    Q_OFFSET = 2'd0,
    Q_GAIN   = 2'd1,
    Q_SKEW   = 2'd2
  } quantity_e;

  typedef enum logic [3:0] {
    U_IDLE,
    U_SUM,
    U_BAND,
    U_COMPARE,
    U_APPLY,
    U_GEAR,
    U_ADJ_SUM,
    U_NORM,
    U_SPACING,
    U_XSUM,
    U_POSITION,
    U_ESUM,
    U_SIGN,
    U_NEXT
  } phase_e;

  // Sequencing
  phase_e phase_q;
  quantity_e quantity_q;
  logic [COUNT_W-1:0] count_q;
  logic set_q, pair_q, shifting_q;
  logic run_gain_q, run_skew_q;
  logic done_q;

  logic [COUNT_W-1:0] members;
  logic [2:0] set_bits;

  assign members  = pair_q ? COUNT_W'(NUM_SUBADC) : COUNT_W'(NUM_LANES);
  assign set_bits = pair_q ? 3'(LANE_BITS + 1) : 3'(LANE_BITS);
  assign active   = phase_q != U_IDLE;

  // Bank index ch*L + lane of member k of the set in hand
  function automatic logic [SUBADC_W-1:0] storage(logic [SUBADC_W-1:0] index, logic pair,
                                                  logic set_index);
    if (pair) begin
      return {index[0], index[SUBADC_W-1:1]};
    end
    return {set_index, index[LANE_BITS-1:0]};
  endfunction

  // Steps of the present gears
  logic [1:0][2:0][1:0] gear_q;
  logic [7:0] step;

  // The step is registered, since it only changes with the quantity or the gear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else if (active) begin
      case (quantity_q)
        Q_OFFSET: step <= cfg.gear_offset[8*gear_q[set_q][Q_OFFSET]+:8];
        Q_GAIN:   step <= cfg.gear_gain[8*gear_q[set_q][Q_GAIN]+:8];
        default:  step <= cfg.gear_skew[8*gear_q[set_q][Q_SKEW]+:8];
      endcase
    end
  end

  // Arithmetic units
  logic wide_operate, wide_load, wide_negate_x, wide_negate_y;
  wide_t wide_base, wide_x, wide_y, wide_result;
  logic signed [MULT_A_W-1:0] mult_a;
  logic signed [MULT_B_W-1:0] mult_b, mult_b_high;
  logic signed [PRODUCT_W-1:0] product, product_high;

  rsl_cal_wide #(
      .WIDTH(WIDE_W)
  ) u_wide (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (active),
      .operate (wide_operate),
      .load    (wide_load),
      .base    (wide_base),
      .x       (wide_x),
      .negate_x(wide_negate_x),
      .y       (wide_y),
      .negate_y(wide_negate_y),
      .result  (wide_result)
  );

  rsl_cal_mult #(
      .A_W(MULT_A_W),
      .B_W(MULT_B_W)
  ) u_mult (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (active),
      .a      (mult_a),
      .b      (mult_b),
      .product(product)
  );

  // High chunks of the spacing pass
  rsl_cal_mult #(
      .A_W(MULT_A_W),
      .B_W(MULT_B_W)
  ) u_mult_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (phase_q == U_SPACING),
      .a      (mult_a),
      .b      (mult_b_high),
      .product(product_high)
  );

  // Comparator: |e| > band, with |e| of a negative e taken as ~e >= band. Each
  // 32-bit limb is compared in one cycle and the limbs are combined in the next.
  wide_t band_q;
  wide_t magnitude;
  logic result_negative;
  logic [1:0] result_sign;
  logic [NUM_LIMBS-1:0] limb_greater_q, limb_equal_q;
  logic [1:0] compare_sign_q;
  logic beyond_band;

  assign result_negative = wide_result[WIDE_W-1];
  assign result_sign = result_negative ? 2'b11 : (wide_result != '0 ? 2'b01 : 2'b00);
  assign magnitude = result_negative ? ~wide_result : wide_result;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limb_greater_q <= '0;
      limb_equal_q   <= '0;
      compare_sign_q <= '0;
    end else if (phase_q == U_COMPARE) begin
      for (int i = 0; i < NUM_LIMBS; i++) begin
        limb_greater_q[i] <= magnitude[i*LIMB_W+:LIMB_W] > band_q[i*LIMB_W+:LIMB_W];
        limb_equal_q[i]   <= magnitude[i*LIMB_W+:LIMB_W] == band_q[i*LIMB_W+:LIMB_W];
      end
      compare_sign_q <= result_sign;
    end
  end

  always_comb begin
    logic greater;
    greater = 1'b0;
    for (int i = 0; i < NUM_LIMBS; i++) begin
      greater = limb_greater_q[i] || (limb_equal_q[i] && greater);
    end
    beyond_band = greater || (compare_sign_q == 2'b11 && &limb_equal_q);
  end

  // Working registers
  wide_t total_q, adj_total_q, xsum_q, esum_q;
  wide_t [NUM_SUBADC-1:0] spacing_q;
  wide_t [NUM_SUBADC-1:0] skew_sum_q;
  logic [3:0] skew_count_q[2];
  logic [NUM_SUBADC-1:0][1:0] sign_q;
  logic [MULT_A_W-1:0] twice_power_q;
  logic signed [MULT_A_W-1:0] cross_q;

  // Read pipeline: data and tag arrive one cycle after the request
  logic read_valid_q;
  logic [COUNT_W-1:0] read_member_q;
  logic [1:0] read_term_q;

  // Spacing pass: three reads per sub-ADC, each multiplied in two chunks at once
  logic [COUNT_W-1:0] spacing_member_q;
  logic [1:0] spacing_slot_q;
  logic mult_valid;
  logic [1:0] mult_term;
  logic [COUNT_W-1:0] mult_member;
  logic [MULT_LATENCY-1:0] product_valid_q;
  logic [MULT_LATENCY-1:0][1:0] product_term_q;
  logic [MULT_LATENCY-1:0][COUNT_W-1:0] product_member_q;
  logic [WIDE_LATENCY-1:0] spacing_end_q;
  logic [WIDE_LATENCY-1:0][COUNT_W-1:0] spacing_end_member_q;

  // Averaging of the skew estimate at the last gear
  logic averaging, average_final;

  assign averaging = gear_q[set_q][Q_SKEW] == 2'(LAST_GEAR) && cfg.skew_average > 4'd1;
  assign average_final = 4'(skew_count_q[set_q] + 1'b1) >= cfg.skew_average;

  // Operands of each phase
  logic [COUNT_W-1:0] member_e;
  logic [SUBADC_W-1:0] slot_e;
  logic [4:0] log2n;

  assign log2n = 5'd10 + 5'(cfg.window_log2_m10);

  always_comb begin
    read_en = 1'b0;
    read_subadc = '0;
    read_quantity = QUANTITY_SUM;
    wide_operate = 1'b0;
    wide_load = 1'b0;
    wide_base = '0;
    wide_x = '0;
    wide_y = '0;
    wide_negate_x = 1'b0;
    wide_negate_y = 1'b0;
    mult_a = '0;
    mult_b = '0;
    mult_b_high = '0;
    member_e = '0;
    slot_e = '0;

    case (phase_q)
      U_SUM, U_ADJ_SUM, U_COMPARE: begin
        read_en = count_q < members;
        read_subadc = storage(SUBADC_W'(count_q), pair_q, set_q);
        if (phase_q == U_ADJ_SUM) begin
          read_quantity = QUANTITY_ADJ;
        end else if (quantity_q == Q_OFFSET) begin
          read_quantity = QUANTITY_SUM;
        end else begin
          read_quantity = QUANTITY_SQ;
        end
        wide_operate = read_valid_q;
        if (phase_q == U_COMPARE) begin
          // e = Lr * value - total
          wide_load = 1'b1;
          wide_base = WIDE_W'(read_data) << set_bits;
          wide_y = total_q;
          wide_negate_y = 1'b1;
        end else begin
          wide_load = read_member_q == '0;
          wide_x = WIDE_W'(read_data);
        end
      end

      U_BAND: begin
        // Offset band: step * W10 in one product. Gain band: step * total in three.
        mult_a = MULT_A_W'(step);
        if (quantity_q == Q_OFFSET) begin
          mult_b = TAPER_SUM;
        end else if (count_q < 7'd3) begin
          mult_b = MULT_B_W'(total_q[CHUNK_W*count_q[1:0]+:CHUNK_W]);
        end
        wide_operate = quantity_q == Q_GAIN && count_q >= BAND_PRODUCT && count_q < BAND_PRODUCT + 7'd3;
        wide_load = count_q == BAND_PRODUCT;
        wide_x = WIDE_W'(product) << (CHUNK_W * 32'(count_q - BAND_PRODUCT));
      end

      U_SPACING: begin
        // Reads ADJ_j, SQ_j and SQ_j+1 on slots 0, 1 and 2
        read_en = spacing_member_q < members;
        if (spacing_slot_q == 2'd2) begin
          member_e = spacing_member_q + 1'b1;
          if (member_e == members) begin
            member_e = '0;
          end
        end else begin
          member_e = spacing_member_q;
        end
        read_subadc = storage(SUBADC_W'(member_e), pair_q, set_q);
        read_quantity = spacing_slot_q == 2'd0 ? QUANTITY_ADJ : QUANTITY_SQ;

        mult_a = mult_term == 2'd0 ? $signed(twice_power_q) : cross_q;
        mult_b = $signed({1'b0, read_data[CHUNK_W-1:0]});
        mult_b_high = read_data[CHUNK_W+MULT_B_W-1:CHUNK_W];

        // X_j = 2p * ADJ_j - c * SQ_j - c * SQ_j+1
        wide_operate = product_valid_q[MULT_LATENCY-1];
        wide_load = product_term_q[MULT_LATENCY-1] == 2'd0;
        wide_x = WIDE_W'(product);
        wide_y = WIDE_W'(product_high) << CHUNK_W;
        wide_negate_x = product_term_q[MULT_LATENCY-1] != 2'd0;
        wide_negate_y = product_term_q[MULT_LATENCY-1] != 2'd0;
      end

      U_XSUM, U_ESUM: begin
        wide_operate = count_q < members;
        wide_load = count_q == '0;
        wide_x = spacing_q[SUBADC_W'(count_q)];
      end

      U_POSITION: begin
        // E_k = E_k-1 + Lr * X_k-1 - X, for k = count + 1
        wide_operate = count_q < members - 1'b1;
        wide_load = count_q == '0;
        wide_x = spacing_q[SUBADC_W'(count_q)] << set_bits;
        wide_y = xsum_q;
        wide_negate_y = 1'b1;
      end

      U_SIGN: begin
        // Lr * E_k - sum E, plus the running sum when averaging. E_k sits in
        // slot k-1, and E_0 in the last slot.
        wide_operate = count_q < members;
        wide_load = 1'b1;
        slot_e = count_q == '0 ? SUBADC_W'(members - 1'b1) : SUBADC_W'(count_q - 1'b1);
        wide_base = averaging ? skew_sum_q[storage(SUBADC_W'(count_q), pair_q, set_q)] : '0;
        wide_x = spacing_q[slot_e] << set_bits;
        wide_y = esum_q;
        wide_negate_y = 1'b1;
      end

      default: begin
      end
    endcase
  end

  // Spacing pass timing
  assign mult_valid  = phase_q == U_SPACING && read_valid_q;
  assign mult_term   = read_term_q;
  assign mult_member = read_member_q;

  // Compare pass positions. A sign is judged one cycle after its wide result,
  // and the new value is proposed one cycle after that.
  logic [COUNT_W-1:0] sign_member, value_member;
  logic sign_valid, value_valid;

  assign sign_member  = count_q - COUNT_W'(WIDE_LATENCY + 2);
  assign sign_valid   = count_q >= COUNT_W'(WIDE_LATENCY + 2) && sign_member < members;
  assign value_member = count_q - COUNT_W'(WIDE_LATENCY + 3);
  assign value_valid  = count_q >= COUNT_W'(WIDE_LATENCY + 3) && value_member < members;

  // Skew normalization: sh = max(bitlength(total) - 16, 0), p = total >> sh,
  // c = adj >>> sh. The shift is registered before it is used. The c term is
  // held to 18 bits, which every signal whose weighted power is not far below
  // its unweighted power satisfies.
  logic [6:0] norm_shift, norm_shift_q;
  logic [MULT_A_W-1:0] norm_twice_power;
  logic signed [MULT_A_W-1:0] norm_cross;
  logic cross_saturated;

  always_comb begin
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < WIDE_W; i++) begin
      if (total_q[i]) begin
        length = 7'(i + 1);
      end
    end
    norm_shift = length > 7'(POWER_BITS) ? length - 7'(POWER_BITS) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_shift_q <= '0;
    end else if (phase_q == U_NORM) begin
      norm_shift_q <= norm_shift;
    end
  end

  always_comb begin
    wide_t correlation;
    logic  fits;
    norm_twice_power = MULT_A_W'(total_q >> norm_shift_q) << 1;
    correlation = $signed(adj_total_q) >>> norm_shift_q;
    fits = &correlation[WIDE_W-1:MULT_A_W-1] || ~|correlation[WIDE_W-1:MULT_A_W-1];
    norm_cross = MULT_A_W'(correlation);
    cross_saturated = 1'b0;
    if (!fits) begin
      norm_cross = correlation[WIDE_W-1] ? -MULT_A_W'(CROSS_MAX) - 1'b1 : MULT_A_W'(CROSS_MAX);
      cross_saturated = phase_q == U_NORM && count_q == 7'd1;
    end
  end

  // Member in hand during the apply pass, which waits three cycles for the
  // common mode and the re-centering step, and ends one cycle after the last
  // member while its value is stored
  logic [ COUNT_W-1:0] apply_member;
  logic [SUBADC_W-1:0] apply_index;

  assign apply_member = count_q - 7'd3;
  assign apply_index  = storage(SUBADC_W'(apply_member), pair_q, set_q);

  // Gears and settle events
  rsl_cal_gears #(
      .NUM_LANES(NUM_LANES)
  ) u_gears (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (init || restart),
      .cfg      (cfg),
      .count    (phase_q == U_APPLY && count_q > 7'd2 && count_q < members + 7'd3),
      .quantity (quantity_q),
      .index    (apply_index),
      .sign     (sign_q[apply_member]),
      .check    (phase_q == U_GEAR),
      .set      (set_q),
      .pair_mode(pair_q),
      .shifting (shifting_q),
      .gear     (gear_q),
      .converged(converged)
  );

  // Coefficients and trim moves
  logic propose_compare, propose_move;
  logic [ COUNT_W-1:0] move_member;
  logic [SUBADC_W-1:0] propose_member;

  assign move_member = count_q - COUNT_W'(WIDE_LATENCY + 1);
  assign propose_compare = phase_q == U_COMPARE && value_valid;
  assign propose_move = phase_q == U_SIGN && (!averaging || average_final) &&
      count_q > COUNT_W'(WIDE_LATENCY) && count_q <= members + COUNT_W'(WIDE_LATENCY);
  assign propose_member = SUBADC_W'(propose_compare ? value_member : move_member);

  rsl_cal_apply #(
      .NUM_LANES(NUM_LANES)
  ) u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .active_offset(active_offset),
      .active_gain(active_gain),
      .trim_code(trim_code),
      .trim_center(cfg.trim_center),
      .clear_changes(clear_changes),
      .quantity(quantity_q),
      .step(step),
      .set_bits(set_bits),
      .clear_common(phase_q == U_BAND || phase_q == U_ESUM),
      .propose(propose_compare || propose_move),
      .propose_member(propose_member),
      .propose_index(storage(propose_member, pair_q, set_q)),
      .propose_sign(sign_q[propose_member]),
      .prepare(phase_q == U_APPLY && count_q == 7'd2),
      .apply(phase_q == U_APPLY && count_q > 7'd2 && count_q < members + 7'd3),
      .apply_member(SUBADC_W'(apply_member)),
      .apply_index(apply_index),
      .offset(offset),
      .gain(gain),
      .coef_changed(coef_changed),
      .trim_step(trim_step),
      .trim_changed(trim_changed),
      .skew_updated(skew_updated)
  );

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q    <= U_IDLE;
      quantity_q <= Q_OFFSET;
      count_q    <= '0;
      set_q      <= 1'b0;
      pair_q     <= 1'b0;
      shifting_q <= 1'b0;
      run_gain_q <= 1'b0;
      run_skew_q <= 1'b0;
      done_q     <= 1'b0;
    end else begin
      done_q <= 1'b0;

      case (phase_q)
        U_IDLE: begin
          if (start) begin
            set_q      <= set;
            pair_q     <= pair_mode;
            shifting_q <= shifting;
            run_gain_q <= run_gain;
            run_skew_q <= run_skew;
            count_q    <= '0;
            if (run_offset) begin
              quantity_q <= Q_OFFSET;
              phase_q    <= U_SUM;
            end else if (run_gain) begin
              quantity_q <= Q_GAIN;
              phase_q    <= U_SUM;
            end else if (run_skew) begin
              quantity_q <= Q_SKEW;
              phase_q    <= U_SUM;
            end else begin
              phase_q <= U_NEXT;
            end
          end
        end

        U_SUM: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
            count_q <= '0;
            phase_q <= quantity_q == Q_SKEW ? U_ADJ_SUM : U_BAND;
          end
        end

        U_BAND: begin
          count_q <= count_q + 1'b1;
          if ((quantity_q == Q_OFFSET && count_q == BAND_PRODUCT) ||
              (quantity_q == Q_GAIN && count_q == BAND_GAIN_END)) begin
            count_q <= '0;
            phase_q <= U_COMPARE;
          end
        end

        U_COMPARE: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + COUNT_W'(WIDE_LATENCY + 2)) begin
            count_q <= '0;
            phase_q <= U_APPLY;
          end
        end

        U_APPLY: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + 7'd3) begin
            count_q <= '0;
            phase_q <= U_GEAR;
          end
        end

        U_GEAR: begin
          phase_q <= U_NEXT;
          if (quantity_q == Q_OFFSET && run_gain_q) begin
            quantity_q <= Q_GAIN;
            phase_q    <= U_SUM;
          end else if (quantity_q != Q_SKEW && run_skew_q) begin
            if (quantity_q == Q_GAIN) begin
              phase_q <= U_ADJ_SUM;
            end else begin
              phase_q <= U_SUM;
            end
            quantity_q <= Q_SKEW;
          end
        end

        U_ADJ_SUM: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
            count_q <= '0;
            phase_q <= U_NORM;
          end
        end

        U_NORM: begin
          count_q <= count_q + 1'b1;
          if (count_q == 7'd1) begin
            count_q <= '0;
            phase_q <= U_SPACING;
          end
        end

        U_SPACING: begin
          if (spacing_end_q[WIDE_LATENCY-1] && spacing_end_member_q[WIDE_LATENCY-1] == members - 1'b1) begin
            count_q <= '0;
            phase_q <= U_XSUM;
          end
        end

        U_XSUM, U_ESUM: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + COUNT_W'(WIDE_LATENCY - 1)) begin
            count_q <= '0;
            phase_q <= phase_q == U_XSUM ? U_POSITION : U_SIGN;
          end
        end

        U_POSITION: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + COUNT_W'(WIDE_LATENCY - 2)) begin
            count_q <= '0;
            phase_q <= U_ESUM;
          end
        end

        U_SIGN: begin
          count_q <= count_q + 1'b1;
          if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
            count_q <= '0;
            phase_q <= (averaging && !average_final) ? U_NEXT : U_APPLY;
          end
        end

        U_NEXT: begin
          done_q  <= 1'b1;
          phase_q <= U_IDLE;
        end

        default: begin
          phase_q <= U_IDLE;
        end
      endcase
    end
  end

  // Read pipeline
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid_q  <= 1'b0;
      read_member_q <= '0;
      read_term_q   <= '0;
    end else if (active || read_valid_q) begin
      read_valid_q <= read_en;
      if (phase_q == U_SPACING) begin
        read_member_q <= spacing_member_q;
        read_term_q   <= spacing_slot_q;
      end else begin
        read_member_q <= count_q;
        read_term_q   <= '0;
      end
    end
  end

  // Spacing pass sequencing and product tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing_member_q     <= '0;
      spacing_slot_q       <= '0;
      product_valid_q      <= '0;
      product_term_q       <= '0;
      product_member_q     <= '0;
      spacing_end_q        <= '0;
      spacing_end_member_q <= '0;
    end else if (phase_q != U_SPACING) begin
      spacing_member_q <= '0;
      spacing_slot_q   <= '0;
      product_valid_q  <= '0;
      spacing_end_q    <= '0;
    end else begin
      if (spacing_slot_q == 2'd2) begin
        spacing_slot_q   <= '0;
        spacing_member_q <= spacing_member_q + 1'b1;
      end else begin
        spacing_slot_q <= spacing_slot_q + 1'b1;
      end

      product_valid_q <= {product_valid_q[MULT_LATENCY-2:0], mult_valid};
      product_term_q <= {product_term_q[MULT_LATENCY-2:0], mult_term};
      product_member_q <= {product_member_q[MULT_LATENCY-2:0], mult_member};

      spacing_end_q <= {
        spacing_end_q[WIDE_LATENCY-2:0],
        product_valid_q[MULT_LATENCY-1] && product_term_q[MULT_LATENCY-1] == 2'd2
      };
      spacing_end_member_q <= {
        spacing_end_member_q[WIDE_LATENCY-2:0], product_member_q[MULT_LATENCY-1]
      };
    end
  end

  // Working registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_q       <= '0;
      adj_total_q   <= '0;
      xsum_q        <= '0;
      esum_q        <= '0;
      band_q        <= '0;
      spacing_q     <= '0;
      sign_q        <= '0;
      twice_power_q <= '0;
      cross_q       <= '0;
    end else if (active) begin
      case (phase_q)
        U_SUM: begin
          if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
            total_q <= wide_result;
          end
        end

        U_ADJ_SUM: begin
          if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
            adj_total_q <= wide_result;
          end
        end

        U_BAND: begin
          // Lr * ((step * W10 << (w - 10)) >> 15), and (step * total) >> 14
          if (quantity_q == Q_OFFSET && count_q == BAND_PRODUCT) begin
            band_q <= (WIDE_W'(product) >> (5'd25 - log2n)) << set_bits;
          end
          if (quantity_q == Q_GAIN && count_q == BAND_GAIN_END) begin
            band_q <= wide_result >> GAIN_BAND_SHIFT;
          end
        end

        U_COMPARE: begin
          if (sign_valid) begin
            sign_q[sign_member] <= beyond_band ? compare_sign_q : 2'b00;
          end
        end

        U_NORM: begin
          twice_power_q <= norm_twice_power;
          cross_q <= norm_cross;
        end

        U_SPACING: begin
          if (spacing_end_q[WIDE_LATENCY-1]) begin
            spacing_q[SUBADC_W'(spacing_end_member_q[WIDE_LATENCY-1])] <= wide_result;
          end
        end

        U_XSUM: begin
          if (count_q == members + COUNT_W'(WIDE_LATENCY - 1)) begin
            xsum_q <= wide_result;
          end
        end

        U_POSITION: begin
          if (count_q == '0) begin
            spacing_q[SUBADC_W'(members-1'b1)] <= '0;
          end
          if (count_q >= COUNT_W'(WIDE_LATENCY)) begin
            spacing_q[SUBADC_W'(count_q-COUNT_W'(WIDE_LATENCY))] <= wide_result;
          end
        end

        U_ESUM: begin
          if (count_q == members + COUNT_W'(WIDE_LATENCY - 1)) begin
            esum_q <= wide_result;
          end
        end

        U_SIGN: begin
          if (!averaging || average_final) begin
            if (count_q >= COUNT_W'(WIDE_LATENCY) && count_q < members + COUNT_W'(WIDE_LATENCY)) begin
              sign_q[count_q-COUNT_W'(WIDE_LATENCY)] <= result_sign;
            end
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Skew sums across windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skew_sum_q <= '0;
      skew_count_q[0] <= '0;
      skew_count_q[1] <= '0;
    end else if (init || restart || drop_average) begin
      skew_sum_q <= '0;
      skew_count_q[0] <= '0;
      skew_count_q[1] <= '0;
    end else if (phase_q == U_SIGN && averaging) begin
      if (count_q >= COUNT_W'(WIDE_LATENCY) && count_q < members + COUNT_W'(WIDE_LATENCY)) begin
        skew_sum_q[storage(SUBADC_W'(count_q-COUNT_W'(WIDE_LATENCY)), pair_q, set_q)] <=
            average_final ? '0 : wide_result;
      end
      if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
        skew_count_q[set_q] <= average_final ? '0 : skew_count_q[set_q] + 1'b1;
      end
    end
  end

  assign done = done_q;
  assign gear = gear_q;

endmodule
