// Gear-3 trim stop of the calibration update. Each sub-ADC keeps the direction
// of its last move, the size of the sum that made it, a hold size and a hold
// count. The skew sign pass streams one sum per cycle through a five-stage
// pipe (byte flags, magnitude, bit length, eight leading bits, then the rule),
// and below the last gear the pipe passes the plain sign. The unit also keeps
// the window length and SKEW_AVERAGE of each set's last skew update, and clears
// the stop state of the set in hand when either changes or the gear is below 3.
module rsl_cal_stop
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    parameter  int unsigned VALUE_W   = 96,
    localparam int unsigned SUBADC_W  = $clog2(2 * NUM_LANES)
) (
    input logic clk,
    input logic rst_n,

    // Clears of every set, and the abort of a pass that leaves the state alone
    input logic clear_all,
    input logic abort,

    // Scale check, once per skew update of the set in hand
    input  logic       check,
    input  logic       set,
    input  logic       pair,
    input  logic       last_gear,
    input  logic [3:0] window_log2_m10,
    input  logic [3:0] skew_average,
    output logic       rescale,

    // One sum per cycle from the sign pass
    input logic                take,
    input logic [SUBADC_W-1:0] member,
    input logic [SUBADC_W-1:0] index,
    input logic [ VALUE_W-1:0] value,

    // Sign of each sum, four cycles after it was taken
    output logic                sign_valid,
    output logic [SUBADC_W-1:0] sign_member,
    output logic [         1:0] sign
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned LENGTH_W = 7;
  localparam int unsigned LEAD_BITS = 8;
  localparam int unsigned SIZE_W = LENGTH_W + LEAD_BITS;
  localparam int unsigned HOLD_COUNT_W = 4;
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned NUM_GROUPS = (VALUE_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned WIDE_W = NUM_GROUPS * GROUP_W;
  localparam int unsigned GROUP_INDEX_W = $clog2(NUM_GROUPS);
  localparam int unsigned SCALE_W = 8;
  localparam int unsigned NUM_STAGES = 4;
  localparam logic [1:0] SIGN_ZERO = 2'b00;
  localparam logic [1:0] SIGN_PLUS = 2'b01;
  localparam logic [1:0] SIGN_MINUS = 2'b11;
  localparam logic [HOLD_COUNT_W-1:0] HOLD_LAST = '1;

  typedef logic [SIZE_W-1:0] size_t;

  // Set membership of each bank index
  logic [NUM_SUBADC-1:0] in_set;

  assign in_set = NUM_SUBADC'(set_members(NUM_LANES, pair, set));

  // Window length and effective SKEW_AVERAGE of each set's last skew update
  logic [1:0][SCALE_W-1:0] scale_q;
  logic [SCALE_W-1:0] scale;
  logic clear_set;

  assign scale = {window_log2_m10, skew_average == '0 ? 4'd1 : skew_average};
  assign rescale = check && scale != scale_q[set];
  assign clear_set = check && (rescale || !last_gear);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_q <= '0;
    end else if (check) begin
      scale_q[set] <= scale;
    end
  end

  // Pipe tags
  typedef struct packed {
    logic valid;
    logic stop;
    logic [SUBADC_W-1:0] member;
    logic [SUBADC_W-1:0] index;
  } tag_t;

  tag_t [NUM_STAGES-1:0] tag_q;
  logic pipe_enable;

  always_comb begin
    pipe_enable = take;
    for (int stage = 0; stage < NUM_STAGES; stage++) begin
      pipe_enable = pipe_enable || tag_q[stage].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_q <= '0;
    end else if (abort) begin
      tag_q <= '0;
    end else if (pipe_enable) begin
      tag_q <= {
        tag_q[NUM_STAGES-2:0],
        tag_t'{valid: take, stop: last_gear, member: member, index: index}
      };
    end
  end

  // Stage 1: the sum and a nonzero flag per byte. The magnitude of a negative
  // sum flips every bit above its lowest one, and the byte flags keep that
  // prefix short enough for the next cycle. A sum that does not fill its top
  // byte is sign-extended.
  logic [WIDE_W-1:0] value_wide;
  logic [WIDE_W-1:0] value_q;
  logic [NUM_GROUPS-1:0] group_any_q;

  assign value_wide = WIDE_W'($signed(value));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      value_q     <= '0;
      group_any_q <= '0;
    end else if (pipe_enable) begin
      value_q <= value_wide;
      for (int g = 0; g < NUM_GROUPS; g++) begin
        group_any_q[g] <= |value_wide[g*GROUP_W+:GROUP_W];
      end
    end
  end

  // Stage 2: sign and magnitude, |a| = -a for a negative sum
  logic [WIDE_W-1:0] magnitude;
  logic [1:0] value_sign;

  always_comb begin
    logic below;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      below = 1'b0;
      for (int h = 0; h < g; h++) begin
        below = below | group_any_q[h];
      end
      for (int i = 0; i < GROUP_W; i++) begin
        magnitude[g*GROUP_W+i] = value_q[WIDE_W-1] && below ? !value_q[g*GROUP_W+i] : value_q[g*GROUP_W+i];
        below = below | value_q[g*GROUP_W+i];
      end
    end
    value_sign = value_q[WIDE_W-1] ? SIGN_MINUS : (|group_any_q ? SIGN_PLUS : SIGN_ZERO);
  end

  logic [1:0] magnitude_sign_q;
  logic [WIDE_W-1:0] magnitude_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      magnitude_sign_q <= '0;
      magnitude_q      <= '0;
    end else if (pipe_enable) begin
      magnitude_sign_q <= value_sign;
      magnitude_q      <= magnitude;
    end
  end

  // Stage 3: bit length, from the highest nonzero byte and its highest bit
  logic [LENGTH_W-1:0] length;

  always_comb begin
    logic [NUM_GROUPS-1:0][2:0] position;
    logic [GROUP_INDEX_W-1:0] group;
    logic found;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      position[g] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        if (magnitude_q[g*GROUP_W+i]) begin
          position[g] = 3'(i);
        end
      end
    end
    group = '0;
    found = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (|magnitude_q[g*GROUP_W+:GROUP_W]) begin
        group = GROUP_INDEX_W'(g);
        found = 1'b1;
      end
    end
    length = found ? {group, position[group]} + 1'b1 : '0;
  end

  logic [1:0] length_sign_q;
  logic [LENGTH_W-1:0] length_q;
  logic [WIDE_W-1:0] length_magnitude_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      length_sign_q      <= '0;
      length_q           <= '0;
      length_magnitude_q <= '0;
    end else if (pipe_enable) begin
      length_sign_q      <= magnitude_sign_q;
      length_q           <= length;
      length_magnitude_q <= magnitude_q;
    end
  end

  // Stage 4: the eight leading bits, or the whole value below 256
  logic [LEAD_BITS-1:0] leading;

  always_comb begin
    logic [LENGTH_W-1:0] drop;
    drop = length_q > LENGTH_W'(LEAD_BITS) ? length_q - LENGTH_W'(LEAD_BITS) : '0;
    leading = LEAD_BITS'(length_magnitude_q >> drop);
  end

  logic [1:0] size_sign_q;
  size_t size_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      size_sign_q <= '0;
      size_q      <= '0;
    end else if (pipe_enable) begin
      size_sign_q <= length_sign_q;
      size_q      <= {length_q, leading};
    end
  end

  // Stage 5 reads the tag that left the pipe
  tag_t rule_tag;

  assign rule_tag = tag_q[NUM_STAGES-1];

  // Stage 5: the stop rule. A size is its bit length over its leading bits,
  // so sizes compare as plain numbers.
  logic [NUM_SUBADC-1:0][1:0] direction_q;
  size_t [NUM_SUBADC-1:0] last_size_q, hold_q;
  logic [NUM_SUBADC-1:0][HOLD_COUNT_W-1:0] hold_count_q;

  logic [1:0] direction, direction_next;
  size_t last_size, hold, last_size_next, hold_next;
  logic [HOLD_COUNT_W-1:0] hold_count, hold_count_next;
  logic [1:0] stop_sign;

  assign direction = direction_q[rule_tag.index];
  assign last_size = last_size_q[rule_tag.index];
  assign hold = hold_q[rule_tag.index];
  assign hold_count = hold_count_q[rule_tag.index];

  always_comb begin
    direction_next = direction;
    last_size_next = last_size;
    hold_next = hold;
    hold_count_next = hold_count;
    stop_sign = SIGN_ZERO;

    if (size_sign_q == SIGN_ZERO) begin
      stop_sign = SIGN_ZERO;
    end else if (hold != '0) begin
      if (size_q > hold) begin
        stop_sign = size_sign_q;
        hold_next = '0;
        direction_next = size_sign_q;
        last_size_next = size_q;
      end else if (hold_count == HOLD_LAST) begin
        // A hold that lasts forgets its sizes, which may belong to another input level
        direction_next = SIGN_ZERO;
        last_size_next = '0;
        hold_next = '0;
        hold_count_next = '0;
      end else begin
        hold_count_next = hold_count + 1'b1;
      end
    end else if (direction != SIGN_ZERO && size_sign_q != direction) begin
      hold_count_next = '0;
      if (size_q > last_size) begin
        stop_sign = size_sign_q;
        hold_next = size_q;
      end else begin
        hold_next = last_size;
      end
    end else begin
      stop_sign = size_sign_q;
      direction_next = size_sign_q;
      last_size_next = size_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      direction_q  <= '0;
      last_size_q  <= '0;
      hold_q       <= '0;
      hold_count_q <= '0;
    end else if (clear_set) begin
      for (int i = 0; i < NUM_SUBADC; i++) begin
        if (in_set[i]) begin
          direction_q[i]  <= '0;
          last_size_q[i]  <= '0;
          hold_q[i]       <= '0;
          hold_count_q[i] <= '0;
        end
      end
    end else if (rule_tag.valid && rule_tag.stop && !abort) begin
      direction_q[rule_tag.index]  <= direction_next;
      last_size_q[rule_tag.index]  <= last_size_next;
      hold_q[rule_tag.index]       <= hold_next;
      hold_count_q[rule_tag.index] <= hold_count_next;
    end
  end

  assign sign_valid  = rule_tag.valid;
  assign sign_member = rule_tag.member;
  assign sign        = rule_tag.stop ? stop_sign : size_sign_q;

endmodule
