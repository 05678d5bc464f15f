// AXI4-Stream master of one channel, with hold-and-drop and the pair-mode merge.
// A held beat stays on the port until TREADY takes it, and a beat that arrives
// meanwhile is dropped and reported on evt_drop. In pair mode the port carries
// half of each 2L-sample group of the merged stream A0 B0 A1 B1 and so on, the
// lower half on port 2g and the upper half on port 2g+1 (UPPER), with the merged
// index counted modulo 2P of the channel that formed it. Each beat is merged
// or not by the pair flag it carries from the correction, so the beats in
// flight at a mode change keep the format their tap terms were formed in.
module rsl_framer
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1,
    parameter bit          UPPER     = 1'b0
) (
    input  logic                                clk,
    input  logic                                rst_n,
           rsl_beat_if.rx                       own,
           rsl_beat_if.rx                       partner,
    output logic          [NUM_LANES*OUT_W-1:0] m_axis_tdata,
    output logic          [        TUSER_W-1:0] m_axis_tuser,
    output logic                                m_axis_tvalid,
    input  logic                                m_axis_tready,
    output logic                                evt_drop
);

  logic                                  beat_valid;
  logic [      NUM_LANES-1:0][OUT_W-1:0] beat_sample;
  logic [      NUM_LANES-1:0]            beat_ovr;
  logic [        TUSER_W-1:0]            beat_user;
  logic                                  load;

  logic                                  tvalid_q;
  logic [NUM_LANES*OUT_W-1:0]            tdata_q;
  logic [        TUSER_W-1:0]            tuser_q;
  logic                                  drop_q;

  // Beat of this port
  if (PAIR_EN) begin : g_pair
    // Channel A of the pair is port 2g, channel B is port 2g+1
    logic [NUM_LANES-1:0][OUT_W-1:0] merged_sample;
    logic [NUM_LANES-1:0]            merged_ovr;
    logic [  INDEX_W-1:0]            merged_index;
    logic                            a_mark;
    logic [          2:0]            a_mark_lane;
    logic [  INDEX_W-2:0]            a_index;

    assign a_mark = UPPER ? partner.mark : own.mark;
    assign a_mark_lane = UPPER ? partner.mark_lane : own.mark_lane;
    assign a_index = UPPER ? partner.index[INDEX_W-2:0] : own.index[INDEX_W-2:0];

    // Port lane m carries merged sample s = m (+L on the upper port), which is
    // lane s/2 of A for even s and of B for odd s
    for (genvar m = 0; m < NUM_LANES; m++) begin : g_merge
      localparam int unsigned MERGED = m + (UPPER ? NUM_LANES : 0);
      localparam int unsigned SOURCE_LANE = MERGED >> 1;
      localparam bit FROM_B = MERGED[0];

      if (FROM_B == UPPER) begin : g_own
        assign merged_sample[m] = own.sample[SOURCE_LANE];
        assign merged_ovr[m] = own.ovr[SOURCE_LANE];
      end else begin : g_partner
        assign merged_sample[m] = partner.sample[SOURCE_LANE];
        assign merged_ovr[m] = partner.ovr[SOURCE_LANE];
      end
    end

    // Merged index modulo 2P
    if (UPPER) begin : g_wrap
      // We take the wrap from A's beat rather than from the applied P, because
      // A keeps its old P until its index wraps. P is a multiple of L, so in
      // the last beat of a multiframe 2*index + L reaches 2P exactly when the
      // index has its top lane bit set, and the wrapped value is 2r - L, where
      // r is the index modulo L.
      localparam int unsigned LANE_W = $clog2(NUM_LANES);

      logic [INDEX_W-1:0] index_plain;
      logic [INDEX_W-1:0] index_wrapped;

      assign index_plain = {a_index, 1'b0} + INDEX_W'(NUM_LANES);
      assign index_wrapped = INDEX_W'({a_index[LANE_W-1:0], 1'b0}) - INDEX_W'(NUM_LANES);
      assign merged_index = (partner.mframe_end && a_index[LANE_W-1]) ? index_wrapped : index_plain;
    end else begin : g_no_wrap
      assign merged_index = {a_index, 1'b0};
    end

    always_comb begin
      beat_user = '0;
      if (own.pair) begin
        beat_valid = own.valid & partner.valid;
        beat_sample = merged_sample;
        beat_ovr = merged_ovr;
        beat_user[TUSER_INDEX_LSB+:INDEX_W] = merged_index;
        beat_user[TUSER_SOF_BIT] = a_mark;
        beat_user[TUSER_LANE_LSB+:TUSER_LANE_W] = a_mark ? {a_mark_lane, 1'b0} : '0;
        beat_user[TUSER_ALIGNED_BIT] = own.aligned & partner.aligned;
      end else begin
        beat_valid = own.valid;
        beat_sample = own.sample;
        beat_ovr = own.ovr;
        beat_user[TUSER_INDEX_LSB+:INDEX_W] = own.index;
        beat_user[TUSER_SOF_BIT] = own.mark;
        beat_user[TUSER_LANE_LSB+:TUSER_LANE_W] = own.mark ? TUSER_LANE_W'(own.mark_lane) : '0;
        beat_user[TUSER_ALIGNED_BIT] = own.aligned;
      end
      beat_user[TUSER_OVR_BIT] = |beat_ovr;
    end
  end else begin : g_single
    always_comb begin
      beat_valid = own.valid;
      beat_sample = own.sample;
      beat_ovr = own.ovr;
      beat_user = '0;
      beat_user[TUSER_INDEX_LSB+:INDEX_W] = own.index;
      beat_user[TUSER_SOF_BIT] = own.mark;
      beat_user[TUSER_LANE_LSB+:TUSER_LANE_W] = own.mark ? TUSER_LANE_W'(own.mark_lane) : '0;
      beat_user[TUSER_ALIGNED_BIT] = own.aligned;
      beat_user[TUSER_OVR_BIT] = |beat_ovr;
    end
  end

  // Hold and drop
  assign load = beat_valid & (~tvalid_q | m_axis_tready);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tvalid_q <= 1'b0;
      drop_q   <= 1'b0;
    end else begin
      if (load) begin
        tvalid_q <= 1'b1;
      end else if (m_axis_tready) begin
        tvalid_q <= 1'b0;
      end
      drop_q <= beat_valid & tvalid_q & ~m_axis_tready;
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      tdata_q <= beat_sample;
      tuser_q <= beat_user;
    end
  end

  // TVALID is gated with the reset because the register only clears at the
  // first clock edge of a synchronous reset, and AXI4-Stream wants it low for
  // the whole reset.
  assign m_axis_tvalid = tvalid_q & rst_n;
  assign m_axis_tdata = tdata_q;
  assign m_axis_tuser = tuser_q;
  assign evt_drop = drop_q;

endmodule
