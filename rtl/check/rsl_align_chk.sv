// Assertions of the alignment FSM and its divider reset handshake
module rsl_align_chk #(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8
) (
    input logic                                       clk,
    input logic                                       rst_n,
    input logic                                       div_reset_req,
    input logic                                       ack_sync,
    input logic                                       check_active,
    input logic                                       leaving_align,
    input logic                                       divider_edge,
    input logic                                       off_grid_edge,
    input logic                                       in_release,
    input logic                                       in_start,
    input logic                                       align_mode,
    input logic                                       restart_arm,
    input logic                                       start_valid,
    input logic                                       release_pulse,
    input logic                                       lock_event,
    input logic                                       in_locked,
    input logic                  [        NUM_CH-1:0] flush,
    input logic                  [        NUM_CH-1:0] wr_flushed,
    input logic                  [        NUM_CH-1:0] wr_running,
    input logic                  [        NUM_CH-1:0] ch_enable,
    input logic                                       frame_boundary,
    input logic                  [rsl_pkg::FRAME_W:0] frame_len,
    input logic                  [rsl_pkg::FRAME_W:0] frame_left,
    input logic                                       frame_restart,
    input logic                                       frame_rephase,
    input rsl_pkg::align_cause_e                      cause,
    input logic                                       begin_align,
    input rsl_pkg::sysref_mode_e                      taken_mode,
    input rsl_pkg::margin_side_e                      taken_side,
    input rsl_pkg::sysref_mode_e                      held_mode,
    input rsl_pkg::margin_side_e                      held_side,
    input rsl_pkg::sysref_mode_e                      capture_mode,
    input rsl_pkg::margin_side_e                      capture_side,
    input logic                                       edge_valid,
    input logic                                       gap
);

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n || !past_valid);

  // Four-phase divider reset handshake
  a_req_rise_ack_low :
  assert property ($rose(div_reset_req) |-> !$past(ack_sync));

  a_req_held :
  assert property ($fell(div_reset_req) |-> $past(ack_sync || leaving_align || divider_edge));

  // No request before the register check has passed
  a_req_after_check :
  assert property ($rose(div_reset_req) |-> !$past(check_active));

  // Release only from START into aligned mode
  a_release_after_start :
  assert property (release_pulse |-> $past(in_start));

  a_release_aligned :
  assert property (release_pulse |-> align_mode);

  a_release_one_cycle :
  assert property (release_pulse |=> !release_pulse);

  a_restart_arm_aligned :
  assert property (restart_arm |-> align_mode);

  a_start_valid_armed :
  assert property (start_valid |-> restart_arm);

  // Restart arm. The request needs six cycles with the arm high and every
  // enabled write side running, and the arm falls only with an off-grid
  // divider edge, the release or the end of the alignment.
  localparam int unsigned ARM_CYCLES = 6;

  logic arm_running;
  logic [2:0] arm_cycles_q;

  assign arm_running = restart_arm && &(wr_running | ~ch_enable);

  always_ff @(posedge clk) begin
    if (!rst_n || !arm_running) arm_cycles_q <= '0;
    else if (arm_cycles_q != 3'(ARM_CYCLES)) arm_cycles_q <= arm_cycles_q + 1'b1;
  end

  a_req_after_arm :
  assert property ($rose(div_reset_req) |-> arm_cycles_q == 3'(ARM_CYCLES));

  a_arm_fall :
  assert property ($fell(restart_arm) |-> $past(off_grid_edge || in_release || leaving_align));

  a_lock_event :
  assert property (lock_event |-> in_locked && $past(release_pulse));

  // Capture settings. The capture takes a word's settings two cycles before
  // its report, so an edge or gap of word t - 2 or later is reported under
  // the ALIGN_CTRL that the FSM took in cycle t.
  localparam int unsigned SETTINGS_AHEAD = 2;

  a_capture_takes_settings :
  assert property (begin_align |-> capture_side == taken_side && capture_mode == taken_mode);

  a_capture_holds_settings :
  assert property (!begin_align |-> capture_side == held_side && capture_mode == held_mode);

  a_report_settings :
  assert property ((edge_valid || gap) && !$past(
      begin_align
  ) |-> $past(
      capture_side, SETTINGS_AHEAD
  ) == held_side && $past(
      capture_mode, SETTINGS_AHEAD
  ) == held_mode);

  // Flush held until the ingress reports it done
  for (genvar c = 0; c < NUM_CH; c++) begin : g_flush
    a_flush_done :
    assert property ($fell(flush[c]) |-> $past(wr_flushed[c] || !wr_running[c]));
  end

  // Frame boundaries every F samples. The first boundary after a reset,
  // restart or re-phase only has to come within F samples.
  int unsigned cycles_since, span, frame_samples;
  logic exact;

  assign span = cycles_since * NUM_LANES;
  assign frame_samples = 32'(frame_len);

  always_ff @(posedge clk) begin
    if (!rst_n || frame_restart || frame_rephase) begin
      cycles_since <= 0;
      exact <= 1'b0;
    end else if (frame_boundary) begin
      cycles_since <= 1;
      exact <= 1'b1;
    end else if (cycles_since < 32'h0010_0000) begin
      cycles_since <= cycles_since + 1;
    end
  end

  a_frame_period :
  assert property (frame_boundary && exact |->
      span + NUM_LANES > frame_samples && span < frame_samples + NUM_LANES);

  a_frame_not_late :
  assert property (!frame_boundary |-> span < frame_samples + NUM_LANES);

  a_frame_left_range :
  assert property (frame_left < frame_len);

  // Every cause the FSM records, ERROR causes and the lock loss in LOCKED
  rsl_pkg::align_cause_e cause_q;

  always_ff @(posedge clk) cause_q <= cause;

  // The covergroup expansion declares members that are never read
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */
  covergroup cg_align with function sample (int unsigned recorded);
    cp_cause: coverpoint recorded {
      bins config_error = {rsl_pkg::CAUSE_CONFIG};
      bins search_timeout = {rsl_pkg::CAUSE_SEARCH_TIMEOUT};
      bins ack_timeout = {rsl_pkg::CAUSE_ACK_TIMEOUT};
      bins start_late = {rsl_pkg::CAUSE_START_LATE};
      bins head_word = {rsl_pkg::CAUSE_HEAD_WORD};
      bins occupancy = {rsl_pkg::CAUSE_OCCUPANCY};
      bins lock_lost = {rsl_pkg::CAUSE_LOCK_LOST};
    }
  endgroup
  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  cg_align align_cov = new;

  always_ff @(posedge clk) begin
    if (rst_n && past_valid && cause != cause_q && cause != rsl_pkg::CAUSE_NONE)
      align_cov.sample(int'(cause));
  end

endmodule
