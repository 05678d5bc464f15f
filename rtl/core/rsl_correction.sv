// Offset, gain and tap correction of one channel, five register stages deep.
// The input stage holds each raw beat for a cycle, so that its last lane can
// read lane 0 of the next beat, and every lane then takes its two raw
// neighbours for the second difference of the tap. Each lane has an active and
// a pending set (o, g, s, h). A marker beat in the input stage makes the
// pending set active from its marker lane up, and in every lane after it.
module rsl_correction
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1,
    parameter bit          UPPER     = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
          rsl_beat_if.rx  din,
          rsl_beat_if.rx  partner,
          rsl_beat_if.tx  dout,
          rsl_coef_if.dst coef
);

  localparam int unsigned STAGES = 5;
  localparam int unsigned LAST = NUM_LANES - 1;
  localparam int unsigned FOLD_SHIFT = 14;
  localparam int unsigned FOLD_W = GAIN_W + TAP_W + 1;
  localparam logic signed [FOLD_W-1:0] FOLD_ROUND = FOLD_W'(2 ** (FOLD_SHIFT - 1));

  typedef struct packed {
    logic       valid;
    logic       mark;
    logic [2:0] mark_lane;
    logic       first;
    logic       ramp;
    logic       mframe_end;
    logic       aligned;
    logic       pair;
  } side_t;

  // Coefficient sets
  logic  [NUM_LANES-1:0][OFFSET_W-1:0] active_offset_q;
  logic  [NUM_LANES-1:0][  GAIN_W-1:0] active_gain_q;
  logic  [NUM_LANES-1:0][   TAP_W-1:0] active_tap_q;
  logic  [NUM_LANES-1:0][ TAP_H_W-1:0] active_h_q;
  logic  [NUM_LANES-1:0]               active_tap_on_q;
  logic  [NUM_LANES-1:0][OFFSET_W-1:0] pending_offset_q;
  logic  [NUM_LANES-1:0][  GAIN_W-1:0] pending_gain_q;
  logic  [NUM_LANES-1:0][   TAP_W-1:0] pending_tap_q;
  logic  [NUM_LANES-1:0]               pending_tap_on_q;
  logic  [NUM_LANES-1:0][ TAP_H_W-1:0] pending_h;
  logic                                pending_q;
  logic                                swapped_q;
  logic                                swap;
  logic  [NUM_LANES-1:0]               swap_lanes;
  logic  [NUM_LANES-1:0]               tap_enable;

  // Input stage
  side_t                               side_in;
  side_t [   STAGES-1:0]               side_q;
  logic  [   STAGES-1:0][ INDEX_W-1:0] index_q;
  logic  [   STAGES-1:0]               stage_enable;
  logic  [NUM_LANES-1:0][SAMPLE_W-1:0] own_q;
  logic  [NUM_LANES-1:0]               ovr_q;
  logic  [NUM_LANES-1:0][SAMPLE_W-1:0] partner_q;
  logic                                partner_valid_q;
  logic                                partner_ramp_q;
  logic  [ SAMPLE_W-1:0]               previous_q;
  logic                                previous_valid_q;
  logic                                previous_ramp_q;
  logic                                previous_pair_q;

  // Neighbours
  logic                                pair_in;
  logic                                pair_on;
  logic                                beat_now;
  logic                                beat_next;
  logic                                linked_now;
  logic                                linked_next;
  logic                                partner_ok;
  logic                                next_ramp;
  logic  [NUM_LANES-1:0][SAMPLE_W-1:0] left;
  logic  [NUM_LANES-1:0][SAMPLE_W-1:0] right;
  logic  [NUM_LANES-1:0]               left_ok;
  logic  [NUM_LANES-1:0]               right_ok;

  // We fold the gain into the tap behind the pending registers rather than at
  // the offer port, which keeps the multiplier off the offer sources' paths.
  // It settles in the cycle after the offer, before the first swap can use it.
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      // Only the 14 bits of h are kept, and h never needs more
      // verilator lint_off UNUSEDSIGNAL
      logic signed [FOLD_W-1:0] folded;
      // verilator lint_on UNUSEDSIGNAL
      folded = $signed({1'b0, pending_gain_q[k]}) * $signed(pending_tap_q[k]) + FOLD_ROUND;
      pending_h[k] = folded[FOLD_SHIFT+:TAP_H_W];
    end
  end

  // Swap at the marker beat of the input stage
  assign swap = side_q[0].valid & side_q[0].mark & pending_q;
  assign swap_lanes = swap ? {NUM_LANES{1'b1}} << side_q[0].mark_lane : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      swapped_q <= 1'b0;
      active_tap_on_q <= '0;
      pending_tap_on_q <= '0;
      for (int k = 0; k < NUM_LANES; k++) begin
        active_offset_q[k] <= '0;
        active_gain_q[k] <= GAIN_UNITY;
        active_tap_q[k] <= '0;
        active_h_q[k] <= '0;
        pending_offset_q[k] <= '0;
        pending_gain_q[k] <= GAIN_UNITY;
        pending_tap_q[k] <= '0;
      end
    end else begin
      swapped_q <= swap;

      if (swap) begin
        active_offset_q <= pending_offset_q;
        active_gain_q <= pending_gain_q;
        active_tap_q <= pending_tap_q;
        active_h_q <= pending_h;
        active_tap_on_q <= pending_tap_on_q;
      end

      // An offer in the swap cycle waits for the next marker
      if (coef.update) begin
        pending_offset_q <= coef.offset;
        pending_gain_q <= coef.gain;
        pending_tap_q <= coef.tap;
        for (int k = 0; k < NUM_LANES; k++) begin
          pending_tap_on_q[k] <= coef.tap[k] != '0;
        end
        pending_q <= 1'b1;
      end else if (swap) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign tap_enable = active_tap_on_q | pending_tap_on_q;

  assign coef.active_offset = active_offset_q;
  assign coef.active_gain = active_gain_q;
  assign coef.active_tap = active_tap_q;
  assign coef.pending = pending_q;
  assign coef.swapped = swapped_q;

  // Side band delay
  assign side_in = '{
          valid: din.valid,
          mark: din.mark,
          mark_lane: din.mark_lane,
          first: din.first,
          ramp: din.ramp,
          mframe_end: din.mframe_end,
          aligned: din.aligned,
          pair: pair_in
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      side_q <= '0;
    end else begin
      side_q <= {side_q[STAGES-2:0], side_in};
    end
  end

  always_comb begin
    stage_enable[0] = din.valid;
    for (int s = 1; s < STAGES; s++) begin
      stage_enable[s] = side_q[s-1].valid;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      index_q[0] <= din.index;
    end
    for (int s = 1; s < STAGES; s++) begin
      if (stage_enable[s]) begin
        index_q[s] <= index_q[s-1];
      end
    end
  end

  // Raw beats
  always_ff @(posedge clk) begin
    if (stage_enable[0]) begin
      own_q <= din.sample;
      ovr_q <= din.ovr;
    end
  end

  // Each beat keeps the pair mode of the cycle it arrived in and hands it on
  // to the framer. Both channels of a group read the same mode.
  if (PAIR_EN) begin : g_pair
    assign pair_in = din.pair;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        partner_valid_q <= 1'b0;
      end else begin
        partner_valid_q <= partner.valid & pair_in;
      end
    end

    always_ff @(posedge clk) begin
      if (partner.valid & pair_in) begin
        partner_q <= partner.sample;
        partner_ramp_q <= partner.ramp;
      end
    end
  end else begin : g_single
    assign pair_in = 1'b0;
    assign partner_valid_q = 1'b0;
    assign partner_ramp_q = 1'b0;
    assign partner_q = '0;
  end

  assign pair_on = side_q[0].pair;

  // A beat is linked to the beat of the previous cycle when both are valid,
  // in pair mode in both channels. A change of the pair mode also breaks the
  // link, and so does a neighbour sample whose beat has another ramp flag
  // than ours. In pair mode that neighbour is the partner's, so the partner's
  // flag decides, also within the beat. Channels left out of CH_ENABLE keep
  // running through a pair mode change.
  assign beat_now = side_q[0].valid & (~pair_on | partner_valid_q);
  assign beat_next = din.valid & (~pair_in | partner.valid);
  assign next_ramp = pair_in ? partner.ramp : din.ramp;
  assign partner_ok = partner_valid_q & (partner_ramp_q == side_q[0].ramp);
  assign linked_now = beat_now & previous_valid_q & (previous_ramp_q == side_q[0].ramp) & (previous_pair_q == pair_on);
  assign linked_next = beat_next & beat_now & (next_ramp == side_q[0].ramp) & (pair_in == pair_on);

  // The raw registers load with every beat, whatever the taps. The first beat
  // that can swap to a new set is held in the cycle after the offer, and its
  // left neighbour arrived before the offer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      previous_valid_q <= 1'b0;
    end else begin
      previous_valid_q <= beat_now;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_now) begin
      previous_q <= pair_on ? partner_q[LAST] : own_q[LAST];
      previous_ramp_q <= pair_on ? partner_ramp_q : side_q[0].ramp;
      previous_pair_q <= pair_on;
    end
  end

  // Neighbours in sample order
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      if (pair_on && !UPPER) begin
        left[k] = (k == 0) ? previous_q : partner_q[(k+LAST)%NUM_LANES];
        left_ok[k] = (k == 0) ? linked_now : partner_ok;
        right[k] = partner_q[k];
        right_ok[k] = partner_ok;
      end else if (pair_on) begin
        left[k] = partner_q[k];
        left_ok[k] = partner_ok;
        right[k] = (k == LAST) ? partner.sample[0] : partner_q[(k+1)%NUM_LANES];
        right_ok[k] = (k == LAST) ? linked_next : partner_ok;
      end else begin
        left[k] = (k == 0) ? previous_q : own_q[(k+LAST)%NUM_LANES];
        left_ok[k] = (k == 0) ? linked_now : 1'b1;
        right[k] = (k == LAST) ? din.sample[0] : own_q[(k+1)%NUM_LANES];
        right_ok[k] = (k == LAST) ? linked_next : 1'b1;
      end
    end
  end

  // Lanes
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    rsl_corr_lane u_lane (
        .clk           (clk),
        .stage_enable  (stage_enable[STAGES-1:1]),
        .sample        (own_q[k]),
        .ovr           (ovr_q[k]),
        .bypass        (side_q[0].ramp),
        .swap          (swap_lanes[k]),
        .left          (left[k]),
        .right         (right[k]),
        .neighbours_ok (left_ok[k] & right_ok[k]),
        .tap_enable    (tap_enable[k]),
        .active_offset (active_offset_q[k]),
        .active_gain   (active_gain_q[k]),
        .active_h      (active_h_q[k]),
        .pending_offset(pending_offset_q[k]),
        .pending_gain  (pending_gain_q[k]),
        .pending_h     (pending_h[k]),
        .result        (dout.sample[k]),
        .result_ovr    (dout.ovr[k])
    );
  end

  // Output
  assign dout.valid = side_q[STAGES-1].valid;
  assign dout.mark = side_q[STAGES-1].mark;
  assign dout.mark_lane = side_q[STAGES-1].mark_lane;
  assign dout.first = side_q[STAGES-1].first;
  assign dout.ramp = side_q[STAGES-1].ramp;
  assign dout.mframe_end = side_q[STAGES-1].mframe_end;
  assign dout.aligned = side_q[STAGES-1].aligned;
  assign dout.pair = side_q[STAGES-1].pair;
  assign dout.index = index_q[STAGES-1];

endmodule
