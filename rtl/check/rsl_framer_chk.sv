// Assertions of rsl_framer
module rsl_framer_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1,
    parameter bit          UPPER     = 1'b0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       pair_mode,
    input logic                       partner_pair,
    input logic                       own_valid,
    input logic                       partner_valid,
    input logic [        INDEX_W-2:0] own_index,
    input logic [        INDEX_W-2:0] partner_index,
    input logic                       own_mframe_end,
    input logic                       partner_mframe_end,
    input logic                       beat_valid,
    input logic [        INDEX_W-1:0] beat_index,
    input logic [NUM_LANES*OUT_W-1:0] m_axis_tdata,
    input logic [        TUSER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic                       evt_drop
);

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // AXI4-Stream master rules
  // TVALID is gated by rst_n itself, so this one holds from time zero.
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    m_axis_tvalid && !m_axis_tready
      |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));

  // Drops
  a_drop_only_while_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) evt_drop |-> $past(
      m_axis_tvalid && !m_axis_tready
  ));

  a_beat_shows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) beat_valid |=> m_axis_tvalid);

  // Both channels of a group form their beats in the same mode
  a_pair_flags_agree :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    own_valid && partner_valid |-> pair_mode == partner_pair);

  // Merged index of a pair. Only the last beat of A's multiframe can wrap,
  // and there P is the multiple of L just above A's index.
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned WIDE_W = INDEX_W + 2;

  logic [INDEX_W-2:0] channel_index;
  logic               channel_end;
  logic [ WIDE_W-1:0] unwrapped_index;
  logic [ WIDE_W-1:0] double_period;
  logic [ WIDE_W-1:0] expected_index;
  logic [INDEX_W-1:0] merged_index;
  logic               index_checked;

  assign channel_index = UPPER ? partner_index : own_index;
  assign channel_end = UPPER ? partner_mframe_end : own_mframe_end;
  assign merged_index = beat_index;
  assign unwrapped_index = WIDE_W'({channel_index, 1'b0}) + (UPPER ? WIDE_W'(NUM_LANES) : '0);
  assign double_period = (WIDE_W'(channel_index[INDEX_W-2:LANE_W]) + 1'b1) << (LANE_W + 1);
  assign expected_index = (channel_end && unwrapped_index >= double_period) ?
      unwrapped_index - double_period : unwrapped_index;
  assign index_checked = PAIR_EN && pair_mode && beat_valid;

  a_pair_index_wraps :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    index_checked |-> WIDE_W'(merged_index) == expected_index);

  c_pair_index_wrap :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
    index_checked && WIDE_W'(merged_index) < unwrapped_index);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) evt_drop);

  c_replace_on_take :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) beat_valid && m_axis_tvalid && m_axis_tready);

endmodule
