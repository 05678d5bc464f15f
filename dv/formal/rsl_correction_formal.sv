// Formal harness of the coefficient swap of rsl_correction, four lanes
module rsl_correction_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               din_valid,
    input logic [NUM_LANES-1:0][SAMPLE_W-1:0] din_sample,
    input logic                               din_mark,
    input logic [          2:0]               din_mark_lane,
    input logic                               din_ramp,
    input logic                               coef_update,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] coef_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] coef_gain,
    input logic [NUM_LANES-1:0][   TAP_W-1:0] coef_tap
);

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) din ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) partner ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) dout ();

  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef ();

  assign din.valid = din_valid;
  assign din.sample = din_sample;
  assign din.ovr = '0;
  assign din.mark = din_mark;
  assign din.mark_lane = din_mark_lane;
  assign din.first = 1'b0;
  assign din.ramp = din_ramp;
  assign din.index = '0;
  assign din.mframe_end = 1'b0;
  assign din.aligned = 1'b1;
  assign din.pair = 1'b0;

  // Single-channel build, so the partner is never read
  assign partner.valid = 1'b0;
  assign partner.sample = '0;
  assign partner.ovr = '0;
  assign partner.mark = 1'b0;
  assign partner.mark_lane = '0;
  assign partner.first = 1'b0;
  assign partner.ramp = 1'b0;
  assign partner.index = '0;
  assign partner.mframe_end = 1'b0;
  assign partner.aligned = 1'b0;
  assign partner.pair = 1'b0;

  assign coef.update = coef_update;
  assign coef.offset = coef_offset;
  assign coef.gain = coef_gain;
  assign coef.tap = coef_tap;

  rsl_correction #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (1'b0),
      .UPPER    (1'b0)
  ) u_correction (
      .clk      (clk),
      .rst_n    (rst_n),
      .din      (din.rx),
      .partner  (partner.rx),
      .dout     (dout.tx),
      .coef     (coef.dst)
  );

  // Environment: a reset first, and marker lanes that exist
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (din_valid && din_mark) assume (din_mark_lane < 3'(NUM_LANES));
  end

endmodule

// Reference model of the two coefficient sets and of the raw neighbours,
// bound into rsl_correction. It keeps its own sets (o, g, s) from the ports
// and its own copy of the raw beats, and checks what each lane's first stage
// takes against the one set the specification names for that lane and beat,
// and against the second difference of the raw samples around it. The proof
// cuts the fold of the pending set (pending_h), so h is any value the pending
// set carries and the model follows it into the active set. The fold itself is
// checked in simulation against the reference model.
module rsl_correction_formal_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               din_valid,
    input logic [NUM_LANES-1:0][SAMPLE_W-1:0] din_sample,
    input logic                               din_mark,
    input logic [          2:0]               din_mark_lane,
    input logic                               din_ramp,
    input logic                               coef_update,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] coef_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] coef_gain,
    input logic [NUM_LANES-1:0][   TAP_W-1:0] coef_tap,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    input logic [NUM_LANES-1:0][   TAP_W-1:0] active_tap,
    input logic [NUM_LANES-1:0][ TAP_H_W-1:0] active_h,
    input logic [NUM_LANES-1:0]               active_tap_on,
    input logic [NUM_LANES-1:0]               pending_tap_on,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] pending_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] pending_gain,
    input logic [NUM_LANES-1:0][   TAP_W-1:0] pending_tap,
    input logic [NUM_LANES-1:0][ TAP_H_W-1:0] pending_h,
    input logic                               pending,
    input logic                               held_valid,
    input logic [NUM_LANES-1:0][SAMPLE_W-1:0] held_sample,
    input logic                               previous_valid,
    input logic [ SAMPLE_W-1:0]               previous_sample,
    input logic                               previous_ramp,
    input logic                               held_ramp,
    input logic [NUM_LANES-1:0][SAMPLE_W+2:0] lane_diff,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] lane_gain,
    input logic [NUM_LANES-1:0][ TAP_H_W-1:0] lane_h,
    input logic [NUM_LANES-1:0][ TAP_D_W-1:0] lane_second,
    input logic [NUM_LANES-1:0]               lane_tap_on
);

  localparam int unsigned DIFF_W = SAMPLE_W + 3;
  localparam int unsigned LAST = NUM_LANES - 1;

  logic [NUM_LANES-1:0][OFFSET_W-1:0] model_active_offset;
  logic [NUM_LANES-1:0][GAIN_W-1:0] model_active_gain;
  logic [NUM_LANES-1:0][TAP_W-1:0] model_active_tap;
  logic [NUM_LANES-1:0][TAP_H_W-1:0] model_active_h;
  logic [NUM_LANES-1:0][OFFSET_W-1:0] model_pending_offset;
  logic [NUM_LANES-1:0][GAIN_W-1:0] model_pending_gain;
  logic [NUM_LANES-1:0][TAP_W-1:0] model_pending_tap;
  logic model_pending;
  logic model_swap;

  // Raw beats of the last two cycles
  logic model_held_q;
  logic model_before_q;
  logic model_before_ramp_q;
  logic [NUM_LANES-1:0][SAMPLE_W-1:0] model_sample_q;
  logic [SAMPLE_W-1:0] model_last_q;
  logic model_mark_q;
  logic [2:0] model_mark_lane_q;
  logic model_ramp_q;

  // Expected first-stage values of the held beat
  logic checked_q;
  logic tapped_q;
  logic [NUM_LANES-1:0] expect_tap_on_q;
  logic [NUM_LANES-1:0][DIFF_W-1:0] expect_diff_q;
  logic [NUM_LANES-1:0][GAIN_W-1:0] expect_gain_q;
  logic [NUM_LANES-1:0][TAP_H_W-1:0] expect_h_q;
  logic [NUM_LANES-1:0][TAP_D_W-1:0] expect_second_q;

  assign model_swap = model_held_q && model_mark_q && model_pending;

  // The harness holds the reset in the first cycle, so no check needs a
  // first-cycle flag of its own. Such a flag would also break induction.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_pending <= 1'b0;
      model_held_q <= 1'b0;
      model_before_q <= 1'b0;
      checked_q <= 1'b0;
      tapped_q <= 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        model_active_offset[k]  <= '0;
        model_active_gain[k]    <= GAIN_UNITY;
        model_active_tap[k]     <= '0;
        model_active_h[k]       <= '0;
        model_pending_offset[k] <= '0;
        model_pending_gain[k]   <= GAIN_UNITY;
        model_pending_tap[k]    <= '0;
      end
    end else begin
      if (model_swap) begin
        model_active_offset <= model_pending_offset;
        model_active_gain   <= model_pending_gain;
        model_active_tap    <= model_pending_tap;
        model_active_h      <= pending_h;
      end
      if (coef_update) begin
        model_pending_offset <= coef_offset;
        model_pending_gain   <= coef_gain;
        model_pending_tap    <= coef_tap;
        model_pending        <= 1'b1;
      end else if (model_swap) begin
        model_pending <= 1'b0;
      end

      model_held_q   <= din_valid;
      model_before_q <= model_held_q;
      if (din_valid) begin
        model_sample_q <= din_sample;
        model_mark_q <= din_mark;
        model_mark_lane_q <= din_mark_lane;
        model_ramp_q <= din_ramp;
      end
      if (model_held_q) begin
        model_last_q <= model_sample_q[LAST];
        model_before_ramp_q <= model_ramp_q;
      end

      // Lanes from the marker lane up take the pending set in the marker beat,
      // and each neighbour is a raw sample of this beat or of the beat next to it
      checked_q <= model_held_q && !model_ramp_q;
      tapped_q  <= model_held_q;
      for (int k = 0; k < NUM_LANES; k++) begin
        logic use_pending;
        logic signed [DIFF_W-1:0] scaled;
        logic [SAMPLE_W-1:0] left;
        logic [SAMPLE_W-1:0] right;
        logic whole;
        logic signed [TAP_D_W-1:0] second;
        use_pending = model_swap && 3'(k) >= model_mark_lane_q;
        scaled = $signed({model_sample_q[k][SAMPLE_W-1], model_sample_q[k], 2'b00});
        expect_diff_q[k] <= scaled - DIFF_W'($signed(
            use_pending ? model_pending_offset[k] : model_active_offset[k]
        ));
        expect_gain_q[k] <= use_pending ? model_pending_gain[k] : model_active_gain[k];
        expect_h_q[k] <= use_pending ? pending_h[k] : model_active_h[k];
        expect_tap_on_q[k] <= (model_active_tap[k] != '0) || (model_pending_tap[k] != '0);

        left = (k == 0) ? model_last_q : model_sample_q[(k+LAST)%NUM_LANES];
        right = (k == LAST) ? din_sample[0] : model_sample_q[(k+1)%NUM_LANES];
        whole = (k != 0 || model_before_q && model_before_ramp_q == model_ramp_q)
            && (k != LAST || din_valid && din_ramp == model_ramp_q);
        second = TAP_D_W'($signed(left)) + TAP_D_W'($signed(right)) -
            TAP_D_W'($signed(model_sample_q[k])) - TAP_D_W'($signed(model_sample_q[k]));
        if (!whole) begin
          expect_second_q[k] <= '0;
        end else if (model_ramp_q) begin
          expect_second_q[k] <= TAP_D_W'($signed(second[SAMPLE_W-1:0]));
        end else begin
          expect_second_q[k] <= second;
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pending == model_pending);
      assert (active_offset == model_active_offset);
      assert (active_gain == model_active_gain);
      assert (active_tap == model_active_tap);
      assert (pending_offset == model_pending_offset);
      assert (pending_gain == model_pending_gain);
      assert (pending_tap == model_pending_tap);
      assert (held_valid == model_held_q);
      assert (previous_valid == model_before_q);
      for (int k = 0; k < NUM_LANES; k++) begin
        assert (active_h[k] == model_active_h[k]);
        assert (active_tap_on[k] == (active_tap[k] != '0));
        assert (pending_tap_on[k] == (pending_tap[k] != '0));
      end
      if (model_held_q) assert (held_sample == model_sample_q);
      if (model_before_q) begin
        assert (previous_sample == model_last_q);
        assert (previous_ramp == model_before_ramp_q);
      end
      if (model_held_q) assert (held_ramp == model_ramp_q);
      if (checked_q) begin
        for (int k = 0; k < NUM_LANES; k++) begin
          assert (lane_diff[k] == expect_diff_q[k]);
          assert (lane_gain[k] == expect_gain_q[k]);
        end
      end
      if (tapped_q) begin
        for (int k = 0; k < NUM_LANES; k++) begin
          assert (lane_tap_on[k] == expect_tap_on_q[k]);
          if (expect_tap_on_q[k]) begin
            assert (lane_h[k] == expect_h_q[k]);
            assert (lane_second[k] == expect_second_q[k]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (model_swap && model_mark_lane_q == 3'd2 && coef_update);
      cover (model_swap && model_mark_lane_q == 3'd1 && model_pending_tap[1] != '0
             && model_active_tap[0] != model_pending_tap[0] && model_before_q && din_valid);
    end
  end

endmodule

bind rsl_correction rsl_correction_formal_chk #(
    .NUM_LANES(NUM_LANES)
) u_formal_chk (
    .clk(clk),
    .rst_n(rst_n),
    .din_valid(din.valid),
    .din_sample(din.sample),
    .din_mark(din.mark),
    .din_mark_lane(din.mark_lane),
    .din_ramp(din.ramp),
    .coef_update(coef.update),
    .coef_offset(coef.offset),
    .coef_gain(coef.gain),
    .coef_tap(coef.tap),
    .active_offset(active_offset_q),
    .active_gain(active_gain_q),
    .active_tap(active_tap_q),
    .active_h(active_h_q),
    .active_tap_on(active_tap_on_q),
    .pending_tap_on(pending_tap_on_q),
    .pending_offset(pending_offset_q),
    .pending_gain(pending_gain_q),
    .pending_tap(pending_tap_q),
    .pending_h(pending_h),
    .pending(pending_q),
    .held_valid(side_q[0].valid),
    .held_sample(own_q),
    .previous_valid(previous_valid_q),
    .previous_sample(previous_q),
    .previous_ramp(previous_ramp_q),
    .held_ramp(side_q[0].ramp),
    .lane_diff({
      g_lane[3].u_lane.diff_q,
      g_lane[2].u_lane.diff_q,
      g_lane[1].u_lane.diff_q,
      g_lane[0].u_lane.diff_q
    }),
    .lane_gain({
      g_lane[3].u_lane.gain_q,
      g_lane[2].u_lane.gain_q,
      g_lane[1].u_lane.gain_q,
      g_lane[0].u_lane.gain_q
    }),
    .lane_h({
      g_lane[3].u_lane.h_q, g_lane[2].u_lane.h_q, g_lane[1].u_lane.h_q, g_lane[0].u_lane.h_q
    }),
    .lane_second({
      g_lane[3].u_lane.second_q,
      g_lane[2].u_lane.second_q,
      g_lane[1].u_lane.second_q,
      g_lane[0].u_lane.second_q
    }),
    .lane_tap_on({
      g_lane[3].u_lane.tap_on_q[0],
      g_lane[2].u_lane.tap_on_q[0],
      g_lane[1].u_lane.tap_on_q[0],
      g_lane[0].u_lane.tap_on_q[0]
    })
);
