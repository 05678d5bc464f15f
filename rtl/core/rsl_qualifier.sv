// Signal qualifier of one calibration group. After every window it sums the
// overrange counts of each reference set. After a qualifier window it also forms
// D, S and V from the result bank and runs the power and tone tests, and after a
// squares window it forms B and P and runs the band test, all with exact integer
// arithmetic. The work is serial over the set's sub-ADCs on the sequencer's
// adder and multiplier, which the qualifier shares with the update and holds
// for as long as busy is high.
module rsl_qualifier
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    localparam int unsigned SUBADC_W   = $clog2(2 * NUM_LANES),
    localparam int unsigned QUANTITY_W = 3,
    localparam int unsigned RESULT_W   = 54
) (
    input logic clk,
    input logic rst_n,

    // Request from the sequencer, with the window's register copy
    input logic        start,
    input logic        full,
    input logic        band,
    input logic        pair_mode,
    input logic [ 3:0] window_log2_m10,
    input logic [15:0] qual_ovr_thresh,
    input logic [31:0] qual_power_thresh,
    input logic [15:0] qual_tone_c,

    // Result bank, read through the sequencer
    output logic                         read_en,
    output logic        [  SUBADC_W-1:0] read_subadc,
    output logic        [QUANTITY_W-1:0] read_quantity,
    input  logic signed [  RESULT_W-1:0] read_data,

    // Drift test of the statistics engine, taken at the end of each set's band test
    input logic       drift_busy,
    input logic [1:0] drift,

    // Shared adder and multiplier
    rsl_cal_arith_if.user arith,

    // Verdict per reference set in FREEZE_* bits
    output logic            busy,
    output logic            done,
    output logic [1:0][2:0] reasons
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam logic [QUANTITY_W-1:0] QUANTITY_SUM = 3'd0;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SQ = 3'd1;
  localparam logic [QUANTITY_W-1:0] QUANTITY_DSQ = 3'd3;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SSQ = 3'd4;
  localparam logic [QUANTITY_W-1:0] QUANTITY_PS = 3'd5;
  localparam logic [QUANTITY_W-1:0] QUANTITY_OVR = 3'd6;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ALT = 3'd7;

  localparam int unsigned WIDE_W = 76;
  localparam int unsigned OVR_SUM_W = 26;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned MULT_W = 20;
  localparam int unsigned PRODUCT_W = 2 * MULT_W;
  localparam int unsigned CHUNK_W = 19;
  localparam int unsigned TONE_SHIFT = 17;

  // Widths of the set totals
  localparam int unsigned PS_W = 37;
  localparam int unsigned DSQ_W = 56;
  localparam int unsigned POWER_W = 57;
  localparam int unsigned REST_W = 58;
  localparam int unsigned SQ_TOTAL_W = 54;
  localparam int unsigned SQUARES_W = 74;
  localparam int unsigned LEVEL_W = 75;

  // Band test: W10 in two 13-bit parts, and the share 2^-17 of the level
  localparam logic [24:0] TAPER_SUM = 25'd24074974;
  localparam int unsigned TAPER_PART_W = 13;
  localparam int unsigned BAND_SHIFT = 17;
  localparam int unsigned LEVEL_SCALE = 26;
  localparam int unsigned WIDE_LATENCY = 5;
  localparam int unsigned MULT_LATENCY = 4;

  typedef logic [WIDE_W-1:0] wide_t;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_OVR,
    PH_DSQ,
    PH_SSQ,
    PH_PS,
    PH_TEST,
    PH_SQ,
    PH_MEAN,
    PH_ALT,
    PH_BAND,
    PH_NEXT
  } phase_e;

  // Request copy
  logic full_q, band_q, pair_q;
  logic [4:0] log2n_q;
  logic [15:0] ovr_thresh_q;
  logic [31:0] power_thresh_q;
  logic [16:0] margin_q;

  // Sequencing
  phase_e phase_q;
  logic [COUNT_W-1:0] count_q;
  logic set_q;
  logic [SUBADC_W:0] members;
  logic [SUBADC_W-1:0] first_member;
  logic [LANE_BITS+1:0] set_bits;

  assign members = pair_q ? (SUBADC_W + 1)'(NUM_SUBADC) : (SUBADC_W + 1)'(NUM_LANES);
  assign first_member = (!pair_q && set_q) ? SUBADC_W'(NUM_LANES) : '0;
  assign set_bits = pair_q ? (LANE_BITS + 2)'(LANE_BITS + 1) : (LANE_BITS + 2)'(LANE_BITS);

  // Shared adder and multiplier, used at 76 and 20 x 20 bits
  logic wide_operate, wide_load, wide_negate_x, wide_negate_y;
  wide_t wide_base, wide_x, wide_y, wide_result;
  logic signed [MULT_W-1:0] mult_a, mult_b;
  logic signed [PRODUCT_W-1:0] product;
  logic arith_enable;
  logic busy_q;

  assign arith_enable = busy_q;

  // Zero-extended operands leave the low 76 bits of every sum as they were
  assign arith.request = arith_enable;
  assign arith.operate = wide_operate;
  assign arith.load = wide_load;
  assign arith.base = arith.WIDE_W'(wide_base);
  assign arith.x = arith.WIDE_W'(wide_x);
  assign arith.negate_x = wide_negate_x;
  assign arith.y = arith.WIDE_W'(wide_y);
  assign arith.negate_y = wide_negate_y;
  assign arith.mult_a = arith.MULT_A_W'(mult_a);
  assign arith.mult_b = arith.MULT_B_W'(mult_b);
  assign wide_result = arith.result[WIDE_W-1:0];
  assign product = arith.product[PRODUCT_W-1:0];

  // Set totals
  logic [OVR_SUM_W-1:0] ovr_sum_q;
  logic [DSQ_W-1:0] dsq_q;
  logic [POWER_W-1:0] ssq_q, dc_q, power_q;
  logic signed [REST_W-1:0] rest_q;
  logic [SQ_TOTAL_W-1:0] sq_total_q;
  logic [SQUARES_W-1:0] mean_sq_q, alt_sq_q;
  logic signed [LEVEL_W-1:0] band_level_q;
  logic signed [PS_W-1:0] ps_q;

  function automatic wide_t extend(logic signed [RESULT_W-1:0] value);
    return WIDE_W'(value);
  endfunction

  // The two lower chunks are unsigned, the top chunk takes the sign
  function automatic logic signed [MULT_W-1:0] chunk(logic [REST_W-1:0] value, int unsigned index);
    if (index == 2) begin
      return MULT_W'($signed(value[REST_W-1:2*CHUNK_W]));
    end
    return MULT_W'(value[index*CHUNK_W+:CHUNK_W]);
  endfunction

  // Pass timing, counted from the first cycle of the phase
  logic [COUNT_W-1:0] item;
  logic [1:0] term;
  logic issue, data_valid, data_first, data_last;
  logic ps_issue, ps_product_valid, ps_product_first;
  logic [COUNT_W-1:0] ps_product_count;
  logic [COUNT_W-1:0] ps_span;
  logic square_pass;

  assign ps_span = pair_q ? COUNT_W'(3 * NUM_SUBADC) : COUNT_W'(3 * NUM_LANES);
  assign square_pass = phase_q == PH_PS || phase_q == PH_MEAN || phase_q == PH_ALT;
  logic pass_end, ps_end;

  assign issue = count_q < COUNT_W'(members);
  assign data_valid = count_q != '0 && count_q <= COUNT_W'(members);
  assign data_first = count_q == COUNT_W'(1);
  assign data_last = count_q == COUNT_W'(members);
  assign pass_end = count_q == COUNT_W'(members) + COUNT_W'(WIDE_LATENCY);

  // A square pass (PS, SUM or ALT) reads one sub-ADC every three cycles and
  // feeds the multiplier with hi*hi, hi*lo and lo*lo on terms 1, 2 and 0. The
  // term travels with the product through the multiplier's latency.
  logic [COUNT_W-1:0] item_q;
  logic [1:0] term_q;

  assign item = item_q;
  assign term = term_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      item_q <= '0;
      term_q <= '0;
    end else if (!square_pass || ps_end) begin
      item_q <= '0;
      term_q <= '0;
    end else if (term_q == 2'd2) begin
      item_q <= item_q + 1'b1;
      term_q <= '0;
    end else begin
      term_q <= term_q + 1'b1;
    end
  end

  logic [MULT_LATENCY-1:0][1:0] product_term_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      product_term_q <= '0;
    end else if (square_pass) begin
      product_term_q <= {product_term_q[MULT_LATENCY-2:0], term_q};
    end
  end

  assign ps_issue = term == 2'd0 && item < COUNT_W'(members) && count_q < ps_span;
  assign ps_product_count = count_q - COUNT_W'(MULT_LATENCY + 1);
  assign ps_product_valid = count_q > COUNT_W'(MULT_LATENCY) && ps_product_count < ps_span;
  assign ps_product_first = count_q == COUNT_W'(MULT_LATENCY + 1);
  assign ps_end = ps_product_count == ps_span - COUNT_W'(1) + COUNT_W'(WIDE_LATENCY);

  // Test schedule
  localparam logic [COUNT_W-1:0] T_SUM = 7'd0;
  localparam logic [COUNT_W-1:0] T_REST = 7'd1;
  localparam logic [COUNT_W-1:0] T_POWER = T_REST + 7'(WIDE_LATENCY) + 7'd1;
  localparam logic [COUNT_W-1:0] T_EVEN_MULT = T_SUM + 7'(WIDE_LATENCY) + 7'd1;
  localparam logic [COUNT_W-1:0] T_ODD_MULT = T_EVEN_MULT + 7'd3;
  localparam logic [COUNT_W-1:0] T_EVEN_OP = T_EVEN_MULT + 7'(MULT_LATENCY);
  localparam logic [COUNT_W-1:0] T_ODD_OP = T_ODD_MULT + 7'(MULT_LATENCY);
  localparam logic [COUNT_W-1:0] T_EVEN_RESULT = T_EVEN_OP + 7'd2 + 7'(WIDE_LATENCY);
  localparam logic [COUNT_W-1:0] T_ODD_RESULT = T_ODD_OP + 7'd2 + 7'(WIDE_LATENCY);

  // Band schedule. The two products of the low SQ chunk are summed first and
  // cut by 26 - w bits once their sum is out, since only they have bits below
  // the cut. The other four follow already shifted, less M, which leaves K,
  // and the test then compares B with K >>> 17.
  localparam logic [COUNT_W-1:0] B_LOW_OP = 7'(MULT_LATENCY);
  localparam logic [COUNT_W-1:0] B_LOW_RESULT = B_LOW_OP + 7'd1 + 7'(WIDE_LATENCY);
  localparam logic [COUNT_W-1:0] B_HIGH_ISSUE = B_LOW_RESULT - 7'(MULT_LATENCY);
  localparam logic [COUNT_W-1:0] B_HIGH_OP = B_LOW_RESULT;
  localparam logic [COUNT_W-1:0] B_LEVEL = B_HIGH_OP + 7'd3 + 7'(WIDE_LATENCY);
  localparam logic [COUNT_W-1:0] B_TEST = B_LEVEL + 7'd1;
  localparam logic [COUNT_W-1:0] B_RESULT = B_TEST + 7'(WIDE_LATENCY);

  logic [5:0] power_shift;
  logic [5:0] dc_shift_up, dc_shift_down;
  logic signed [CHUNK_W:0] ps_high;
  logic [CHUNK_W-1:0] ps_low;

  // PS squares are divided by 2^w, SUM and ALT squares are kept whole
  assign power_shift   = 6'(log2n_q) + 6'd10 + 6'(set_bits);
  assign dc_shift_up   = phase_q == PH_PS ? 6'd20 - 6'(log2n_q) : 6'd20;
  assign dc_shift_down = phase_q == PH_PS ? 6'(log2n_q) : 6'd0;

  // Band products: taper part and SQ chunk of each issue, in the order
  // (low, 0), (high, 0), then from B_HIGH_ISSUE (low, 1), (high, 1), (low, 2)
  // and (high, 2). The high chunks are shifted down by 26 - w as they enter.
  logic [COUNT_W-1:0] band_item, band_product_item;
  logic band_issue, band_part, band_product_part;
  logic [1:0] band_chunk, band_product_chunk;
  logic [6:0] band_product_shift;
  logic [4:0] level_shift;
  logic [REST_W-1:0] sq_total_chunks;

  assign band_item = count_q;
  assign band_issue = count_q < 7'd2 || (count_q >= B_HIGH_ISSUE && count_q < B_HIGH_ISSUE + 7'd4);
  assign band_part = band_item[0];
  assign band_chunk = count_q < 7'd2 ? 2'd0 : 2'(((band_item - B_HIGH_ISSUE) >> 1) + 7'd1);
  assign band_product_item = count_q - B_LOW_OP;
  assign band_product_part = band_product_item[0];
  assign band_product_chunk = band_product_item < 7'd2 ? 2'd0 :
      2'(((band_product_item - B_HIGH_ISSUE) >> 1) + 7'd1);
  assign level_shift = 5'(LEVEL_SCALE) - log2n_q;
  assign band_product_shift = (band_product_part ? 7'(TAPER_PART_W) : 7'd0) +
      7'(band_product_chunk) * 7'(CHUNK_W) - (band_product_chunk != '0 ? 7'(level_shift) : 7'd0);
  assign sq_total_chunks = REST_W'(sq_total_q);

  // Operands
  always_comb begin
    logic signed [PS_W-1:0] ps;
    logic [1:0] index;
    index = '0;
    read_en = 1'b0;
    read_subadc = '0;
    read_quantity = QUANTITY_OVR;
    wide_operate = 1'b0;
    wide_load = 1'b0;
    wide_base = '0;
    wide_x = '0;
    wide_y = '0;
    wide_negate_x = 1'b0;
    wide_negate_y = 1'b0;
    mult_a = '0;
    mult_b = '0;
    ps = '0;
    ps_high = '0;
    ps_low = '0;

    case (phase_q)
      PH_OVR, PH_DSQ, PH_SSQ, PH_SQ: begin
        read_en = issue;
        read_subadc = first_member + SUBADC_W'(count_q);
        case (phase_q)
          PH_DSQ:  read_quantity = QUANTITY_DSQ;
          PH_SSQ:  read_quantity = QUANTITY_SSQ;
          PH_SQ:   read_quantity = QUANTITY_SQ;
          default: read_quantity = QUANTITY_OVR;
        endcase
        wide_operate = phase_q != PH_OVR && data_valid;
        wide_load = data_first;
        wide_x = extend(read_data);
      end

      PH_PS, PH_MEAN, PH_ALT: begin
        read_en = ps_issue;
        read_subadc = first_member + SUBADC_W'(item);
        case (phase_q)
          PH_MEAN: read_quantity = QUANTITY_SUM;
          PH_ALT:  read_quantity = QUANTITY_ALT;
          default: read_quantity = QUANTITY_PS;
        endcase

        // Signed high part and unsigned low part of the value
        ps = term == 2'd1 ? PS_W'(read_data) : ps_q;
        ps_high = (CHUNK_W + 1)'(ps >>> CHUNK_W);
        ps_low = ps[CHUNK_W-1:0];
        case (term)
          2'd1: begin
            mult_a = MULT_W'(ps_high);
            mult_b = MULT_W'(ps_high);
          end
          2'd2: begin
            mult_a = MULT_W'(ps_high);
            mult_b = MULT_W'({1'b0, ps_low});
          end
          default: begin
            mult_a = MULT_W'({1'b0, ps_low});
            mult_b = MULT_W'({1'b0, ps_low});
          end
        endcase

        // floor(PS^2 / 2^w) = hh << (38 - w) + hl << (20 - w) + (ll >> w), as w <= 20
        wide_operate = ps_product_valid;
        wide_load = ps_product_first;
        case (product_term_q[MULT_LATENCY-1])
          2'd1: wide_x = WIDE_W'(product) << (dc_shift_up + 6'd18);
          2'd2: wide_x = WIDE_W'(product) << dc_shift_up;
          default: wide_x = WIDE_W'(product) >> dc_shift_down;
        endcase
      end

      PH_TEST: begin
        // D + S, D + S - V, and then ((D + S - V) >> shift) - POWER
        wide_base = WIDE_W'(dsq_q);
        wide_x = WIDE_W'(ssq_q);
        wide_y = '0;
        if (count_q == T_REST) begin
          wide_y = WIDE_W'(dc_q);
        end else if (count_q == T_POWER) begin
          wide_base = WIDE_W'(rest_q >>> power_shift);
          wide_x = '0;
          wide_y = WIDE_W'(power_thresh_q);
        end
        wide_operate = count_q == T_SUM || count_q == T_REST || count_q == T_POWER;
        wide_load = 1'b1;
        wide_negate_y = count_q != T_SUM;

        // margin * (D + S) and margin * (D + S - V), 19 bits at a time
        mult_a = MULT_W'(margin_q);
        if (count_q >= T_EVEN_MULT && count_q < T_ODD_MULT) begin
          mult_b = chunk(REST_W'(power_q), 32'(count_q - T_EVEN_MULT));
        end else if (count_q >= T_ODD_MULT && count_q < T_ODD_MULT + 7'd3) begin
          mult_b = chunk(rest_q, 32'(count_q - T_ODD_MULT));
        end

        // (margin * (D + S)) >> 17 - D, and (margin * (D + S - V)) >> 17 - (S - V).
        // Only the lowest chunk's product has bits below 2^17.
        if (count_q >= T_EVEN_OP && count_q < T_ODD_OP + 7'd3) begin
          index = 2'(count_q >= T_ODD_OP ? count_q - T_ODD_OP : count_q - T_EVEN_OP);
          wide_operate = 1'b1;
          wide_load = index == 2'd0;
          wide_base = count_q == T_ODD_OP ? WIDE_W'(dc_q) : '0;
          if (index == 2'd0) begin
            wide_x = WIDE_W'(product) >> TONE_SHIFT;
          end else begin
            wide_x = WIDE_W'(product) << (CHUNK_W * index - TONE_SHIFT);
          end
          wide_y = count_q == T_ODD_OP ? WIDE_W'(ssq_q) : WIDE_W'(dsq_q);
          wide_negate_y = index == 2'd0;
          if (index != 2'd0) begin
            wide_y = '0;
          end
        end
      end

      PH_BAND: begin
        mult_a = MULT_W'(band_part ? TAPER_SUM[24:TAPER_PART_W] : TAPER_SUM[TAPER_PART_W-1:0]);
        if (band_issue) begin
          mult_b = chunk(sq_total_chunks, 32'(band_chunk));
        end

        // Low chunk: W10 * (sum SQ mod 2^19)
        if (count_q == B_LOW_OP || count_q == B_LOW_OP + 7'd1) begin
          wide_operate = 1'b1;
          wide_load = count_q == B_LOW_OP;
          wide_x = WIDE_W'(product) << band_product_shift;
        end

        // K = (R >> (26 - w)) - M
        if (count_q >= B_HIGH_OP && count_q < B_HIGH_OP + 7'd4) begin
          wide_operate = 1'b1;
          wide_load = count_q == B_HIGH_OP;
          wide_base = wide_result >> level_shift;
          wide_x = WIDE_W'(product) << band_product_shift;
          wide_y = count_q == B_HIGH_OP ? WIDE_W'(mean_sq_q) : '0;
          wide_negate_y = count_q == B_HIGH_OP;
        end

        // (K >>> 17) - B is negative exactly when B << 33 > P
        if (count_q == B_TEST) begin
          wide_operate = 1'b1;
          wide_load = 1'b1;
          wide_base = WIDE_W'(band_level_q >>> BAND_SHIFT);
          wide_y = WIDE_W'(alt_sq_q);
          wide_negate_y = 1'b1;
        end
      end

      default: begin
      end
    endcase
  end

  // Phase sequencing
  logic [1:0][2:0] reasons_q;
  logic done_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q        <= PH_IDLE;
      count_q        <= '0;
      set_q          <= 1'b0;
      full_q         <= 1'b0;
      band_q         <= 1'b0;
      pair_q         <= 1'b0;
      log2n_q        <= 5'd10;
      ovr_thresh_q   <= '0;
      power_thresh_q <= '0;
      margin_q       <= '0;
      reasons_q      <= '0;
      done_q         <= 1'b0;
      busy_q         <= 1'b0;
    end else begin
      done_q <= 1'b0;

      case (phase_q)
        PH_IDLE: begin
          if (start) begin
            full_q         <= full;
            band_q         <= band;
            pair_q         <= pair_mode;
            log2n_q        <= 5'd10 + 5'(window_log2_m10);
            ovr_thresh_q   <= qual_ovr_thresh;
            power_thresh_q <= qual_power_thresh;
            margin_q       <= 17'h10000 - 17'(qual_tone_c);
            set_q          <= 1'b0;
            reasons_q      <= '0;
            count_q        <= '0;
            busy_q         <= 1'b1;
            phase_q        <= PH_OVR;
          end
        end

        PH_OVR: begin
          count_q <= count_q + 1'b1;
          if (data_last) begin
            count_q <= '0;
            if (full_q) begin
              phase_q <= PH_DSQ;
            end else if (band_q) begin
              phase_q <= PH_SQ;
            end else begin
              phase_q <= PH_NEXT;
            end
          end
        end

        PH_DSQ, PH_SSQ: begin
          count_q <= count_q + 1'b1;
          if (pass_end) begin
            count_q <= '0;
            phase_q <= phase_q == PH_DSQ ? PH_SSQ : PH_PS;
          end
        end

        PH_SQ: begin
          count_q <= count_q + 1'b1;
          if (pass_end) begin
            count_q <= '0;
            phase_q <= PH_MEAN;
          end
        end

        PH_PS, PH_MEAN, PH_ALT: begin
          count_q <= count_q + 1'b1;
          if (ps_end) begin
            count_q <= '0;
            case (phase_q)
              PH_MEAN: phase_q <= PH_ALT;
              PH_ALT:  phase_q <= PH_BAND;
              default: phase_q <= PH_TEST;
            endcase
          end
        end

        PH_BAND: begin
          count_q <= count_q + 1'b1;
          if (count_q == B_RESULT) begin
            count_q <= '0;
            phase_q <= PH_NEXT;
          end
        end

        PH_TEST: begin
          count_q <= count_q + 1'b1;
          if (count_q == T_ODD_RESULT) begin
            count_q <= '0;
            phase_q <= PH_NEXT;
          end
        end

        PH_NEXT: begin
          if (drift_busy) begin
            phase_q <= PH_NEXT;
          end else if (!pair_q && !set_q) begin
            set_q   <= 1'b1;
            phase_q <= PH_OVR;
          end else begin
            done_q  <= 1'b1;
            busy_q  <= 1'b0;
            phase_q <= PH_IDLE;
          end
        end

        default: begin
          phase_q <= PH_IDLE;
          busy_q  <= 1'b0;
        end
      endcase

      // Overrange count, judged in every window
      if (phase_q == PH_OVR && data_valid) begin
        if (data_last && (ovr_sum_q + OVR_SUM_W'(read_data) > OVR_SUM_W'(ovr_thresh_q))) begin
          reasons_q[set_q][FREEZE_OVERLOAD] <= 1'b1;
        end
      end

      if (phase_q == PH_TEST) begin
        if (count_q == T_POWER + 7'(WIDE_LATENCY) && wide_result[WIDE_W-1]) begin
          reasons_q[set_q][FREEZE_POWER] <= 1'b1;
        end
        if ((count_q == T_EVEN_RESULT || count_q == T_ODD_RESULT) && !wide_result[WIDE_W-1]) begin
          reasons_q[set_q][FREEZE_TONE] <= 1'b1;
        end
      end

      if (phase_q == PH_BAND && count_q == B_RESULT && wide_result[WIDE_W-1]) begin
        reasons_q[set_q][FREEZE_TONE] <= 1'b1;
      end
      if (phase_q == PH_NEXT && band_q && !drift_busy && drift[set_q]) begin
        reasons_q[set_q][FREEZE_TONE] <= 1'b1;
      end
    end
  end

  // Totals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ovr_sum_q    <= '0;
      dsq_q        <= '0;
      ssq_q        <= '0;
      dc_q         <= '0;
      power_q      <= '0;
      rest_q       <= '0;
      ps_q         <= '0;
      sq_total_q   <= '0;
      mean_sq_q    <= '0;
      alt_sq_q     <= '0;
      band_level_q <= '0;
    end else if (arith_enable) begin
      if (phase_q == PH_OVR && data_valid) begin
        ovr_sum_q <= (data_first ? '0 : ovr_sum_q) + OVR_SUM_W'(read_data);
      end
      if (phase_q == PH_DSQ && pass_end) begin
        dsq_q <= DSQ_W'(wide_result);
      end
      if (phase_q == PH_SSQ && pass_end) begin
        ssq_q <= POWER_W'(wide_result);
      end
      if (phase_q == PH_PS && ps_end) begin
        dc_q <= POWER_W'(wide_result);
      end
      if (square_pass && term == 2'd1) begin
        ps_q <= PS_W'(read_data);
      end
      if (phase_q == PH_SQ && pass_end) begin
        sq_total_q <= SQ_TOTAL_W'(wide_result);
      end
      if (phase_q == PH_MEAN && ps_end) begin
        mean_sq_q <= SQUARES_W'(wide_result);
      end
      if (phase_q == PH_ALT && ps_end) begin
        alt_sq_q <= SQUARES_W'(wide_result);
      end
      if (phase_q == PH_BAND && count_q == B_LEVEL) begin
        band_level_q <= LEVEL_W'(wide_result);
      end
      if (phase_q == PH_TEST && count_q == T_SUM + 7'(WIDE_LATENCY)) begin
        power_q <= POWER_W'(wide_result);
      end
      if (phase_q == PH_TEST && count_q == T_REST + 7'(WIDE_LATENCY)) begin
        rest_q <= REST_W'(wide_result);
      end
    end
  end

  // Busy comes straight from a flop, since it selects the owner of the shared
  // arithmetic in the sequencer
  assign busy = busy_q;
  assign done = done_q;
  assign reasons = reasons_q;

endmodule
