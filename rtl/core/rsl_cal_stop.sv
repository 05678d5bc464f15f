// Gear-3 trim stop of the calibration update. Each sub-ADC keeps the direction
// of its last move, the size of the sum that made it, a hold size and a hold
// count, and the skew sign pass streams one sum per cycle through a four-stage
// pipe: magnitude, bit length, eight leading bits, then the rule itself. Below
// the last gear the pipe passes the plain sign. The unit also keeps the window
// length and SKEW_AVERAGE of each set's last skew update, and clears the stop
// state of the set in hand when either changes or when the gear is below 3.
module rsl_cal_stop #(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned SUBADC_W  = $clog2(2 * NUM_LANES),
    localparam int unsigned WIDE_W    = 96
) (
    input logic clk,
    input logic rst_n,

    // Clears of every set
    input logic clear_all,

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
    input logic                stop,
    input logic [SUBADC_W-1:0] member,
    input logic [SUBADC_W-1:0] index,
    input logic [  WIDE_W-1:0] value,

    // Sign of each sum, three cycles after it was taken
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
  localparam int unsigned NUM_GROUPS = WIDE_W / GROUP_W;
  localparam int unsigned GROUP_INDEX_W = $clog2(NUM_GROUPS);
  localparam int unsigned SCALE_W = 8;
  localparam logic [1:0] SIGN_ZERO = 2'b00;
  localparam logic [1:0] SIGN_PLUS = 2'b01;
  localparam logic [1:0] SIGN_MINUS = 2'b11;
  localparam logic [HOLD_COUNT_W-1:0] HOLD_LAST = '1;

  typedef logic [SIZE_W-1:0] size_t;

  // Set membership of each bank index
  logic [NUM_SUBADC-1:0] in_set;

  always_comb begin
    for (int i = 0; i < NUM_SUBADC; i++) begin
      in_set[i] = pair || ((i >= NUM_LANES) == set);
    end
  end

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

  // Stage 1: sign and magnitude. The negation runs on a prefix OR of the
  // bits below each position, so no 96-bit carry chain is needed.
  logic [WIDE_W-1:0] any_below;
  logic [WIDE_W-1:0] magnitude;
  logic [1:0] value_sign;

  always_comb begin
    logic [WIDE_W-1:0] prefix;
    prefix = value;
    for (int distance = 1; distance < WIDE_W; distance = 2 * distance) begin
      prefix = prefix | (prefix << distance);
    end
    any_below  = prefix << 1;
    value_sign = value[WIDE_W-1] ? SIGN_MINUS : (prefix[WIDE_W-1] ? SIGN_PLUS : SIGN_ZERO);
    magnitude  = value[WIDE_W-1] ? value ^ any_below : value;
  end

  logic first_valid_q, first_stop_q;
  logic [SUBADC_W-1:0] first_member_q, first_index_q;
  logic [1:0] first_sign_q;
  logic [WIDE_W-1:0] first_magnitude_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid_q     <= 1'b0;
      first_stop_q      <= 1'b0;
      first_member_q    <= '0;
      first_index_q     <= '0;
      first_sign_q      <= '0;
      first_magnitude_q <= '0;
    end else begin
      first_valid_q <= take;
      if (take) begin
        first_stop_q      <= stop;
        first_member_q    <= member;
        first_index_q     <= index;
        first_sign_q      <= value_sign;
        first_magnitude_q <= magnitude;
      end
    end
  end

  // Stage 2: bit length, from the highest nonzero byte and its highest bit
  logic [LENGTH_W-1:0] length;

  always_comb begin
    logic [NUM_GROUPS-1:0][2:0] position;
    logic [GROUP_INDEX_W-1:0] group;
    logic found;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      position[g] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        if (first_magnitude_q[g*GROUP_W+i]) begin
          position[g] = 3'(i);
        end
      end
    end
    group = '0;
    found = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      if (|first_magnitude_q[g*GROUP_W+:GROUP_W]) begin
        group = GROUP_INDEX_W'(g);
        found = 1'b1;
      end
    end
    length = found ? {group, position[group]} + 1'b1 : '0;
  end

  logic second_valid_q, second_stop_q;
  logic [SUBADC_W-1:0] second_member_q, second_index_q;
  logic [1:0] second_sign_q;
  logic [LENGTH_W-1:0] second_length_q;
  logic [WIDE_W-1:0] second_magnitude_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid_q     <= 1'b0;
      second_stop_q      <= 1'b0;
      second_member_q    <= '0;
      second_index_q     <= '0;
      second_sign_q      <= '0;
      second_length_q    <= '0;
      second_magnitude_q <= '0;
    end else begin
      second_valid_q <= first_valid_q;
      if (first_valid_q) begin
        second_stop_q      <= first_stop_q;
        second_member_q    <= first_member_q;
        second_index_q     <= first_index_q;
        second_sign_q      <= first_sign_q;
        second_length_q    <= length;
        second_magnitude_q <= first_magnitude_q;
      end
    end
  end

  // Stage 3: the eight leading bits, or the whole value below 256
  logic [LEAD_BITS-1:0] leading;

  always_comb begin
    logic [LENGTH_W-1:0] drop;
    drop = second_length_q > LENGTH_W'(LEAD_BITS) ? second_length_q - LENGTH_W'(LEAD_BITS) : '0;
    leading = LEAD_BITS'(second_magnitude_q >> drop);
  end

  logic third_valid_q, third_stop_q;
  logic [SUBADC_W-1:0] third_member_q, third_index_q;
  logic [1:0] third_sign_q;
  size_t third_size_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      third_valid_q  <= 1'b0;
      third_stop_q   <= 1'b0;
      third_member_q <= '0;
      third_index_q  <= '0;
      third_sign_q   <= '0;
      third_size_q   <= '0;
    end else begin
      third_valid_q <= second_valid_q;
      if (second_valid_q) begin
        third_stop_q   <= second_stop_q;
        third_member_q <= second_member_q;
        third_index_q  <= second_index_q;
        third_sign_q   <= second_sign_q;
        third_size_q   <= {second_length_q, leading};
      end
    end
  end

  // Stage 4: the stop rule. A size is its bit length over its leading bits,
  // so sizes compare as plain numbers.
  logic [NUM_SUBADC-1:0][1:0] direction_q;
  size_t [NUM_SUBADC-1:0] left_q, hold_q;
  logic [NUM_SUBADC-1:0][HOLD_COUNT_W-1:0] hold_count_q;

  logic [1:0] direction, direction_next;
  size_t left, hold, left_next, hold_next;
  logic [HOLD_COUNT_W-1:0] hold_count, hold_count_next;
  logic [1:0] stop_sign;

  assign direction = direction_q[third_index_q];
  assign left = left_q[third_index_q];
  assign hold = hold_q[third_index_q];
  assign hold_count = hold_count_q[third_index_q];

  always_comb begin
    direction_next = direction;
    left_next = left;
    hold_next = hold;
    hold_count_next = hold_count;
    stop_sign = SIGN_ZERO;

    if (third_sign_q == SIGN_ZERO) begin
      stop_sign = SIGN_ZERO;
    end else if (hold != '0) begin
      if (third_size_q > hold) begin
        stop_sign = third_sign_q;
        hold_next = '0;
        direction_next = third_sign_q;
        left_next = third_size_q;
      end else if (hold_count == HOLD_LAST) begin
        // A hold that lasts forgets its sizes, which may belong to another input level
        direction_next = SIGN_ZERO;
        left_next = '0;
        hold_next = '0;
        hold_count_next = '0;
      end else begin
        hold_count_next = hold_count + 1'b1;
      end
    end else if (direction != SIGN_ZERO && third_sign_q != direction) begin
      hold_count_next = '0;
      if (third_size_q > left) begin
        stop_sign = third_sign_q;
        hold_next = third_size_q;
      end else begin
        hold_next = left;
      end
    end else begin
      stop_sign = third_sign_q;
      direction_next = third_sign_q;
      left_next = third_size_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear_all) begin
      direction_q  <= '0;
      left_q       <= '0;
      hold_q       <= '0;
      hold_count_q <= '0;
    end else if (clear_set) begin
      for (int i = 0; i < NUM_SUBADC; i++) begin
        if (in_set[i]) begin
          direction_q[i]  <= '0;
          left_q[i]       <= '0;
          hold_q[i]       <= '0;
          hold_count_q[i] <= '0;
        end
      end
    end else if (third_valid_q && third_stop_q) begin
      direction_q[third_index_q]  <= direction_next;
      left_q[third_index_q]       <= left_next;
      hold_q[third_index_q]       <= hold_next;
      hold_count_q[third_index_q] <= hold_count_next;
    end
  end

  assign sign_valid  = third_valid_q;
  assign sign_member = third_member_q;
  assign sign        = third_stop_q ? stop_sign : third_sign_q;

endmodule
