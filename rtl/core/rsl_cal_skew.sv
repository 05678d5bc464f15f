// Skew estimate of the calibration update. From the squares and adjacent
// products of one adjacent window it forms the gain-corrected spacings, turns
// them into positions and gives the update sequence one signed error per
// sub-ADC, summed over SKEW_AVERAGE windows at the last gear. The passes share
// the wide adder and the multiplier of the update, and add a second multiplier
// for the high chunks of the spacing products. Each register has the width
// that its largest value needs, and is sign-extended into the adder.
module rsl_cal_skew
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,

    rsl_cal_skew_if.skew bus
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned SUBADC_W = bus.SUBADC_W;
  localparam int unsigned QUANTITY_W = bus.QUANTITY_W;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SQ = 3'd1;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ADJ = 3'd2;

  localparam int unsigned WIDE_W = bus.WIDE_W;
  localparam int unsigned TOTAL_W = bus.TOTAL_W;
  localparam int unsigned HIGH_W = bus.HIGH_W;
  localparam int unsigned ADJ_TOTAL_W = 55;
  localparam int unsigned XSUM_W = 74;
  localparam int unsigned SPACING_W = 77;
  localparam int unsigned ESUM_W = 80;
  localparam int unsigned WIDE_LATENCY = 5;
  localparam int unsigned MULT_LATENCY = 4;
  localparam int unsigned COUNT_W = bus.COUNT_W;
  localparam int unsigned MULT_A_W = bus.MULT_A_W;
  localparam int unsigned CHUNK_W = bus.CHUNK_W;
  localparam int unsigned POWER_BITS = 16;
  localparam int unsigned CROSS_MAX = 2 ** (MULT_A_W - 1) - 1;

  typedef logic [WIDE_W-1:0] wide_t;

  logic [COUNT_W-1:0] count;
  logic [COUNT_W-1:0] members;

  assign count   = bus.count;
  assign members = bus.members;

  // High chunks of the spacing pass
  logic signed [         HIGH_W-1:0] mult_b_high;
  logic signed [MULT_A_W+HIGH_W-1:0] product_high;

  rsl_cal_mult #(
      .A_W(MULT_A_W),
      .B_W(HIGH_W)
  ) u_mult_high (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (bus.spacing),
      .a      (bus.mult_a),
      .b      (mult_b_high),
      .product(product_high)
  );

  // Working registers
  logic signed [ADJ_TOTAL_W-1:0] adj_total_q;
  logic signed [XSUM_W-1:0] xsum_q;
  logic signed [ESUM_W-1:0] esum_q;
  logic [NUM_SUBADC-1:0][SPACING_W-1:0] spacing_q;
  wide_t [NUM_SUBADC-1:0] skew_sum_q;
  logic [3:0] skew_count_q[2];
  logic [MULT_A_W-1:0] twice_power_q;
  logic signed [MULT_A_W-1:0] cross_q;

  // Spacing pass: three reads per sub-ADC, each multiplied in two chunks at once
  logic [COUNT_W-1:0] spacing_member_q;
  logic [1:0] spacing_slot_q;
  logic [COUNT_W-1:0] read_member_q;
  logic [1:0] read_term_q;
  logic mult_valid;
  logic [MULT_LATENCY-1:0] product_valid_q;
  logic [MULT_LATENCY-1:0][1:0] product_term_q;
  logic [MULT_LATENCY-1:0][COUNT_W-1:0] product_member_q;
  logic [WIDE_LATENCY-1:0] spacing_end_q;
  logic [WIDE_LATENCY-1:0][COUNT_W-1:0] spacing_end_member_q;

  assign mult_valid = bus.spacing && bus.read_valid;
  assign bus.spacing_done = spacing_end_q[WIDE_LATENCY-1] &&
      spacing_end_member_q[WIDE_LATENCY-1] == members - 1'b1;

  // Averaging of the estimate at the last gear
  assign bus.averaging = bus.last_gear && bus.skew_average > 4'd1;
  assign bus.average_final = 4'(skew_count_q[bus.set] + 1'b1) >= bus.skew_average;

  function automatic wide_t extend_spacing(logic [SPACING_W-1:0] value);
    return WIDE_W'($signed(value));
  endfunction

  // Operands of each pass
  logic [ COUNT_W-1:0] member_e;
  logic [SUBADC_W-1:0] slot_e;

  always_comb begin
    bus.read_en = 1'b0;
    bus.read_subadc = '0;
    bus.read_quantity = QUANTITY_SQ;
    bus.wide_operate = 1'b0;
    bus.wide_load = 1'b0;
    bus.wide_base = '0;
    bus.wide_x = '0;
    bus.wide_y = '0;
    bus.wide_negate_x = 1'b0;
    bus.wide_negate_y = 1'b0;
    bus.mult_a = '0;
    bus.mult_b = '0;
    mult_b_high = '0;
    member_e = '0;
    slot_e = '0;

    if (bus.spacing) begin
      // Reads ADJ_j, SQ_j and SQ_j+1 on slots 0, 1 and 2
      bus.read_en = spacing_member_q < members;
      if (spacing_slot_q == 2'd2) begin
        member_e = spacing_member_q + 1'b1;
        if (member_e == members) begin
          member_e = '0;
        end
      end else begin
        member_e = spacing_member_q;
      end
      bus.read_subadc = SUBADC_W'(storage(NUM_LANES, SUBADC_W'(member_e), bus.pair, bus.set));
      bus.read_quantity = spacing_slot_q == 2'd0 ? QUANTITY_ADJ : QUANTITY_SQ;

      bus.mult_a = read_term_q == 2'd0 ? $signed(twice_power_q) : cross_q;
      bus.mult_b = $signed({1'b0, bus.read_data[CHUNK_W-1:0]});
      mult_b_high = bus.read_data[CHUNK_W+HIGH_W-1:CHUNK_W];

      // X_j = 2p * ADJ_j - c * SQ_j - c * SQ_j+1
      bus.wide_operate = product_valid_q[MULT_LATENCY-1];
      bus.wide_load = product_term_q[MULT_LATENCY-1] == 2'd0;
      bus.wide_x = WIDE_W'(bus.product);
      bus.wide_y = WIDE_W'(product_high) << CHUNK_W;
      bus.wide_negate_x = product_term_q[MULT_LATENCY-1] != 2'd0;
      bus.wide_negate_y = product_term_q[MULT_LATENCY-1] != 2'd0;
    end

    if (bus.xsum || bus.esum) begin
      bus.wide_operate = count < members;
      bus.wide_load = count == '0;
      bus.wide_x = extend_spacing(spacing_q[SUBADC_W'(count)]);
    end

    if (bus.position) begin
      // E_k = E_k-1 + Lr * X_k-1 - X, for k = count + 1
      bus.wide_operate = count < members - 1'b1;
      bus.wide_load = count == '0;
      bus.wide_x = extend_spacing(spacing_q[SUBADC_W'(count)]) << bus.set_bits;
      bus.wide_y = WIDE_W'(xsum_q);
      bus.wide_negate_y = 1'b1;
    end

    if (bus.signs) begin
      // Lr * E_k - sum E, plus the running sum when averaging. E_k sits in
      // slot k-1, and E_0 in the last slot.
      bus.wide_operate = count < members;
      bus.wide_load = 1'b1;
      slot_e = count == '0 ? SUBADC_W'(members - 1'b1) : SUBADC_W'(count - 1'b1);
      bus.wide_base = bus.averaging ?
          skew_sum_q[SUBADC_W'(storage(NUM_LANES, SUBADC_W'(count), bus.pair, bus.set))] : '0;
      bus.wide_x = extend_spacing(spacing_q[slot_e]) << bus.set_bits;
      bus.wide_y = WIDE_W'(esum_q);
      bus.wide_negate_y = 1'b1;
    end
  end

  // Normalization: sh = max(bitlength(total) - 16, 0), p = total >> sh,
  // c = adj >>> sh. The shift is registered before it is used. The c term is
  // held to 18 bits, which every signal whose weighted power is not far below
  // its unweighted power satisfies.
  logic [6:0] norm_shift, norm_shift_q;
  logic [MULT_A_W-1:0] norm_twice_power;
  logic signed [MULT_A_W-1:0] norm_cross;

  always_comb begin
    logic [6:0] length;
    length = '0;
    for (int i = 0; i < TOTAL_W; i++) begin
      if (bus.power_total[i]) begin
        length = 7'(i + 1);
      end
    end
    norm_shift = length > 7'(POWER_BITS) ? length - 7'(POWER_BITS) : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      norm_shift_q <= '0;
    end else if (bus.norm) begin
      norm_shift_q <= norm_shift;
    end
  end

  always_comb begin
    logic signed [ADJ_TOTAL_W-1:0] correlation;
    logic fits;
    norm_twice_power = MULT_A_W'(bus.power_total >> norm_shift_q) << 1;
    correlation = adj_total_q >>> norm_shift_q;
    fits = &correlation[ADJ_TOTAL_W-1:MULT_A_W-1] || ~|correlation[ADJ_TOTAL_W-1:MULT_A_W-1];
    norm_cross = MULT_A_W'(correlation);
    bus.cross_saturated = 1'b0;
    if (!fits) begin
      norm_cross = correlation[ADJ_TOTAL_W-1] ? -MULT_A_W'(CROSS_MAX) - 1'b1 : MULT_A_W'(CROSS_MAX);
      bus.cross_saturated = bus.norm && count == 7'd1;
    end
  end

  // Spacing pass sequencing and product tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spacing_member_q     <= '0;
      spacing_slot_q       <= '0;
      read_member_q        <= '0;
      read_term_q          <= '0;
      product_valid_q      <= '0;
      product_term_q       <= '0;
      product_member_q     <= '0;
      spacing_end_q        <= '0;
      spacing_end_member_q <= '0;
    end else if (!bus.spacing) begin
      spacing_member_q <= '0;
      spacing_slot_q   <= '0;
      read_term_q      <= '0;
      product_valid_q  <= '0;
      spacing_end_q    <= '0;
    end else begin
      if (spacing_slot_q == 2'd2) begin
        spacing_slot_q   <= '0;
        spacing_member_q <= spacing_member_q + 1'b1;
      end else begin
        spacing_slot_q <= spacing_slot_q + 1'b1;
      end

      // Tag of the read in flight
      read_member_q <= spacing_member_q;
      read_term_q <= spacing_slot_q;

      product_valid_q <= {product_valid_q[MULT_LATENCY-2:0], mult_valid};
      product_term_q <= {product_term_q[MULT_LATENCY-2:0], read_term_q};
      product_member_q <= {product_member_q[MULT_LATENCY-2:0], read_member_q};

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
      adj_total_q   <= '0;
      xsum_q        <= '0;
      esum_q        <= '0;
      spacing_q     <= '0;
      twice_power_q <= '0;
      cross_q       <= '0;
    end else begin
      if (bus.adj_sum && count == members + COUNT_W'(WIDE_LATENCY)) begin
        adj_total_q <= ADJ_TOTAL_W'(bus.wide_result);
      end

      if (bus.norm) begin
        twice_power_q <= norm_twice_power;
        cross_q <= norm_cross;
      end

      if (bus.spacing && spacing_end_q[WIDE_LATENCY-1]) begin
        spacing_q[SUBADC_W'(spacing_end_member_q[WIDE_LATENCY-1])] <= SPACING_W'(bus.wide_result);
      end

      if (bus.xsum && count == members + COUNT_W'(WIDE_LATENCY - 1)) begin
        xsum_q <= XSUM_W'(bus.wide_result);
      end

      if (bus.position) begin
        if (count == '0) begin
          spacing_q[SUBADC_W'(members-1'b1)] <= '0;
        end
        if (count >= COUNT_W'(WIDE_LATENCY)) begin
          spacing_q[SUBADC_W'(count-COUNT_W'(WIDE_LATENCY))] <= SPACING_W'(bus.wide_result);
        end
      end

      if (bus.esum && count == members + COUNT_W'(WIDE_LATENCY - 1)) begin
        esum_q <= ESUM_W'(bus.wide_result);
      end
    end
  end

  // Skew sums across windows. A new window length or SKEW_AVERAGE drops the
  // partial sum of the set in hand.
  logic [NUM_SUBADC-1:0] in_set;

  assign in_set = NUM_SUBADC'(set_members(NUM_LANES, bus.pair, bus.set));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skew_sum_q <= '0;
      skew_count_q[0] <= '0;
      skew_count_q[1] <= '0;
    end else if (bus.clear_average) begin
      skew_sum_q <= '0;
      skew_count_q[0] <= '0;
      skew_count_q[1] <= '0;
    end else if (bus.rescale) begin
      for (int i = 0; i < NUM_SUBADC; i++) begin
        if (in_set[i]) begin
          skew_sum_q[i] <= '0;
        end
      end
      skew_count_q[bus.set] <= '0;
    end else if (bus.signs && bus.averaging) begin
      if (count >= COUNT_W'(WIDE_LATENCY) && count < members + COUNT_W'(WIDE_LATENCY)) begin
        skew_sum_q[SUBADC_W'(storage(NUM_LANES, SUBADC_W'(count-COUNT_W'(WIDE_LATENCY)), bus.pair,
                                     bus.set))] <= bus.average_final ? '0 : bus.wide_result;
      end
      // In the last cycle of the pass, after the last trim move is proposed
      if (bus.signs_end) begin
        skew_count_q[bus.set] <= bus.average_final ? '0 : skew_count_q[bus.set] + 1'b1;
      end
    end
  end

endmodule
