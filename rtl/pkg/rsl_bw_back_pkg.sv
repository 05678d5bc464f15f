// Formats, phases and turn helpers of the bandwidth rule's back half
package rsl_bw_back_pkg;

  import rsl_bw_pkg::MULT_A_W;
  import rsl_bw_pkg::MULT_B_W;
  import rsl_bw_pkg::WIDE_W;

  // Stored sums of a set
  localparam int unsigned GATE_W = 41;
  localparam int unsigned GAIN_W = 42;
  localparam int unsigned SUM_W = 64;

  // Sixteen multiplier slots per mode
  localparam int unsigned SLOT_W = 4;

  localparam int unsigned HELD_W = MULT_B_W;
  localparam int unsigned WORK_W = 32;

  typedef logic signed [HELD_W-1:0] held_t;
  typedef logic signed [WORK_W-1:0] work_t;
  // Wide enough for every product and sum of the back half before its hold
  typedef logic signed [49:0] long_t;

  typedef enum logic [3:0] {
    B_IDLE,
    B_PREP,
    B_LAG,
    B_TURN_FIRST,
    B_CHAIN,
    B_TURN_SECOND,
    B_SCALE,
    B_GATE,
    B_TERMS,
    B_PARTS,
    B_STEP
  } phase_e;

  function automatic int unsigned num_gate_lags(int unsigned lanes);
    return lanes == 4 ? 3 : 2;
  endfunction

  // Rows of c_m, d_m and w_m
  function automatic int unsigned row_c(int unsigned lag);
    return 3 * lag - 2;
  endfunction

  function automatic int unsigned row_d(int unsigned lag);
    return 3 * lag - 1;
  endfunction

  function automatic int unsigned row_w(int unsigned lag);
    return 3 * lag;
  endfunction

  // Holds and rounding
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
  function automatic logic [2:0] angle(int unsigned lanes, int unsigned v, int power);
    int turn;
    turn = (int'(v) * power) % int'(lanes);
    if (turn < 0) turn += int'(lanes);
    return 3'(turn * (8 / lanes));
  endfunction

  function automatic logic odd(int unsigned lanes, int unsigned v, int power);
    return (angle(lanes, v, power) & 3'd1) != 3'd0;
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

  // Sum over i < lag of value z^i, leaving out i = 1 unless with_first is set.
  // Only i = 1 can fall on an odd eighth for the product lags of either build.
  function automatic long_t chain_rest(int unsigned lanes, held_t re, held_t im, int unsigned v,
                                       int lag, logic part, logic with_first);
    long_t sum;
    sum = 0;
    for (int i = 0; i < 4; i++) begin
      if (i < lag && (i != 1 || with_first)) begin
        sum += exact_turn(long_t'(re), long_t'(im), angle(lanes, v, i), part);
      end
    end
    return sum;
  endfunction

endpackage
