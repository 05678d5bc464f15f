// Flat-port wrapper of one rsl_framer pair for the unit test
module rsl_framer_tb
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         pair_mode,
    input  logic [         MFRAME_W-1:0] mframe_len_m1,
    input  logic [                  1:0] beat_valid,
    input  logic [2*NUM_LANES*OUT_W-1:0] beat_sample,
    input  logic [      2*NUM_LANES-1:0] beat_ovr,
    input  logic [                  1:0] beat_mark,
    input  logic [                  5:0] beat_mark_lane,
    input  logic [                  1:0] beat_first,
    input  logic [                  1:0] beat_ramp,
    input  logic [        2*INDEX_W-1:0] beat_index,
    input  logic [                  1:0] beat_aligned,
    output logic [2*NUM_LANES*OUT_W-1:0] m_axis_tdata,
    output logic [        2*TUSER_W-1:0] m_axis_tuser,
    output logic [                  1:0] m_axis_tvalid,
    input  logic [                  1:0] m_axis_tready,
    output logic [                  1:0] evt_drop,
    output logic                         pair_enabled
);

  assign pair_enabled = PAIR_EN;

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) beat[2] ();

  for (genvar c = 0; c < 2; c++) begin : g_port
    assign beat[c].valid = beat_valid[c];
    assign beat[c].sample = beat_sample[c*NUM_LANES*OUT_W+:NUM_LANES*OUT_W];
    assign beat[c].ovr = beat_ovr[c*NUM_LANES+:NUM_LANES];
    assign beat[c].mark = beat_mark[c];
    assign beat[c].mark_lane = beat_mark_lane[3*c+:3];
    assign beat[c].first = beat_first[c];
    assign beat[c].ramp = beat_ramp[c];
    assign beat[c].index = beat_index[c*INDEX_W+:INDEX_W];
    assign beat[c].mframe_end = beat_index[c*INDEX_W+:INDEX_W] + INDEX_W'(NUM_LANES) >
        INDEX_W'(mframe_len_m1);
    assign beat[c].aligned = beat_aligned[c];
    assign beat[c].pair = pair_mode;
  end

  rsl_framer #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN),
      .UPPER    (1'b0)
  ) u_lower (
      .clk          (clk),
      .rst_n        (rst_n),
      .own          (beat[0]),
      .partner      (beat[1]),
      .m_axis_tdata (m_axis_tdata[0+:NUM_LANES*OUT_W]),
      .m_axis_tuser (m_axis_tuser[0+:TUSER_W]),
      .m_axis_tvalid(m_axis_tvalid[0]),
      .m_axis_tready(m_axis_tready[0]),
      .evt_drop     (evt_drop[0])
  );

  rsl_framer #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN),
      .UPPER    (1'b1)
  ) u_upper (
      .clk          (clk),
      .rst_n        (rst_n),
      .own          (beat[1]),
      .partner      (beat[0]),
      .m_axis_tdata (m_axis_tdata[NUM_LANES*OUT_W+:NUM_LANES*OUT_W]),
      .m_axis_tuser (m_axis_tuser[TUSER_W+:TUSER_W]),
      .m_axis_tvalid(m_axis_tvalid[1]),
      .m_axis_tready(m_axis_tready[1]),
      .evt_drop     (evt_drop[1])
  );

endmodule
