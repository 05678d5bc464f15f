// Assertions of the APB register block
module rsl_apb_regs_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic      [          15:0]                           paddr,
    input logic                                                 psel,
    input logic                                                 penable,
    input logic                                                 pwrite,
    input logic      [          31:0]                           pwdata,
    input logic      [           3:0]                           pstrb,
    input logic                                                 pready,
    input logic      [          31:0]                           prdata,
    input logic                                                 pslverr,
    input logic                                                 irq,
    input logic                                                 frame_boundary,
    input logic                                                 shadow_write,
    input logic                                                 commit_request,
    input logic                                                 commit_pending,
    input logic                                                 commit_apply,
    input logic      [          31:0]                           irq_status,
    input logic      [          31:0]                           irq_enable,
    input logic      [          31:0]                           ch_irq_status,
    input logic      [          31:0]                           ch_irq_enable,
    input logic      [          31:0]                           cal_irq_status,
    input logic      [          31:0]                           cal_irq_enable,
    input logic                                                 cmd_align_start,
    input logic                                                 cmd_align_stop,
    input logic                                                 cmd_relock,
    input logic      [    NUM_CH-1:0]                           ramp_committed,
    input skew_cfg_t                                            skew_committed,
    input logic      [    NUM_CH-1:0][NUM_LANES-1:0][     31:0] coef_committed,
    input logic      [    NUM_CH-1:0][NUM_LANES-1:0][TAP_W-1:0] tap_committed,
    input logic      [    NUM_CH-1:0][NUM_LANES-1:0][     31:0] trim_committed,
    input logic      [(NUM_CH/2)-1:0][         10:0][     31:0] cal_committed
);

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // Reset in the last cycle, skipping time zero as the start-up gate does.
  // A checker is never synthesized, so it may start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic reset_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    reset_q <= !rst_n && $time > 0;
  end

  logic irq_any;

  assign irq_any = |(irq_status & irq_enable) || |(ch_irq_status & ch_irq_enable) ||
      |(cal_irq_status & cal_irq_enable);

  // Master side of APB4
  apb_setup_then_access :
  assume property (@(posedge clk) disable iff (!rst_n || !past_valid) psel && !penable |=> psel && penable);

  apb_enable_with_select :
  assume property (@(posedge clk) disable iff (!rst_n || !past_valid) penable |-> psel);

  apb_stable_while_waiting :
  assume property (@(posedge clk) disable iff (!rst_n || !past_valid)
      psel && penable && !pready |=> psel && penable && $stable(
      paddr
  ) && $stable(
      pwrite
  ) && $stable(
      pwdata
  ) && $stable(
      pstrb
  ));

  // Slave response
  // The reset cycle is registered here instead of using |=>, because the
  // simulator's $past terms start from random values at the first edge.
  pready_low_in_reset :
  assert property (@(posedge clk) reset_q |-> !pready);

  pready_only_in_access :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pready |-> psel && penable);

  pready_single_cycle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pready |=> !pready);

  pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pslverr |-> pready);

  write_without_wait :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) psel && !penable && pwrite |=> pready);

  read_one_wait_state :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      psel && !penable && !pwrite |=> !pready ##1 pready);

  prdata_changes_on_read_only :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $changed(
      prdata
  ) |-> pready && !pwrite);

  // Commit and committed set
  commit_on_boundary :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit_apply |-> frame_boundary && commit_pending);

  commit_when_due :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      commit_pending && frame_boundary |-> commit_apply);

  committed_set_only_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      rst_n
  ) && !$past(
      commit_apply
  ) |-> $stable(
      ramp_committed
  ) && $stable(
      skew_committed
  ) && $stable(
      coef_committed
  ) && $stable(
      tap_committed
  ) && $stable(
      trim_committed
  ) && $stable(
      cal_committed
  ));

  // Interrupt and commands
  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      rst_n
  ) |-> irq == $past(
      irq_any
  ));

  one_alignment_command :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $onehot0(
      {cmd_align_start, cmd_align_stop, cmd_relock}
  ));

  // Writes that land on the local frame boundary
  c_shadow_write_on_boundary :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) shadow_write && frame_boundary);

  c_commit_on_boundary :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) commit_request && frame_boundary);

endmodule
