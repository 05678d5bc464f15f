// Sign-sign LMS update of one calibration group. On each start it updates one
// reference set from the result bank: offsets, then gains, then trim moves, or
// after a bandwidth window the taps alone from the rule engine's signs.
// This module sequences the passes and makes the offset and gain decisions.
// The skew estimate sits in rsl_cal_skew, the gear-3 trim stop in
// rsl_cal_stop, and the new values are formed in rsl_cal_apply. The work is
// serial over the set's sub-ADCs on the adder and multiplier that the sequencer
// shares with the qualifier, one comparator and the skew estimate's narrow
// multiplier, and every flop enable is low outside an update.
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
    input logic [1:0]                              init,
    input logic                                    restart,
    input logic                                    clear_taps,
    input logic                                    drop_average,
    input logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    input logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] manual_tap,

    // One reference set per start, stopped by abort with no further change
    input logic     start,
    input logic     abort,
    input logic     set,
    input logic     pair_mode,
    input logic     shifting,
    input logic     run_offset,
    input logic     run_gain,
    input logic     run_skew,
    input logic     run_tap,
    input logic     [NUM_LANES-1:0][1:0] tap_step,
    // The update reads the gear tables, thresholds and enables of the register copy only
    // verilator lint_off UNUSEDSIGNAL
    input cal_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL
    input logic     clear_changes,

    input logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,

    // Shared adder and multiplier
    rsl_cal_arith_if.user arith,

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
    output logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] tap,
    output logic [1:0]                              coef_changed,
    output logic                                    tap_range,
    output logic [1:0][NUM_LANES-1:0][  STEP_W-1:0] trim_step,
    output logic [1:0]                              skew_updated,
    output logic [1:0][          3:0][         1:0] gear,
    output logic [1:0]                              converged
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam logic [QUANTITY_W-1:0] QUANTITY_SUM = 3'd0;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SQ = 3'd1;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ADJ = 3'd2;

  localparam int unsigned WIDE_W = 84;
  localparam int unsigned WIDE_LATENCY = 5;
  localparam int unsigned MULT_LATENCY = 4;
  localparam int unsigned TOTAL_W = 55;
  localparam int unsigned BAND_W = 48;
  localparam int unsigned COMPARE_W = 56;
  localparam int unsigned LIMB_W = 28;
  localparam int unsigned NUM_LIMBS = COMPARE_W / LIMB_W;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned MULT_A_W = 18;
  localparam int unsigned MULT_B_W = 27;
  localparam int unsigned PRODUCT_W = MULT_A_W + MULT_B_W;
  localparam int unsigned CHUNK_W = 26;
  localparam int unsigned SKEW_READ_W = 51;

  // The stop sign of a sum is ready four cycles after its wide result
  localparam int unsigned STOP_LATENCY = 4;
  localparam logic [COUNT_W-1:0] MOVE_START = COUNT_W'(WIDE_LATENCY + STOP_LATENCY);

  // Band products return in this cycle of the band phase
  localparam logic [COUNT_W-1:0] BAND_PRODUCT = COUNT_W'(MULT_LATENCY);
  localparam logic [COUNT_W-1:0] BAND_GAIN_END = BAND_PRODUCT + 7'd2 + COUNT_W'(WIDE_LATENCY);

  // Taper sum of a 1024-sample window
  localparam logic [MULT_B_W-1:0] TAPER_SUM = 27'd24074974;
  localparam int unsigned GAIN_BAND_SHIFT = 14;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef enum logic [1:0] {
    Q_OFFSET = 2'd0,
    Q_GAIN   = 2'd1,
    Q_SKEW   = 2'd2,
    Q_TAP    = 2'd3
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
    U_TAP,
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

  // Steps of the present gears
  logic [1:0][3:0][1:0] gear_q;
  logic [7:0] step;

  // The step is registered, since it only changes with the quantity or the gear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= '0;
    end else if (active) begin
      case (quantity_q)
        Q_OFFSET: step <= cfg.gear_offset[8*gear_q[set_q][Q_OFFSET]+:8];
        Q_GAIN:   step <= cfg.gear_gain[8*gear_q[set_q][Q_GAIN]+:8];
        Q_TAP:    step <= cfg.gear_tap[8*gear_q[set_q][Q_TAP]+:8];
        default:  step <= cfg.gear_skew[8*gear_q[set_q][Q_SKEW]+:8];
      endcase
    end
  end

  // Arithmetic units
  logic wide_operate, wide_load, wide_negate_x, wide_negate_y;
  wide_t wide_base, wide_x, wide_y, wide_result;
  logic signed [ MULT_A_W-1:0] mult_a;
  logic signed [ MULT_B_W-1:0] mult_b;
  logic signed [PRODUCT_W-1:0] product;

  // The shared multiplier is wider than ours, so its product is cut back here
  assign arith.request = active;
  assign arith.operate = wide_operate;
  assign arith.load = wide_load;
  assign arith.base = wide_base;
  assign arith.x = wide_x;
  assign arith.negate_x = wide_negate_x;
  assign arith.y = wide_y;
  assign arith.negate_y = wide_negate_y;
  assign arith.mult_a = arith.MULT_A_W'(mult_a);
  assign arith.mult_b = mult_b;
  assign wide_result = arith.result;
  assign product = arith.product[PRODUCT_W-1:0];

  // Comparator: |e| > band, with |e| of a negative e taken as ~e >= band. Each
  // 28-bit limb is compared in one cycle and the limbs are combined in the next.
  logic [BAND_W-1:0] band_q;
  logic [COMPARE_W-1:0] magnitude, band_wide;
  logic result_negative;
  logic [1:0] result_sign;
  logic [NUM_LIMBS-1:0] limb_greater_q, limb_equal_q;
  logic [1:0] compare_sign_q;
  logic beyond_band;

  assign result_negative = wide_result[WIDE_W-1];
  assign result_sign = result_negative ? 2'b11 : (wide_result != '0 ? 2'b01 : 2'b00);
  assign magnitude = COMPARE_W'(result_negative ? ~wide_result : wide_result);
  assign band_wide = COMPARE_W'(band_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      limb_greater_q <= '0;
      limb_equal_q   <= '0;
      compare_sign_q <= '0;
    end else if (phase_q == U_COMPARE) begin
      for (int i = 0; i < NUM_LIMBS; i++) begin
        limb_greater_q[i] <= magnitude[i*LIMB_W+:LIMB_W] > band_wide[i*LIMB_W+:LIMB_W];
        limb_equal_q[i]   <= magnitude[i*LIMB_W+:LIMB_W] == band_wide[i*LIMB_W+:LIMB_W];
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
  logic signed [TOTAL_W-1:0] total_q;
  logic [3*CHUNK_W-1:0] total_chunks;
  logic [NUM_SUBADC-1:0][1:0] sign_q;

  // The gain total is never negative
  assign total_chunks = (3 * CHUNK_W)'(unsigned'(total_q));

  // Read pipeline: data and tag arrive one cycle after the request
  logic read_valid_q;
  logic [COUNT_W-1:0] read_member_q;

  // Skew estimate
  rsl_cal_skew_if #(.NUM_LANES(NUM_LANES)) skew ();

  logic averaging, average_final;

  assign skew.adj_sum = phase_q == U_ADJ_SUM;
  assign skew.norm = phase_q == U_NORM;
  assign skew.spacing = phase_q == U_SPACING;
  assign skew.xsum = phase_q == U_XSUM;
  assign skew.position = phase_q == U_POSITION;
  assign skew.esum = phase_q == U_ESUM;
  assign skew.signs = phase_q == U_SIGN && !abort;
  assign skew.signs_end = phase_q == U_SIGN && count_q == members + MOVE_START;
  assign skew.count = count_q;
  assign skew.members = members;
  assign skew.set_bits = set_bits;
  assign skew.pair = pair_q;
  assign skew.set = set_q;
  assign skew.last_gear = gear_q[set_q][Q_SKEW] == LAST_GEAR;
  assign skew.skew_average = cfg.skew_average;
  assign skew.clear_average = restart || drop_average;
  assign skew.power_total = total_q;
  assign skew.read_valid = read_valid_q;
  assign skew.read_data = read_data[SKEW_READ_W-1:0];
  assign skew.wide_result = wide_result;
  assign skew.product = product;
  assign averaging = skew.averaging;
  assign average_final = skew.average_final;

  rsl_cal_skew #(
      .NUM_LANES(NUM_LANES)
  ) u_skew (
      .clk  (clk),
      .rst_n(rst_n),
      .bus  (skew.skew)
  );

  // Operands of each phase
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

    case (phase_q)
      U_SUM, U_ADJ_SUM, U_COMPARE: begin
        read_en = count_q < members;
        read_subadc = SUBADC_W'(storage(NUM_LANES, SUBADC_W'(count_q), pair_q, set_q));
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
          wide_y = WIDE_W'(total_q);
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
          mult_b = MULT_B_W'(total_chunks[CHUNK_W*count_q[1:0]+:CHUNK_W]);
        end
        wide_operate = quantity_q == Q_GAIN && count_q >= BAND_PRODUCT && count_q < BAND_PRODUCT + 7'd3;
        wide_load = count_q == BAND_PRODUCT;
        wide_x = WIDE_W'(product) << (CHUNK_W * 32'(count_q - BAND_PRODUCT));
      end

      U_SPACING, U_XSUM, U_POSITION, U_ESUM, U_SIGN: begin
        read_en = skew.read_en;
        read_subadc = skew.read_subadc;
        read_quantity = skew.read_quantity;
        wide_operate = skew.wide_operate;
        wide_load = skew.wide_load;
        wide_base = skew.wide_base;
        wide_x = skew.wide_x;
        wide_y = skew.wide_y;
        wide_negate_x = skew.wide_negate_x;
        wide_negate_y = skew.wide_negate_y;
        mult_a = skew.mult_a;
        mult_b = skew.mult_b;
      end

      default: begin
      end
    endcase
  end

  // Compare pass positions. A sign is judged one cycle after its wide result,
  // and the new value is proposed one cycle after that.
  logic [COUNT_W-1:0] sign_member, value_member;
  logic sign_valid, value_valid;

  assign sign_member  = count_q - COUNT_W'(WIDE_LATENCY + 2);
  assign sign_valid   = count_q >= COUNT_W'(WIDE_LATENCY + 2) && sign_member < members;
  assign value_member = count_q - COUNT_W'(WIDE_LATENCY + 3);
  assign value_valid  = count_q >= COUNT_W'(WIDE_LATENCY + 3) && value_member < members;

  // Member in hand during the apply pass, which waits three cycles for the
  // common mode and the re-centering step, and ends one cycle after the last
  // member while its value is stored
  logic [ COUNT_W-1:0] apply_member;
  logic [SUBADC_W-1:0] apply_index;

  assign apply_member = count_q - 7'd3;
  assign apply_index  = SUBADC_W'(storage(NUM_LANES, SUBADC_W'(apply_member), pair_q, set_q));

  // Gears and settle events
  rsl_cal_gears #(
      .NUM_LANES(NUM_LANES)
  ) u_gears (
      .clk      (clk),
      .rst_n    (rst_n),
      .restart  (restart),
      .clear_taps(clear_taps),
      .cfg      (cfg),
      .count    (phase_q == U_APPLY && count_q > 7'd2 && count_q < members + 7'd3 && !abort),
      .quantity (quantity_q),
      .index    (apply_index),
      .sign     (sign_q[apply_member]),
      .check    (phase_q == U_GEAR && !abort),
      .set      (set_q),
      .pair_mode(pair_q),
      .shifting (shifting_q),
      .gear     (gear_q),
      .converged(converged)
  );

  // Coefficients, taps and trim moves. The tap pass clears the common mode in
  // its first cycle and proposes one member per cycle after it.
  logic propose_compare, propose_move, propose_tap;
  logic [ COUNT_W-1:0] move_member, tap_member;
  logic [SUBADC_W-1:0] propose_member;
  logic [         1:0] propose_sign;

  assign move_member = count_q - MOVE_START - 1'b1;
  assign tap_member = count_q - 1'b1;
  assign propose_compare = phase_q == U_COMPARE && value_valid;
  assign propose_move = phase_q == U_SIGN && (!averaging || average_final) &&
      count_q > MOVE_START && count_q <= members + MOVE_START;
  assign propose_tap = phase_q == U_TAP && count_q != '0;

  always_comb begin
    if (propose_tap) begin
      propose_member = SUBADC_W'(tap_member);
      propose_sign   = tap_step[tap_member[LANE_BITS-1:0]];
    end else begin
      propose_member = SUBADC_W'(propose_compare ? value_member : move_member);
      propose_sign   = sign_q[propose_member];
    end
  end

  rsl_cal_apply #(
      .NUM_LANES(NUM_LANES)
  ) u_apply (
      .clk(clk),
      .rst_n(rst_n),
      .init(init),
      .active_offset(active_offset),
      .active_gain(active_gain),
      .manual_tap(manual_tap),
      .trim_code(trim_code),
      .trim_center(cfg.trim_center),
      .trim_min(cfg.trim_min),
      .trim_max(cfg.trim_max),
      .tap_clamp(cfg.tap_clamp),
      .clear_changes(clear_changes),
      .abort(abort),
      .quantity(quantity_q),
      .step(step),
      .set_bits(set_bits),
      .clear_common(phase_q == U_BAND || phase_q == U_ESUM || (phase_q == U_TAP && count_q == '0)),
      .propose(propose_compare || propose_move || propose_tap),
      .propose_member(propose_member),
      .propose_index(SUBADC_W'(storage(NUM_LANES, propose_member, pair_q, set_q))),
      .propose_sign(propose_sign),
      .prepare(phase_q == U_APPLY && count_q == 7'd2),
      .apply(phase_q == U_APPLY && count_q > 7'd2 && count_q < members + 7'd3),
      .apply_member(SUBADC_W'(apply_member)),
      .apply_index(apply_index),
      .offset(offset),
      .gain(gain),
      .tap(tap),
      .coef_changed(coef_changed),
      .tap_range(tap_range),
      .trim_step(trim_step),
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
    end else if (abort) begin
      phase_q <= U_IDLE;
      done_q  <= 1'b0;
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
            end else if (run_tap) begin
              quantity_q <= Q_TAP;
              phase_q    <= U_TAP;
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
          if (skew.spacing_done) begin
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
          if (count_q == members + MOVE_START) begin
            count_q <= '0;
            phase_q <= (averaging && !average_final) ? U_NEXT : U_APPLY;
          end
        end

        U_TAP: begin
          count_q <= count_q + 1'b1;
          if (count_q == members) begin
            count_q <= '0;
            phase_q <= U_APPLY;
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
    end else if (active || read_valid_q) begin
      read_valid_q  <= read_en;
      read_member_q <= count_q;
    end
  end

  // Trim stop. Each sum of the sign pass enters it in the cycle of its wide
  // result, and its sign leaves STOP_LATENCY cycles later.
  logic stop_take;
  logic [COUNT_W-1:0] stop_member;
  logic stop_sign_valid;
  logic [SUBADC_W-1:0] stop_sign_member;
  logic [1:0] stop_sign;

  assign stop_member = count_q - COUNT_W'(WIDE_LATENCY);
  assign stop_take = phase_q == U_SIGN && (!averaging || average_final) &&
      count_q >= COUNT_W'(WIDE_LATENCY) && stop_member < members;

  rsl_cal_stop #(
      .NUM_LANES(NUM_LANES),
      .VALUE_W  (WIDE_W)
  ) u_stop (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear_all      (restart || drop_average),
      .abort          (abort),
      .check          (phase_q == U_NORM && count_q == '0 && !abort),
      .set            (set_q),
      .pair           (pair_q),
      .last_gear      (skew.last_gear),
      .window_log2_m10(cfg.window_log2_m10),
      .skew_average   (cfg.skew_average),
      .rescale        (skew.rescale),
      .take           (stop_take),
      .member         (SUBADC_W'(stop_member)),
      .index          (SUBADC_W'(storage(NUM_LANES, SUBADC_W'(stop_member), pair_q, set_q))),
      .value          (wide_result),
      .sign_valid     (stop_sign_valid),
      .sign_member    (stop_sign_member),
      .sign           (stop_sign)
  );

  // Working registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_q <= '0;
      band_q  <= '0;
      sign_q  <= '0;
    end else if (active) begin
      case (phase_q)
        U_SUM: begin
          if (count_q == members + COUNT_W'(WIDE_LATENCY)) begin
            total_q <= TOTAL_W'(wide_result);
          end
        end

        U_BAND: begin
          // Lr * ((step * W10 << (w - 10)) >> 15), and (step * total) >> 14
          if (quantity_q == Q_OFFSET && count_q == BAND_PRODUCT) begin
            band_q <= BAND_W'((WIDE_W'(product) >> (5'd25 - log2n)) << set_bits);
          end
          if (quantity_q == Q_GAIN && count_q == BAND_GAIN_END) begin
            band_q <= BAND_W'(wide_result >> GAIN_BAND_SHIFT);
          end
        end

        U_COMPARE: begin
          if (sign_valid) begin
            sign_q[sign_member] <= beyond_band ? compare_sign_q : 2'b00;
          end
        end

        U_SIGN: begin
          if (stop_sign_valid) begin
            sign_q[stop_sign_member] <= stop_sign;
          end
        end

        U_TAP: begin
          if (propose_tap) begin
            sign_q[tap_member] <= propose_sign;
          end
        end

        default: begin
        end
      endcase
    end
  end

  assign done = done_q;
  assign gear = gear_q;

endmodule
