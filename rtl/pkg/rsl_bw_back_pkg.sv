// Formats, phases and turn helpers of the bandwidth rule's back half
package rsl_bw_back_pkg;

  import rsl_bw_pkg::MULT_A_W;
  import rsl_bw_pkg::MULT_B_W;
  import rsl_bw_pkg::WIDE_W;
  import rsl_bw_pkg::RHO_BITS;

  // Stored sums of a set
  localparam int unsigned GATE_W = 41;
  localparam int unsigned GAIN_W = 42;
  localparam int unsigned SUM_W = 64;

  // Sixteen multiplier slots per mode, and the cycles from a job's issue to its
  // operands at the multiplier
  localparam int unsigned SLOT_W = 4;
  localparam int unsigned OPERAND_STAGES = 3;

  localparam int unsigned HELD_W = MULT_B_W;
  localparam int unsigned WORK_W = 32;
  localparam int unsigned TOTAL_W = 36;

  typedef logic signed [HELD_W-1:0] held_t;
  typedef logic signed [HELD_W:0] pair_t;
  typedef logic signed [WORK_W-1:0] work_t;
  typedef logic signed [TOTAL_W-1:0] total_t;

  localparam held_t HELD_MAX = {1'b0, {(HELD_W - 1) {1'b1}}};
  localparam held_t HELD_MIN = {1'b1, {(HELD_W - 1) {1'b0}}};

  // Residual and tap term shifts out of the wide adder, and the bend of rho
  localparam int unsigned RESIDUAL_SHIFT = 19;
  localparam int unsigned TAP_SHIFT = 11;
  localparam int unsigned BEND_W = RHO_BITS + 3;

  // Product roundings
  localparam int unsigned TURN_SHIFT = 19;
  localparam int unsigned WEIGHT_SHIFT = 17;
  localparam int unsigned KAPPA_SHIFT = 12;
  localparam int unsigned SPREAD_SQUARE_SHIFT = 16;
  localparam int unsigned GATE_SHIFT = 7;

  // Spread threshold scale, gate and step bounds
  localparam int unsigned SPREAD_SHIFT = 9;
  localparam int unsigned GATE_BITS = 12;
  localparam int unsigned STEP_BITS = 16;

  // Tap DFT fraction bits
  localparam int unsigned TAP_DFT_FRAC = 4;

  // Multiplier constants: 1/sqrt(2) at 2^-19, 1/kappa at 2^-12 and rho of one at 2^-17
  localparam logic signed [MULT_A_W-1:0] HALF_ROOT = 20'sd370728;
  localparam logic signed [MULT_A_W-1:0] INVERSE_KAPPA = 20'sd346368;
  localparam logic signed [MULT_A_W-1:0] RHO_UNITY = 20'sd131072;

  typedef enum logic [3:0] {
    B_IDLE,
    B_PREP,
    B_LAG,
    B_TURN_FIRST,
    B_EXACT,
    B_TURN_SECOND,
    B_SCALE,
    B_GATE,
    B_TERMS,
    B_PARTS,
    B_STEP
  } phase_e;

  // What a wide result is written to
  typedef enum logic [3:0] {
    WIDE_OTHERS,
    WIDE_TAP_ONE,
    WIDE_TAP_LAG,
    WIDE_GATE,
    WIDE_TOTAL,
    WIDE_RESIDUAL_RE,
    WIDE_RESIDUAL_IM,
    WIDE_GAIN,
    WIDE_SUM_RE,
    WIDE_SUM_IM
  } wide_e;

  // Exact sums after the first turn phase, one after another on each mode
  // part's accumulator: the turns by z^-1 of the DFT halves, the lag terms and
  // the tap terms by z and z^m, then the chains with up to three terms each.
  // A sum loads its base, adds a term a cycle, and is copied out in the cycle
  // after its last term, when the next sum loads.
  typedef enum logic [3:0] {
    X_DFT_X,
    X_DFT_ONE,
    X_DFT_TAP,
    X_LAG_ONE,
    X_TAP_ONE,
    X_LAG_OWN,
    X_TAP_OWN,
    X_CHAIN_GAIN,
    X_CHAIN_X,
    X_CHAIN_TAP,
    X_NONE
  } exact_e;

  localparam int unsigned NUM_EXACT = 10;

  function automatic int unsigned exact_terms(int unsigned sum);
    return sum >= int'(X_CHAIN_GAIN) ? 3 : 1;
  endfunction

  function automatic int unsigned exact_start(int unsigned sum);
    int unsigned start;
    start = 0;
    for (int unsigned i = 0; i < sum; i++) begin
      start += exact_terms(i) + 1;
    end
    return start;
  endfunction

  localparam int unsigned EXACT_STEPS = exact_start(NUM_EXACT) + 1;
  localparam int unsigned EXACT_W = $clog2(EXACT_STEPS);

  function automatic int unsigned num_gate_lags(int unsigned lanes);
    return lanes == 4 ? 3 : 2;
  endfunction

  // Field widths of a mode, a prep step and a job
  function automatic int unsigned mode_width(int unsigned lanes);
    return $clog2(lanes / 2);
  endfunction

  function automatic int unsigned prep_width(int unsigned lanes);
    return $clog2(lanes / 2 + 1);
  endfunction

  function automatic int unsigned job_width(int unsigned lanes);
    return mode_width(lanes) + SLOT_W;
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

  // Sum and difference of two held values, at the one bit more that they need
  function automatic pair_t pair_sum(held_t a, held_t b);
    return pair_t'(a) + pair_t'(b);
  endfunction

  function automatic pair_t pair_difference(held_t a, held_t b);
    return pair_t'(a) - pair_t'(b);
  endfunction

  // Local sums of WORK_W bits are kept as two limbs of LIMB_W bits. The low
  // limb's carry out is registered and goes into the high limb with the next
  // add, so no carry chain is longer than a limb, and resolve() takes in the
  // last one.
  localparam int unsigned LIMB_W = WORK_W / 2;

  function automatic logic [WORK_W:0] limb_add(work_t base, work_t term, logic term_carry,
                                               logic low_carry);
    logic [LIMB_W:0] low;
    logic [WORK_W-LIMB_W-1:0] high;
    low  = {1'b0, base[LIMB_W-1:0]} + {1'b0, term[LIMB_W-1:0]} + (LIMB_W + 1)'(term_carry);
    high = base[WORK_W-1:LIMB_W] + term[WORK_W-1:LIMB_W] + (WORK_W - LIMB_W)'(low_carry);
    return {low[LIMB_W], high, low[LIMB_W-1:0]};
  endfunction

  function automatic work_t resolve(work_t value, logic low_carry);
    return {value[WORK_W-1:LIMB_W] + (WORK_W - LIMB_W)'(low_carry), value[LIMB_W-1:0]};
  endfunction

  // Each helper below reads only the bits that its test, pick or sign depends on
  // verilator lint_off UNUSEDSIGNAL

  // Holds by the bits above the target width, so no compare chain is built
  function automatic logic fits_held(total_t value);
    return value[TOTAL_W-1:HELD_W-1] == '0 || value[TOTAL_W-1:HELD_W-1] == '1;
  endfunction

  function automatic held_t hold_held(total_t value);
    if (fits_held(value)) return value[HELD_W-1:0];
    return value[TOTAL_W-1] ? HELD_MIN : HELD_MAX;
  endfunction

  function automatic logic signed [MULT_A_W-1:0] hold_port(total_t value);
    if (value[TOTAL_W-1:MULT_A_W-1] == '0 || value[TOTAL_W-1:MULT_A_W-1] == '1)
      return value[MULT_A_W-1:0];
    return value[TOTAL_W-1] ? {1'b1, {(MULT_A_W - 1) {1'b0}}} : {1'b0, {(MULT_A_W - 1) {1'b1}}};
  endfunction

  function automatic logic signed [SUM_W-1:0] hold_sum(logic [WIDE_W-1:0] value);
    if (value[WIDE_W-1:SUM_W-1] == '0 || value[WIDE_W-1:SUM_W-1] == '1)
      return $signed(value[SUM_W-1:0]);
    return value[WIDE_W-1] ? {1'b1, {(SUM_W - 1) {1'b0}}} : {1'b0, {(SUM_W - 1) {1'b1}}};
  endfunction

  // Angle of z^power for mode v in eighths of a turn. Even eighths turn exactly.
  // The lane count is a power of two, so the low bits of v power are the angle.
  function automatic logic [2:0] angle(int unsigned lanes, int unsigned v, int power);
    logic [2:0] turn;
    turn = 3'(int'(v) * power);
    return lanes == 4 ? {turn[1:0], 1'b0} : turn;
  endfunction

  function automatic logic odd(int unsigned lanes, int unsigned v, int power);
    return (angle(lanes, v, power) & 3'd1) != 3'd0;
  endfunction

  // An exact turn takes re or im with a sign: (re, im), (-im, re), (-re, -im), (im, -re)
  function automatic logic pick_im(logic [2:0] eighth, logic part);
    return eighth[1] ^ part;
  endfunction

  function automatic logic pick_negative(logic [2:0] eighth, logic part);
    return part ? eighth[2] : eighth[2] ^ eighth[1];
  endfunction

  // base plus part of value z^eighth for an even eighth, one adder
  function automatic total_t turn_add(total_t base, total_t re, total_t im, logic [2:0] eighth,
                                      logic part);
    total_t picked;
    picked = pick_im(eighth, part) ? im : re;
    return pick_negative(eighth, part) ? base - picked : base + picked;
  endfunction

  // At an odd eighth, 2 cos and 2 sin are +-1 and the part is +-(re +- im). The
  // multiplier takes hold(part) times 1/sqrt(2). A negative part goes to the
  // multiplier as y times -1/sqrt(2) instead of being negated, except where
  // the hold of -y saturates.
  function automatic logic odd_negative(logic [2:0] eighth, logic part);
    return part ? eighth[2] : eighth[2] ^ eighth[1];
  endfunction

  function automatic logic odd_minus(logic [2:0] eighth, logic part);
    return part ? eighth[1] : !eighth[1];
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
