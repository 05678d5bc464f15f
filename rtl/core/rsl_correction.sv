// Offset and gain correction of one channel, four register stages deep. Each lane
// has an active and a pending coefficient set, and an offer on coef.update replaces
// the pending set. The next valid marker beat makes it active, in the lanes from the
// marker lane up in that beat and in every lane from the following beat.
module rsl_correction
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1,
    parameter bit          UPPER     = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input logic           pair_mode,
          rsl_beat_if.rx  din,
          rsl_beat_if.rx  partner,
          rsl_beat_if.tx  dout,
          rsl_coef_if.dst coef
);

  localparam int unsigned STAGES = 4;

  typedef struct packed {
    logic       valid;
    logic       mark;
    logic [2:0] mark_lane;
    logic       first;
    logic       ramp;
    logic       aligned;
  } side_t;

  logic  [NUM_LANES-1:0][OFFSET_W-1:0] active_offset_q;
  logic  [NUM_LANES-1:0][  GAIN_W-1:0] active_gain_q;
  logic  [NUM_LANES-1:0][OFFSET_W-1:0] pending_offset_q;
  logic  [NUM_LANES-1:0][  GAIN_W-1:0] pending_gain_q;
  logic                                pending_q;
  logic                                swapped_q;
  logic                                swap;
  logic  [NUM_LANES-1:0]               swap_lanes;

  side_t                               side_in;
  side_t [   STAGES-1:0]               side_q;
  logic  [   STAGES-1:0][ INDEX_W-1:0] index_q;
  logic  [   STAGES-1:0]               stage_enable;

  // Coefficient sets
  assign swap = din.valid & din.mark & pending_q;
  assign swap_lanes = swap ? {NUM_LANES{1'b1}} << din.mark_lane : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
      swapped_q <= 1'b0;
      for (int k = 0; k < NUM_LANES; k++) begin
        active_offset_q[k] <= '0;
        active_gain_q[k] <= GAIN_UNITY;
        pending_offset_q[k] <= '0;
        pending_gain_q[k] <= GAIN_UNITY;
      end
    end else begin
      swapped_q <= swap;

      if (swap) begin
        active_offset_q <= pending_offset_q;
        active_gain_q   <= pending_gain_q;
      end

      // An offer in the swap cycle waits for the next marker
      if (coef.update) begin
        pending_offset_q <= coef.offset;
        pending_gain_q <= coef.gain;
        pending_q <= 1'b1;
      end else if (swap) begin
        pending_q <= 1'b0;
      end
    end
  end

  assign coef.active_offset = active_offset_q;
  assign coef.active_gain = active_gain_q;
  assign coef.pending = pending_q;
  assign coef.swapped = swapped_q;

  // Side band delay
  assign side_in = '{
          valid: din.valid,
          mark: din.mark,
          mark_lane: din.mark_lane,
          first: din.first,
          ramp: din.ramp,
          aligned: din.aligned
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

  // Lanes
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
    rsl_corr_lane u_lane (
        .clk           (clk),
        .stage_enable  (stage_enable),
        .sample        (din.sample[k]),
        .ovr           (din.ovr[k]),
        .bypass        (din.ramp),
        .swap          (swap_lanes[k]),
        .active_offset (active_offset_q[k]),
        .active_gain   (active_gain_q[k]),
        .pending_offset(pending_offset_q[k]),
        .pending_gain  (pending_gain_q[k]),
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
  assign dout.aligned = side_q[STAGES-1].aligned;
  assign dout.index = index_q[STAGES-1];

endmodule
