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
    input logic [                        2:0] din_mark_lane,
    input logic                               din_ramp,
    input logic                               coef_update,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] coef_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] coef_gain
);

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(SAMPLE_W)
  ) din ();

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
  assign din.aligned = 1'b1;

  assign coef.update = coef_update;
  assign coef.offset = coef_offset;
  assign coef.gain = coef_gain;

  rsl_correction #(
      .NUM_LANES(NUM_LANES)
  ) u_correction (
      .clk  (clk),
      .rst_n(rst_n),
      .din  (din.rx),
      .dout (dout.tx),
      .coef (coef.dst)
  );

  // Environment: a reset first, and marker lanes that exist
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (din_valid && din_mark) assume (din_mark_lane < 3'(NUM_LANES));
  end

endmodule

// Reference model of the two coefficient sets, bound into rsl_correction. It
// keeps its own active and pending sets from the ports and checks the offset
// and gain that each lane's first stage takes against the one set the
// specification names for that lane and beat.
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
    input logic [                        2:0] din_mark_lane,
    input logic                               din_ramp,
    input logic                               coef_update,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] coef_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] coef_gain,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    input logic [NUM_LANES-1:0][OFFSET_W-1:0] pending_offset,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] pending_gain,
    input logic                               pending,
    input logic [NUM_LANES-1:0][SAMPLE_W+2:0] lane_diff,
    input logic [NUM_LANES-1:0][  GAIN_W-1:0] lane_gain
);

  localparam int unsigned DIFF_W = SAMPLE_W + 3;

  logic [NUM_LANES-1:0][OFFSET_W-1:0] model_active_offset;
  logic [NUM_LANES-1:0][GAIN_W-1:0] model_active_gain;
  logic [NUM_LANES-1:0][OFFSET_W-1:0] model_pending_offset;
  logic [NUM_LANES-1:0][GAIN_W-1:0] model_pending_gain;
  logic model_pending;
  logic model_swap;

  // Expected first-stage values of the last beat
  logic checked_q;
  logic [NUM_LANES-1:0][DIFF_W-1:0] expect_diff_q;
  logic [NUM_LANES-1:0][GAIN_W-1:0] expect_gain_q;

  assign model_swap = din_valid && din_mark && model_pending;

  // The harness holds the reset in the first cycle, so no check needs a
  // first-cycle flag of its own. Such a flag would also break induction.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_pending <= 1'b0;
      checked_q <= 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        model_active_offset[k]  <= '0;
        model_active_gain[k]    <= GAIN_UNITY;
        model_pending_offset[k] <= '0;
        model_pending_gain[k]   <= GAIN_UNITY;
      end
    end else begin
      if (model_swap) begin
        model_active_offset <= model_pending_offset;
        model_active_gain   <= model_pending_gain;
      end
      if (coef_update) begin
        model_pending_offset <= coef_offset;
        model_pending_gain   <= coef_gain;
        model_pending        <= 1'b1;
      end else if (model_swap) begin
        model_pending <= 1'b0;
      end

      // Lanes from the marker lane up take the pending set in the marker beat
      checked_q <= din_valid && !din_ramp;
      for (int k = 0; k < NUM_LANES; k++) begin
        logic use_pending;
        logic signed [DIFF_W-1:0] scaled;
        use_pending = model_swap && 3'(k) >= din_mark_lane;
        scaled = $signed({din_sample[k][SAMPLE_W-1], din_sample[k], 2'b00});
        expect_diff_q[k] <= scaled - DIFF_W'($signed(use_pending ? model_pending_offset[k] : model_active_offset[k]));
        expect_gain_q[k] <= use_pending ? model_pending_gain[k] : model_active_gain[k];
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assert (pending == model_pending);
      assert (active_offset == model_active_offset);
      assert (active_gain == model_active_gain);
      assert (pending_offset == model_pending_offset);
      assert (pending_gain == model_pending_gain);
      if (checked_q) begin
        for (int k = 0; k < NUM_LANES; k++) begin
          assert (lane_diff[k] == expect_diff_q[k]);
          assert (lane_gain[k] == expect_gain_q[k]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (model_swap && din_mark_lane == 3'd2 && coef_update);
    end
  end

endmodule

bind rsl_correction rsl_correction_formal_chk #(
    .NUM_LANES(NUM_LANES)
) u_formal_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .din_valid    (din.valid),
    .din_sample   (din.sample),
    .din_mark     (din.mark),
    .din_mark_lane(din.mark_lane),
    .din_ramp     (din.ramp),
    .coef_update  (coef.update),
    .coef_offset  (coef.offset),
    .coef_gain    (coef.gain),
    .active_offset(active_offset_q),
    .active_gain  (active_gain_q),
    .pending_offset(pending_offset_q),
    .pending_gain (pending_gain_q),
    .pending      (pending_q),
    .lane_diff    ({
      g_lane[3].u_lane.diff_q, g_lane[2].u_lane.diff_q, g_lane[1].u_lane.diff_q, g_lane[0].u_lane.diff_q
    }),
    .lane_gain    ({
      g_lane[3].u_lane.gain_q, g_lane[2].u_lane.gain_q, g_lane[1].u_lane.gain_q, g_lane[0].u_lane.gain_q
    })
);
