// Assertions of rsl_framer
module rsl_framer_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       beat_valid,
    input logic [NUM_LANES*OUT_W-1:0] m_axis_tdata,
    input logic [        TUSER_W-1:0] m_axis_tuser,
    input logic                       m_axis_tvalid,
    input logic                       m_axis_tready,
    input logic                       evt_drop
);

  // AXI4-Stream master rules
  a_tvalid_low_in_reset :
  assert property (@(posedge clk) !rst_n |-> !m_axis_tvalid);

  a_hold_until_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
    m_axis_tvalid && !m_axis_tready
      |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  ));

  // Drops
  a_drop_only_while_held :
  assert property (@(posedge clk) disable iff (!rst_n) evt_drop |-> $past(
      m_axis_tvalid && !m_axis_tready
  ));

  a_beat_shows :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid |=> m_axis_tvalid);

  c_drop :
  cover property (@(posedge clk) disable iff (!rst_n) evt_drop);

  c_replace_on_take :
  cover property (@(posedge clk) disable iff (!rst_n) beat_valid && m_axis_tvalid && m_axis_tready);

endmodule
