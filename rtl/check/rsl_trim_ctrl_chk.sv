// Assertions for the skew trim controller
module rsl_trim_ctrl_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned STEP_W = 5
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         frame_boundary,
    input logic                                         frame_boundary_ahead,
    input logic [       7:0]                            ack_timeout,
    input logic [TRIM_W-1:0]                            trim_min,
    input logic [TRIM_W-1:0]                            trim_max,
    input logic                                         pair_mode,
    input logic                                         update,
    input logic                                         busy,
    input logic [       1:0][NUM_LANES-1:0][STEP_W-1:0] step,
    input logic [       1:0]                            trim_load,
    input logic [       1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,
    input logic [       1:0]                            ack_sync,
    input logic                                         commit_applied,
    input logic                                         cal_enable,
    input logic [       1:0][NUM_LANES-1:0][TRIM_W-1:0] manual_code,
    input logic                                         take_manual
);

  localparam int unsigned COUNT_W = 13;
  localparam logic [COUNT_W-1:0] LOAD_CYCLES_MAX = COUNT_W'(16 * 255);

  logic [COUNT_W-1:0] load_window;

  assign load_window = (ack_timeout == '0) ? COUNT_W'(16) : {1'b0, ack_timeout, 4'h0};

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  for (genvar ch = 0; ch < 2; ch++) begin : g_ch

    // Cycles with the load high, including this one
    logic [COUNT_W-1:0] load_cycles_q;
    logic [COUNT_W-1:0] load_cycles;
    logic may_fall_q;

    assign load_cycles = load_cycles_q + COUNT_W'(trim_load[ch]);

    always_ff @(posedge clk) begin
      if (!rst_n || !trim_load[ch]) begin
        load_cycles_q <= '0;
      end else begin
        load_cycles_q <= load_cycles;
      end
    end

    // A $past of the combinational count gave false failures in Verilator,
    // so the permission to fall is registered here instead.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        may_fall_q <= 1'b0;
      end else begin
        may_fall_q <= ack_sync[ch] || load_cycles >= load_window;
      end
    end

    a_rise_on_boundary :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        trim_load[ch]
    ) |-> frame_boundary)
    else $error("trim_load[%0d] rose outside a frame boundary cycle", ch);

    a_rise_announced :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        trim_load[ch]
    ) |-> $past(
        frame_boundary_ahead
    ))
    else $error("trim_load[%0d] rose without an announced frame boundary", ch);

    // Codes stable from the cycle before the load rises until the acknowledge falls
    a_codes_held :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_load[ch] || ack_sync[
        ch
    ] |-> $stable(
        trim_code[ch]
    ))
    else $error("trim_code[%0d] changed with the load or the acknowledge high", ch);

    a_no_load_while_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        trim_load[ch]
    ) |-> !ack_sync[ch])
    else $error("trim_load[%0d] rose while the acknowledge was still high", ch);

    a_codes_stable :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_load[ch] && $past(
        trim_load[ch]
    ) |-> $stable(
        trim_code[ch]
    ))
    else $error("trim_code[%0d] changed while trim_load was high", ch);

    a_codes_lead_load :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        trim_load[ch]
    ) |-> $stable(
        trim_code[ch]
    ))
    else $error("trim_code[%0d] changed in the cycle trim_load rose", ch);

    a_fall_on_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_load[ch] && ack_sync[ch] |=> !trim_load[
        ch
    ])
    else $error("trim_load[%0d] stayed high after the acknowledge was seen", ch);

    a_fall_after_ack :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $fell(
        trim_load[ch]
    ) |-> may_fall_q)
    else $error("trim_load[%0d] fell without an acknowledge or a timeout", ch);

    a_load_within_window :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) load_cycles <= load_window)
    else $error("trim_load[%0d] high beyond 16 times ACK_TIMEOUT cycles", ch);

    // Loads after a calibration update with a code at each range limit, and a
    // load that times out
    logic at_min, at_max, updated_q;

    always_ff @(posedge clk) begin
      if (!rst_n || $rose(trim_load[ch])) updated_q <= 1'b0;
      else if (update && !busy) updated_q <= 1'b1;
    end

    always_comb begin
      at_min = 1'b0;
      at_max = 1'b0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        at_min |= trim_code[ch][lane] == trim_min;
        at_max |= trim_code[ch][lane] == trim_max;
      end
    end

    c_load_at_min :
    cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        trim_load[ch]
    ) && updated_q && at_min);

    c_load_at_max :
    cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        trim_load[ch]
    ) && updated_q && at_max);

    c_ack_timeout :
    cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $fell(
        trim_load[ch]
    ) && !$past(
        ack_sync[ch]
    ));

    a_load_bounded :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) load_cycles <= LOAD_CYCLES_MAX)
    else $error("trim_load[%0d] held beyond the longest timeout", ch);
  end

  // Steps beyond the largest step of 15 codes
  localparam logic signed [STEP_W-1:0] STEP_MAX = STEP_W'(15);

  logic step_too_large;

  always_comb begin
    step_too_large = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ($signed(step[ch][lane]) > STEP_MAX || $signed(step[ch][lane]) < -STEP_MAX) begin
          step_too_large = 1'b1;
        end
      end
    end
  end

  a_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) update && !busy |-> !step_too_large)
  else $error("update step beyond 15 codes");

  // Manual trims. Every commit owes a load of the manual codes except one made
  // with ENABLE set before and after it, which leaves the trims to calibration.
  logic commit_q;
  logic enable_q;
  logic manual_owed_now;
  logic manual_owed_q;

  assign manual_owed_now = commit_q && !(enable_q && cal_enable);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q      <= 1'b0;
      enable_q      <= 1'b0;
      manual_owed_q <= 1'b0;
    end else begin
      commit_q      <= commit_applied;
      enable_q      <= cal_enable;
      manual_owed_q <= (manual_owed_q || manual_owed_now) && !take_manual;
    end
  end

  a_manual_commit_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) manual_owed_now |-> busy)
  else $error("commit owing a manual trim load left the controller free");

  a_manual_owed :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) take_manual |-> manual_owed_now || manual_owed_q)
  else $error("manual trims taken without a commit that loads them");

  a_manual_codes :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) take_manual |=> trim_code == $past(
      manual_code
  ))
  else $error("manual load codes differ from the active TRIM registers");

  a_pair_together :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) pair_mode |-> $rose(
      trim_load[0]
  ) == $rose(
      trim_load[1]
  ))
  else $error("pair-mode loads did not rise together");

endmodule
