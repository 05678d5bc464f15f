// Coefficient side of the calibration update of one group. It holds the
// offsets, gains and taps and collects the trim moves. For each sub-ADC of a
// set the datapath proposes a sign, from which we form the new value and the
// common mode of the set, and the apply pass then re-centers, clamps and
// stores. The common mode is complete three cycles after the last proposal,
// and a value is stored two cycles after its apply request. Taps step on the
// bandwidth rule's signs the way offsets step on theirs, and are then held
// within the tap clamp.
module rsl_cal_apply
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned SUBADC_W  = $clog2(2 * NUM_LANES),
    localparam int unsigned STEP_W    = 5
) (
    input logic clk,
    input logic rst_n,

    input logic [       1:0]                              init,
    input logic [       1:0][NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [       1:0][NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    input logic [       1:0][NUM_LANES-1:0][   TAP_W-1:0] manual_tap,
    input logic [       1:0][NUM_LANES-1:0][  TRIM_W-1:0] trim_code,
    input logic [TRIM_W-1:0]                              trim_center,
    input logic [TRIM_W-1:0]                              trim_min,
    input logic [TRIM_W-1:0]                              trim_max,
    input logic [      10:0]                              tap_clamp,
    input logic                                           clear_changes,
    input logic                                           abort,

    // Quantity in hand: 0 offset, 1 gain, 2 skew, 3 tap
    input logic [1:0] quantity,
    input logic [7:0] step,
    input logic [2:0] set_bits,
    input logic       clear_common,

    // Sign proposed for one sub-ADC, and its new value applied
    input logic                propose,
    input logic [SUBADC_W-1:0] propose_member,
    input logic [SUBADC_W-1:0] propose_index,
    input logic [         1:0] propose_sign,
    input logic                prepare,
    input logic                apply,
    input logic [SUBADC_W-1:0] apply_member,
    input logic [SUBADC_W-1:0] apply_index,

    output logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] offset,
    output logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] gain,
    output logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] tap,
    output logic [1:0]                              coef_changed,
    output logic                                    tap_range,
    output logic [1:0][NUM_LANES-1:0][  STEP_W-1:0] trim_step,
    output logic [1:0]                              skew_updated
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam int unsigned VALUE_W = 18;
  localparam int unsigned COMMON_W = 24;
  localparam logic [1:0] Q_OFFSET = 2'd0;
  localparam logic [1:0] Q_GAIN = 2'd1;
  localparam logic [1:0] Q_SKEW = 2'd2;
  localparam logic [1:0] Q_TAP = 2'd3;
  localparam logic [1:0] SIGN_PLUS = 2'b01;
  localparam logic [1:0] SIGN_MINUS = 2'b11;
  localparam int signed OFFSET_MIN = -512;
  localparam int signed OFFSET_MAX = 511;
  localparam int signed GAIN_MAX = 65535;

  typedef logic signed [VALUE_W-1:0] value_t;

  // Largest move the trim interface carries. Skew steps above it are cut to it.
  localparam value_t STEP_MAX = VALUE_W'(2 ** (STEP_W - 1) - 1);

  logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] offset_q;
  logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] gain_q;
  logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] tap_q;
  logic [1:0][NUM_LANES-1:0][  STEP_W-1:0] trim_step_q;
  logic [1:0] coef_changed_q, skew_updated_q;
  logic tap_range_q;
  value_t [NUM_SUBADC-1:0] value_q;
  logic signed [COMMON_W-1:0] common_q;

  value_t step_value, skew_step;

  assign step_value = VALUE_W'({1'b0, step});
  assign skew_step  = |step[7:STEP_W-1] ? STEP_MAX : step_value;

  // Present value of a coefficient or trim
  function automatic value_t present(logic [1:0] which, logic [SUBADC_W-1:0] index,
                                     logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] offsets,
                                     logic [1:0][NUM_LANES-1:0][GAIN_W-1:0] gains,
                                     logic [1:0][NUM_LANES-1:0][TAP_W-1:0] taps,
                                     logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trims);
    logic channel;
    logic [LANE_BITS-1:0] lane;
    channel = index[SUBADC_W-1];
    lane = index[LANE_BITS-1:0];
    case (which)
      Q_OFFSET: return VALUE_W'($signed(offsets[channel][lane]));
      Q_GAIN:   return VALUE_W'({1'b0, gains[channel][lane]});
      Q_TAP:    return VALUE_W'($signed(taps[channel][lane]));
      default:  return VALUE_W'({1'b0, trims[channel][lane]});
    endcase
  endfunction

  // Proposals: the present value is looked up in one cycle, the new value and
  // its share of the common mode are formed in the next, and the common mode
  // is summed in the third
  logic propose_q;
  logic [SUBADC_W-1:0] propose_member_q;
  logic [1:0] propose_sign_q;
  value_t current_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      propose_q        <= 1'b0;
      propose_member_q <= '0;
      propose_sign_q   <= '0;
      current_q        <= '0;
    end else begin
      propose_q <= propose && !clear_common;
      if (propose) begin
        propose_member_q <= propose_member;
        propose_sign_q   <= propose_sign;
        current_q        <= present(quantity, propose_index, offset_q, gain_q, tap_q, trim_code);
      end
    end
  end

  // An offset or tap follows the sign, a gain goes against it, and a trim moves one step
  value_t proposed;
  logic signed [COMMON_W-1:0] common_term;

  always_comb begin
    proposed = '0;
    common_term = '0;
    case (quantity)
      Q_OFFSET, Q_TAP: begin
        proposed = current_q;
        if (propose_sign_q == SIGN_PLUS) proposed = current_q + step_value;
        if (propose_sign_q == SIGN_MINUS) proposed = current_q - step_value;
        common_term = COMMON_W'(proposed);
      end
      Q_GAIN: begin
        proposed = current_q;
        if (propose_sign_q == SIGN_PLUS) proposed = current_q - step_value;
        if (propose_sign_q == SIGN_MINUS) proposed = current_q + step_value;
        common_term = COMMON_W'(proposed) - COMMON_W'(GAIN_UNITY);
      end
      default: begin
        if (propose_sign_q == SIGN_PLUS) proposed = skew_step;
        if (propose_sign_q == SIGN_MINUS) proposed = -skew_step;
        common_term = COMMON_W'(proposed) + COMMON_W'(current_q) - COMMON_W'({1'b0, trim_center});
      end
    endcase
  end

  logic signed [COMMON_W-1:0] common_term_q;
  logic common_valid_q;

  // Trims at a limit, and those whose move points past it
  logic at_min, at_max;
  logic at_min_q, at_max_q, past_min_q, past_max_q;

  assign at_min = current_q <= VALUE_W'({1'b0, trim_min});
  assign at_max = current_q >= VALUE_W'({1'b0, trim_max});

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_q        <= '0;
      common_q       <= '0;
      common_term_q  <= '0;
      common_valid_q <= 1'b0;
      at_min_q       <= 1'b0;
      at_max_q       <= 1'b0;
      past_min_q     <= 1'b0;
      past_max_q     <= 1'b0;
    end else if (clear_common) begin
      common_q       <= '0;
      common_valid_q <= 1'b0;
      at_min_q       <= 1'b0;
      at_max_q       <= 1'b0;
      past_min_q     <= 1'b0;
      past_max_q     <= 1'b0;
    end else begin
      common_valid_q <= propose_q;
      if (propose_q) begin
        value_q[propose_member_q] <= proposed;
        common_term_q <= common_term;
        at_min_q <= at_min_q || at_min;
        at_max_q <= at_max_q || at_max;
        past_min_q <= past_min_q || (at_min && proposed < 0);
        past_max_q <= past_max_q || (at_max && proposed > 0);
      end
      if (common_valid_q) begin
        common_q <= common_q + common_term_q;
      end
    end
  end

  // Re-centering: offsets, gains and taps by one step once the common mode
  // reaches Lr steps, trims by one code once it reaches Lr codes. The step is
  // subtracted from every value. Trims re-center away from a limit that a
  // trim would be pushed past, and never toward a limit that a trim sits at.
  logic signed [COMMON_W-1:0] common_limit;
  value_t recenter_step, recenter_step_q;

  always_comb begin
    if (quantity != Q_SKEW) begin
      common_limit  = COMMON_W'({1'b0, step}) <<< set_bits;
      recenter_step = step_value;
    end else begin
      common_limit  = COMMON_W'(1) <<< set_bits;
      recenter_step = VALUE_W'(1);
    end
    if (common_q < common_limit && -common_q < common_limit) begin
      recenter_step = '0;
    end else if (common_q < 0) begin
      recenter_step = -recenter_step;
    end

    if (quantity == Q_SKEW) begin
      if (past_min_q) begin
        recenter_step = -VALUE_W'(1);
      end else if (past_max_q) begin
        recenter_step = VALUE_W'(1);
      end
      if ((at_min_q && at_max_q) || (recenter_step > 0 && at_min_q) ||
          (recenter_step < 0 && at_max_q)) begin
        recenter_step = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recenter_step_q <= '0;
    end else if (prepare) begin
      recenter_step_q <= recenter_step;
    end
  end

  value_t tap_limit;

  assign tap_limit = VALUE_W'({1'b0, tap_clamp});

  // Apply: the re-centered value is registered, then clamped and stored
  logic apply_q;
  logic [SUBADC_W-1:0] apply_index_q;
  value_t moved_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      apply_q       <= 1'b0;
      apply_index_q <= '0;
      moved_q       <= '0;
    end else begin
      apply_q <= apply && !abort;
      if (apply) begin
        apply_index_q <= apply_index;
        moved_q       <= value_q[apply_member] - recenter_step_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offset_q       <= '0;
      gain_q         <= {NUM_SUBADC{GAIN_UNITY}};
      tap_q          <= '0;
      trim_step_q    <= '0;
      coef_changed_q <= '0;
      skew_updated_q <= '0;
      tap_range_q    <= 1'b0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (init[ch]) offset_q[ch] <= active_offset[ch];
        if (init[ch]) gain_q[ch] <= active_gain[ch];
        if (init[ch]) tap_q[ch] <= manual_tap[ch];
      end
      if (clear_changes) begin
        trim_step_q    <= '0;
        coef_changed_q <= '0;
        skew_updated_q <= '0;
        tap_range_q    <= 1'b0;
      end

      if (apply_q && !abort) begin
        value_t moved;
        logic channel;
        logic [LANE_BITS-1:0] lane;
        channel = apply_index_q[SUBADC_W-1];
        lane = apply_index_q[LANE_BITS-1:0];
        moved = moved_q;
        case (quantity)
          Q_OFFSET: begin
            if (moved < VALUE_W'(OFFSET_MIN)) moved = VALUE_W'(OFFSET_MIN);
            if (moved > VALUE_W'(OFFSET_MAX)) moved = VALUE_W'(OFFSET_MAX);
            if (OFFSET_W'(moved) != offset_q[channel][lane]) coef_changed_q[channel] <= 1'b1;
            offset_q[channel][lane] <= OFFSET_W'(moved);
          end
          Q_GAIN: begin
            if (moved < 0) moved = '0;
            if (moved > VALUE_W'(GAIN_MAX)) moved = VALUE_W'(GAIN_MAX);
            if (GAIN_W'(moved) != gain_q[channel][lane]) coef_changed_q[channel] <= 1'b1;
            gain_q[channel][lane] <= GAIN_W'(moved);
          end
          Q_TAP: begin
            if (moved > tap_limit) begin
              moved = tap_limit;
              tap_range_q <= 1'b1;
            end
            if (moved < -tap_limit) begin
              moved = -tap_limit;
              tap_range_q <= 1'b1;
            end
            if (TAP_W'(moved) != tap_q[channel][lane]) coef_changed_q[channel] <= 1'b1;
            tap_q[channel][lane] <= TAP_W'(moved);
          end
          default: begin
            if (moved < -skew_step) moved = -skew_step;
            if (moved > skew_step) moved = skew_step;
            skew_updated_q[channel] <= 1'b1;
            trim_step_q[channel][lane] <= STEP_W'(moved);
          end
        endcase
      end
    end
  end

  assign offset = offset_q;
  assign gain = gain_q;
  assign tap = tap_q;
  assign coef_changed = coef_changed_q;
  assign tap_range = tap_range_q;
  assign trim_step = trim_step_q;
  assign skew_updated = skew_updated_q;

endmodule
