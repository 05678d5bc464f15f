// Formal harness of one rsl_framer port: hold, take-once and drop accounting
module rsl_framer_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2,
    parameter bit          PAIR_EN   = 1'b0,
    parameter bit          UPPER     = 1'b0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                own_valid,
    input logic                partner_valid,
    input logic                pair_mode,
    input logic                m_axis_tready,
    input logic [   OUT_W-1:0] watched_tag,
    input logic [         2:0] mark_lane,
    input logic                mark
);

  localparam int unsigned TAG_W = OUT_W;

  logic                       init_q = 1'b1;
  logic                       arrival;
  logic [          TAG_W-1:0] arrival_tag_q;
  logic [NUM_LANES*OUT_W-1:0] m_axis_tdata;
  logic [        TUSER_W-1:0] m_axis_tuser;
  logic                       m_axis_tvalid;
  logic                       evt_drop;
  logic [          TAG_W-1:0] taken_tag;

  // Every lane of both beats carries the arrival number, so lane 0 of TDATA
  // names the beat on the port in either mode.
  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) own ();

  rsl_beat_if #(
      .NUM_LANES  (NUM_LANES),
      .SAMPLE_BITS(OUT_W)
  ) partner ();

  assign own.valid = own_valid;
  assign own.sample = {NUM_LANES{arrival_tag_q}};
  assign own.ovr = '0;
  assign own.mark = mark;
  assign own.mark_lane = mark_lane;
  assign own.first = 1'b0;
  assign own.ramp = 1'b0;
  assign own.index = INDEX_W'(arrival_tag_q);
  assign own.mframe_end = 1'b0;
  assign own.aligned = 1'b1;
  assign own.pair = pair_mode;

  assign partner.valid = partner_valid;
  assign partner.sample = {NUM_LANES{arrival_tag_q}};
  assign partner.ovr = '0;
  assign partner.mark = mark;
  assign partner.mark_lane = mark_lane;
  assign partner.first = 1'b0;
  assign partner.ramp = 1'b0;
  assign partner.index = INDEX_W'(arrival_tag_q);
  assign partner.mframe_end = 1'b0;
  assign partner.aligned = 1'b1;
  assign partner.pair = pair_mode;

  rsl_framer #(
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN),
      .UPPER    (UPPER)
  ) u_framer (
      .clk          (clk),
      .rst_n        (rst_n),
      .own          (own),
      .partner      (partner),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .evt_drop     (evt_drop)
  );

  assign arrival   = own_valid && (!(PAIR_EN && pair_mode) || partner_valid);
  assign taken_tag = m_axis_tdata[TAG_W-1:0];

  // Environment
  logic watched_tag_q;
  logic pair_mode_q;

  always_ff @(posedge clk) begin
    init_q      <= 1'b0;
    pair_mode_q <= pair_mode;
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (pair_mode == pair_mode_q);
    end
  end

  // Arrival numbering and accounting, restarted by every reset
  logic [TAG_W-1:0] arrived_q;
  logic [TAG_W-1:0] taken_q;
  logic [TAG_W-1:0] dropped_q;
  logic             drop_due_q;
  logic             tracking_q;
  logic [TAG_W-1:0] watched_q;
  logic [      1:0] watched_out_q;
  logic             watched_drop_due_q;
  logic             watched_arrived_q;
  logic             have_taken_q;
  logic [TAG_W-1:0] last_taken_q;

  assign arrival_tag_q = arrived_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q          <= '0;
      taken_q            <= '0;
      dropped_q          <= '0;
      drop_due_q         <= 1'b0;
      tracking_q         <= 1'b1;
      watched_q          <= watched_tag;
      watched_out_q      <= '0;
      watched_drop_due_q <= 1'b0;
      watched_arrived_q  <= 1'b0;
      have_taken_q       <= 1'b0;
      last_taken_q       <= '0;
    end else begin
      arrived_q <= arrived_q + TAG_W'(arrival);
      taken_q <= taken_q + TAG_W'(m_axis_tvalid && m_axis_tready);
      dropped_q <= dropped_q + TAG_W'(evt_drop);
      drop_due_q <= arrival && m_axis_tvalid && !m_axis_tready;
      tracking_q <= tracking_q && (arrived_q != '1);

      // Watched beat
      if (arrival && arrived_q == watched_q) begin
        watched_arrived_q <= 1'b1;
      end
      watched_drop_due_q <= arrival && arrived_q == watched_q && m_axis_tvalid && !m_axis_tready;
      watched_out_q <= watched_out_q
          + 2'(m_axis_tvalid && m_axis_tready && taken_tag == watched_q)
          + 2'(evt_drop && watched_drop_due_q);

      if (m_axis_tvalid && m_axis_tready) begin
        have_taken_q <= 1'b1;
        last_taken_q <= taken_tag;
      end
    end
  end

  always_comb begin
    if (!init_q && rst_n && tracking_q) begin
      // Every beat is on the port, taken, reported dropped or due to be reported
      assert (arrived_q == taken_q + dropped_q + TAG_W'(m_axis_tvalid) + TAG_W'(drop_due_q));

      // A drop is reported in the cycle after the beat met a held one
      assert (evt_drop == drop_due_q);

      // Beats leave in order and once
      if (m_axis_tvalid && m_axis_tready && have_taken_q) begin
        assert (taken_tag > last_taken_q);
      end
      if (m_axis_tvalid) begin
        assert (taken_tag < arrived_q);
      end
      if (m_axis_tvalid && have_taken_q) begin
        assert (taken_tag > last_taken_q);
      end
      if (have_taken_q) begin
        assert (last_taken_q < arrived_q);
      end

      // The watched beat leaves exactly once
      assert (watched_arrived_q == (watched_q < arrived_q));
      assert (watched_out_q <= 2'd1);
      if (watched_out_q != '0) begin
        assert (watched_arrived_q);
        assert (!(m_axis_tvalid && taken_tag == watched_q));
        assert (!watched_drop_due_q);
      end
      if (watched_drop_due_q) begin
        assert (!(m_axis_tvalid && taken_tag == watched_q));
      end
      if (watched_arrived_q && !watched_drop_due_q &&
          !(m_axis_tvalid && taken_tag == watched_q)) begin
        assert (watched_out_q == 2'd1);
      end
    end
  end

  // Held beat stays unchanged
  logic                       hold_q;
  logic [NUM_LANES*OUT_W-1:0] tdata_q;
  logic [        TUSER_W-1:0] tuser_q;

  always_ff @(posedge clk) begin
    hold_q  <= rst_n && m_axis_tvalid && !m_axis_tready;
    tdata_q <= m_axis_tdata;
    tuser_q <= m_axis_tuser;
  end

  always_comb begin
    if (!init_q && rst_n && hold_q) begin
      assert (m_axis_tvalid);
      assert (m_axis_tdata == tdata_q);
      assert (m_axis_tuser == tuser_q);
    end
    if (!rst_n) begin
      assert (!m_axis_tvalid);
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      cover (evt_drop && m_axis_tvalid && m_axis_tready);
      cover (watched_out_q == 2'd1 && watched_q == TAG_W'(3));
    end
  end

endmodule
