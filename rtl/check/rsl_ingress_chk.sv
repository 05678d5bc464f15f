// Assertions for one ingress channel
module rsl_ingress_chk
  import rsl_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                adc_clk,
    input logic                adc_rst_n,
    input logic [EB_PTR_W-1:0] wr_gray,
    input logic [EB_PTR_W-1:0] rd_gray,
    input logic                ram_we,
    input logic                wr_full,
    input logic                wr_flushed_adc,
    input logic                restart_armed,
    input logic                restart_valid,
    input logic                restart_count,
    input logic                rd_pop,
    input logic                rd_release_now,
    input logic                rd_equalize,
    input logic [   OCC_W-1:0] rd_occupancy,
    input logic                rd_head_first,
    input logic                head_word_first,
    input logic                rd_released,
    input logic                rd_aligned,
    input logic                align_mode,
    input logic                ch_enable,
    input logic                aligned,
    input logic                beat_valid,
    input logic                beat_aligned,
    input logic [ FRAME_W-1:0] offer_len_m1,
    input logic                offer_epoch,
    input logic [ FRAME_W+1:0] offer_step,
    input logic                offer_acked,
    input logic                rd_flushing,
    input logic                rd_streaming,
    input logic                rd_epoch,
    input logic                take_epoch,
    input logic [ FRAME_W+1:0] take_step,
    input logic [EB_PTR_W-2:0] ram_waddr,
    input logic [EB_PTR_W-2:0] ram_raddr,
    input logic                head_mark,
    input logic [ FRAME_W+1:0] check_step
);

  // Pointer steps
  logic [EB_PTR_W-1:0] wr_gray_q;
  logic [EB_PTR_W-1:0] rd_gray_q;
  logic [EB_PTR_W-1:0] wr_gray_change;
  logic [EB_PTR_W-1:0] rd_gray_change;

  // Checks start after each domain has been through a reset at a real clock
  // edge, and those that look back start one edge later
  logic wr_reset_seen;
  logic wr_past_valid;
  logic rd_reset_seen;
  logic rd_past_valid;

  rsl_chk_start #(
      .DELAY(0)
  ) u_wr_reset_seen (
      .clk   (adc_clk),
      .rst_n (adc_rst_n),
      .active(wr_reset_seen)
  );

  rsl_chk_start u_wr_past_valid (
      .clk   (adc_clk),
      .rst_n (adc_rst_n),
      .active(wr_past_valid)
  );

  rsl_chk_start #(
      .DELAY(0)
  ) u_rd_reset_seen (
      .clk   (clk),
      .rst_n (rst_n),
      .active(rd_reset_seen)
  );

  rsl_chk_start u_rd_past_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .active(rd_past_valid)
  );

  // Reset in the last core cycle, skipping time zero as the start-up gate
  // does. A checker is never synthesized, so it may start from a declared
  // value.
  /* verilator lint_off PROCASSINIT */
  logic rd_reset_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge adc_clk) begin
    wr_gray_q <= wr_gray;
  end

  always_ff @(posedge clk) begin
    rd_gray_q  <= rd_gray;
    rd_reset_q <= !rst_n && $time > 0;
  end

  assign wr_gray_change = wr_gray ^ wr_gray_q;
  assign rd_gray_change = rd_gray ^ rd_gray_q;

  a_wr_gray_step :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n || !wr_past_valid) (wr_reset_seen && $past(
      adc_rst_n
  )) |-> $countones(
      wr_gray_change
  ) <= 1)
  else $error("write pointer changed more than one Gray bit");

  // The read pointer jumps once per flush when it is set to the write pointer
  a_rd_gray_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) (rd_reset_seen && $past(
      rst_n
  ) && !$past(
      rd_equalize
  )) |-> $countones(
      rd_gray_change
  ) <= 1)
  else $error("read pointer changed more than one Gray bit");

  // Buffer edges
  a_no_write_full :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n || !wr_past_valid) ram_we |-> !wr_full)
  else $error("write into a full buffer");

  a_no_write_flushed :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n || !wr_past_valid) ram_we |-> !wr_flushed_adc)
  else $error("write while the write side is flushed");

  a_no_read_empty :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) rd_pop |-> (rd_occupancy != '0))
  else $error("pop from an empty buffer");

  // The registered head tag must match the buffer word whenever one is there
  a_head_first_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) ($past(
      rst_n
  ) && !$past(
      rd_pop || rd_equalize
  ) && (rd_occupancy != '0)) |-> (rd_head_first == head_word_first))
  else $error("registered head-word tag differs from the buffer");

  // Release
  a_pop_released :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) rd_pop |-> (rd_released || rd_release_now))
  else $error("pop before release");

  a_beat_released :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) beat_valid |-> $past(
      rd_pop && (rd_released || rd_release_now)
  ))
  else $error("beat valid without a released pop");

  // TUSER.ALIGN only on beats that the FSM released on an enabled channel
  a_beat_aligned_released :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) beat_valid && beat_aligned |-> $past(
      aligned && align_mode && ch_enable && (rd_aligned || rd_release_now)
  ))
  else $error("beat marked aligned on a read side not released in aligned mode");

  // Frame length offer. Outside a flush the offered F must hold still from
  // the toggle until the write side returns it, and it never moves without a
  // toggle.
  a_offer_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) (rd_reset_seen && $past(
      rst_n
  ) && !$past(
      offer_acked || rd_flushing
  )) |-> $stable(
      offer_len_m1
  ))
  else $error("offered frame length changed before the write side took it");

  a_offer_toggled :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) (rd_reset_seen && $past(
      rst_n
  ) && $changed(
      offer_len_m1
  )) |-> $changed(
      offer_epoch
  ))
  else $error("offered frame length changed without a new offer");

  // A running read side offers again only once the last offer has come back
  // and it has popped a marker of it
  a_offer_rule :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) (rd_reset_seen && $past(
      rst_n
  ) && $changed(
      offer_epoch
  )) |-> $past(
      rd_flushing || (offer_acked && rd_streaming && (rd_epoch == offer_epoch))
  ))
  else $error("frame length offered against the offer rule");

  // Outside a flush, a write side that holds the current offer places its
  // frame starts with the offer's step
  a_take_step :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n || !wr_past_valid) (rst_n && ram_we && !rd_flushing && (take_epoch == offer_epoch)) |-> (take_step == offer_step))
  else $error("write side frame step differs from the offer it holds");

  // A frame that starts at a popped marker is checked with the step the
  // write side held when it wrote that marker. The copy follows every buffer
  // write, so it needs no reset.
  logic [FRAME_W+1:0] stored_step_q[EB_DEPTH];

  always_ff @(posedge adc_clk) begin
    if (ram_we) begin
      stored_step_q[ram_waddr] <= take_step;
    end
  end

  a_marker_step :
  assert property (@(posedge clk) disable iff (!rst_n || !rd_past_valid) (rd_pop && head_mark) |-> (check_step == stored_step_q[ram_raddr]))
  else $error("frame checked with step %0d, placed with %0d", check_step, stored_step_q[ram_raddr]);

  // Restart tracking counts only after a valid word and then a low word,
  // both seen with the arm high
  logic armed_valid_q;

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n || !restart_armed) begin
      armed_valid_q <= 1'b0;
    end else if (restart_valid) begin
      armed_valid_q <= 1'b1;
    end
  end

  a_restart_after_gap :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n || !wr_past_valid) $rose(
      restart_count
  ) |-> $past(
      restart_armed && !restart_valid && armed_valid_q
  ))
  else $error("restart tracking counts without a valid word and a gap after the arm");

  // The reset cycle is registered here instead of using |=>, because the
  // simulator's $past terms start from random values at the first edge.
  a_no_beat_in_reset :
  assert property (@(posedge clk) rd_reset_q |-> !beat_valid)
  else $error("beat valid after a core reset cycle");

endmodule
