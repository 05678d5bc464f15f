// Formal harness of the pair-mode merge: the two rsl_framer ports of one group
// carry the merged stream A0 B0 A1 B1 and so on, with the merged index counted
// modulo 2P for a symbolic legal multiframe length P.
module rsl_pair_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                beat_valid,
    input logic [ INDEX_W-1:0] beat_index,
    input logic                mark,
    input logic [         2:0] mark_lane,
    input logic [MFRAME_W-1:0] mframe_len_m1,
    input logic [         1:0] tready
);

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned SEQ_W = OUT_W - 1 - LANE_W;
  localparam int unsigned DATA_W = NUM_LANES * OUT_W;
  localparam int unsigned WIDE_W = INDEX_W + 2;

  // Every sample is tagged with its beat number, channel and lane
  logic [SEQ_W-1:0] seq_q;
  logic [WIDE_W-1:0] period;

  assign period = WIDE_W'(mframe_len_m1) + 1'b1;

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) channel[2] ();

  for (genvar c = 0; c < 2; c++) begin : g_channel
    for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
      assign channel[c].sample[k] = {seq_q, 1'(c), LANE_W'(k)};
    end
    assign channel[c].valid = beat_valid;
    assign channel[c].ovr = '0;
    assign channel[c].mark = mark;
    assign channel[c].mark_lane = mark_lane;
    assign channel[c].first = 1'b0;
    assign channel[c].ramp = 1'b0;
    assign channel[c].index = beat_index;
    assign channel[c].mframe_end = WIDE_W'(beat_index) + WIDE_W'(NUM_LANES) >= period;
    assign channel[c].aligned = 1'b1;
    assign channel[c].pair = 1'b1;
  end

  logic [1:0][ DATA_W-1:0] tdata;
  logic [1:0][TUSER_W-1:0] tuser;
  logic [1:0]              tvalid;
  logic [1:0]              drop;

  // Port 2g carries channel A as its own beat, port 2g+1 channel B
  for (genvar port = 0; port < 2; port++) begin : g_port
    rsl_framer #(
        .NUM_LANES(NUM_LANES),
        .PAIR_EN  (1'b1),
        .UPPER    (1'(port))
    ) u_framer (
        .clk          (clk),
        .rst_n        (rst_n),
        .own          (channel[port].rx),
        .partner      (channel[1-port].rx),
        .m_axis_tdata (tdata[port]),
        .m_axis_tuser (tuser[port]),
        .m_axis_tvalid(tvalid[port]),
        .m_axis_tready(tready[port]),
        .evt_drop     (drop[port])
    );
  end

  // Environment
  // P is a legal multiframe length (a multiple of L from 32L to 2^24) and is
  // settled, as it is from an alignment start on. The channel index is below P.
  logic init_q = 1'b1;
  logic [MFRAME_W-1:0] mframe_len_m1_q;

  always_ff @(posedge clk) begin
    init_q <= 1'b0;
    mframe_len_m1_q <= mframe_len_m1;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
    else assume (mframe_len_m1 == mframe_len_m1_q);
    assume (period >= WIDE_W'(32 * NUM_LANES));
    assume (period[LANE_W-1:0] == '0);
    assume (WIDE_W'(beat_index) < period);
    assume (4'(mark_lane) < 4'(NUM_LANES));
  end

  // Beat numbering
  always_ff @(posedge clk) begin
    if (!rst_n) seq_q <= '0;
    else if (beat_valid) seq_q <= seq_q + 1'b1;
  end

  // Expected merged index of each port, computed at full width
  logic [1:0][INDEX_W-1:0] expect_index;

  for (genvar port = 0; port < 2; port++) begin : g_expect
    logic [WIDE_W-1:0] merged;
    assign merged = {1'b0, beat_index, 1'b0} + WIDE_W'(port * NUM_LANES);
    assign expect_index[port] = INDEX_W'(merged >= 2 * period ? merged - 2 * period : merged);
  end

  // Reference of the beat that each port holds
  logic [1:0]              loaded_q;
  logic [1:0][SEQ_W-1:0]   held_seq_q;
  logic [1:0][INDEX_W-1:0] held_index_q;
  logic [1:0]              held_mark_q;
  logic [1:0][2:0]         held_lane_q;
  logic [1:0]              took_q;
  logic [1:0]              reloaded_q;
  logic                    both_ready_q;

  always_ff @(posedge clk) begin
    both_ready_q <= !rst_n || tready == 2'b11;
    for (int port = 0; port < 2; port++) begin
      took_q[port] <= rst_n && tvalid[port] && tready[port];
      reloaded_q[port] <= beat_valid && (!tvalid[port] || tready[port]);
      if (!rst_n) begin
        loaded_q[port] <= 1'b0;
      end else begin
        if (beat_valid && (!tvalid[port] || tready[port])) begin
          loaded_q[port] <= 1'b1;
          held_seq_q[port] <= seq_q;
          held_index_q[port] <= expect_index[port];
          held_mark_q[port] <= mark;
          held_lane_q[port] <= mark_lane;
        end
      end
    end
  end

  always_comb begin
    if (!init_q && rst_n) begin
      for (int port = 0; port < 2; port++) begin
        if (tvalid[port]) begin
          assert (loaded_q[port]);

          // Port lane m carries merged sample m + port*L, which is lane
          // (m + port*L)/2 of channel A for an even position and of B for an odd one
          for (int m = 0; m < NUM_LANES; m++) begin
            assert (tdata[port][m*OUT_W+:OUT_W] == {
              held_seq_q[port], 1'(m % 2), LANE_W'((m + port * NUM_LANES) / 2)
            });
          end

          // Merged index modulo 2P, marker lane in merged samples
          assert (tuser[port][TUSER_INDEX_LSB+:INDEX_W] == held_index_q[port]);
          assert (tuser[port][TUSER_SOF_BIT] == held_mark_q[port]);
          if (held_mark_q[port]) begin
            assert (tuser[port][TUSER_LANE_LSB+:TUSER_LANE_W] == TUSER_LANE_W'({held_lane_q[port], 1'b0}));
          end
        end

        // A taken beat is not offered again
        if (took_q[port] && !reloaded_q[port]) assert (!tvalid[port]);
      end

      // With both ports ready, the two halves of every merged group leave together
      if (both_ready_q) begin
        assert (tvalid[0] == tvalid[1]);
        if (tvalid[0]) assert (held_seq_q[0] == held_seq_q[1]);
      end
    end
  end

  // Reachability: the upper port wraps at 2P, with P beyond 2^23
  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      cover (tvalid[1] && held_index_q[1] < 24'(NUM_LANES) && period > WIDE_W'(1 << 23));
      cover (tvalid[0] && tvalid[1] && held_seq_q[0] == SEQ_W'(3));
    end
  end

endmodule
