// Assertions for the calibration sequencer
module rsl_cal_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned STEP_W = 5,
    parameter int unsigned WINDOW_STATE_W = 4,
    parameter int unsigned GEARS_W = 1,
    parameter int unsigned STOP_W = 1,
    parameter int unsigned AVERAGE_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [WINDOW_STATE_W-1:0]                            window_state,
    input logic                                                 processing,
    input logic                                                 between_windows,
    input logic                                                 window_open,
    input logic                                                 qual_start,
    input logic                                                 update_en,
    input logic                                                 qual_arith_request,
    input logic                                                 update_arith_request,
    input logic [               1:0]                            coef_update,
    input logic                                                 request,
    input logic                                                 started,
    input logic [               1:0]                            kind,
    input logic                                                 trim_update,
    input logic                                                 trim_busy,
    input logic                                                 trim_wait,
    input logic                                                 trim_applied,
    input logic [               1:0]                            trim_update_ch,
    input logic [               1:0][NUM_LANES-1:0][STEP_W-1:0] trim_step,
    input logic [              31:0]                            gear_skew,
    input logic                                                 cal_idle,
    input logic                                                 gap_done,
    input logic                                                 settle_done,
    input logic                                                 cal_enable,

    // Loop state of both sets
    input logic        pair_mode,
    input logic        window_pair,
    input logic        window_tap_en,
    input logic [10:0] tap_clamp,
    input logic        count_cycle,

    // Bandwidth rule engine and tap steps
    input logic                                              rule_clear,
    input logic                                              rule_start,
    input logic                                              rule_busy,
    input logic                                              rule_done,
    input logic                                              rule_gated,
    input logic [          3:0]                              rule_lag,
    input logic                                              step_valid,
    input logic                                              tap_pass,
    input logic                                              tap_set,
    input logic [          1:0]                              update_init,
    input logic                                              tap_range,
    input logic [  GEARS_W-1:0]                              gears,
    input logic [          1:0][NUM_LANES-1:0][OFFSET_W-1:0] offset,
    input logic [          1:0][NUM_LANES-1:0][  GAIN_W-1:0] gain,
    input logic [          1:0][NUM_LANES-1:0][   TAP_W-1:0] tap,
    input logic [          1:0]                              coef_changed,
    input logic [          1:0][NUM_LANES-1:0][  STEP_W-1:0] trim_moves,
    input logic [          1:0]                              skew_updated,
    input logic [   STOP_W-1:0]                              stop_state,
    input logic [AVERAGE_W-1:0]                              average_state
);

  // Budget of the update enable per window, and what the rule engine may add
  localparam int unsigned UPDATE_BUDGET = 496;
  localparam int unsigned RULE_BUDGET = 1024;
  localparam int unsigned NUM_WINDOW_STATES = 12;
  localparam logic [3:0] LAST_PRODUCT_LAG = NUM_LANES == 4 ? 4'd4 : 4'd3;

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  logic [9:0] busy_cycles_q;

  always_ff @(posedge clk) begin
    if (!rst_n || qual_start) begin
      busy_cycles_q <= '0;
    end else if (update_en && busy_cycles_q != '1) begin
      busy_cycles_q <= busy_cycles_q + 1'b1;
    end
  end

  // The next window start reloads the settings while this count still runs
  // on, so the rule allowance is taken with the count.
  logic [10:0] total_cycles_q;
  logic rule_allowed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      total_cycles_q <= '0;
      rule_allowed_q <= 1'b0;
    end else if (qual_start) begin
      total_cycles_q <= '0;
      rule_allowed_q <= window_tap_en && !window_pair;
    end else if ((update_en || rule_busy) && total_cycles_q != '1) begin
      total_cycles_q <= total_cycles_q + 1'b1;
    end
  end

  // Largest programmed skew step
  logic [7:0] step_max;

  always_comb begin
    step_max = '0;
    for (int g = 0; g < 4; g++) begin
      if (gear_skew[8*g+:8] > step_max) begin
        step_max = gear_skew[8*g+:8];
      end
    end
  end

  logic step_in_range;

  always_comb begin
    step_in_range = 1'b1;
    for (int ch = 0; ch < 2; ch++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic signed [STEP_W-1:0] value;
        value = $signed(trim_step[ch][lane]);
        if ((value < 0 ? -int'(value) : int'(value)) > int'(step_max)) begin
          step_in_range = 1'b0;
        end
      end
    end
  end

  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) window_state < WINDOW_STATE_W'(NUM_WINDOW_STATES));

  a_update_only_while_processing :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) update_en |-> processing);

  a_arith_one_user :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !(qual_arith_request && update_arith_request));

  a_update_budget :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) busy_cycles_q <= 10'(UPDATE_BUDGET));

  a_offer_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) coef_update != '0 |-> !window_open);

  // The top level passes the sequencer's offers only while ENABLE is set. In
  // the cycle ENABLE falls the commit's own offer takes the correction.
  a_offer_only_while_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) coef_update != '0 |-> cal_enable || $past(
      cal_enable
  ));

  a_no_offer_in_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) coef_update != '0 |-> !cal_idle);

  a_request_after_gap_and_settle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      request
  ) |-> gap_done && settle_done);

  a_request_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) request && !started |=> !request || $stable(
      kind
  ));

  // A trim update is held with its data until the controller takes it, and only
  // ENABLE falling withdraws it
  a_trim_update_channels :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update |-> trim_update_ch != '0);

  a_trim_update_owned :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update |-> cal_enable);

  a_trim_update_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update && trim_busy |=> trim_update || !cal_enable);

  a_trim_update_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update && $past(
      trim_update && trim_busy
  ) |-> $stable(
      trim_step
  ) && $stable(
      trim_update_ch
  ));

  a_trim_wait_after_accept :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update && !trim_busy |=> trim_wait);

  c_trim_wait_left_by_enable :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_wait && !cal_enable && !trim_applied);

  // ENABLE clear or a pair-mode change drops the window being processed. From
  // the cycle the sequencer sees it until that window is left, the loop state
  // stays as it is. ENABLE rising in between changes nothing either, because
  // the loops restart only with the next window's results.
  logic enable_q, pair_q, dropped_q;
  logic pair_moved, dropping;

  assign pair_moved = cal_enable && enable_q && pair_mode != pair_q && !cal_idle;
  assign dropping   = !cal_enable || pair_moved || dropped_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q  <= 1'b0;
      pair_q    <= 1'b0;
      dropped_q <= 1'b0;
    end else begin
      enable_q  <= cal_enable;
      pair_q    <= pair_mode;
      dropped_q <= dropping && !between_windows;
    end
  end

  localparam int unsigned LOOP_W = GEARS_W + 2 * NUM_LANES * (OFFSET_W + GAIN_W + TAP_W + STEP_W) +
      4 + STOP_W + AVERAGE_W;

  logic [LOOP_W-1:0] loop_state;

  assign loop_state = {
    gears, offset, gain, tap, coef_changed, trim_moves, skew_updated, stop_state, average_state
  };

  a_loop_kept_while_dropped :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) dropping |=> $stable(
      loop_state
  ));

  c_update_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      dropping
  ) && processing && update_en);

  a_trim_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update |-> step_in_range);

  // Bandwidth loop. Taps move only in the tap pass of a bandwidth window that
  // stepped, or when the loops load the correction's set.
  a_rule_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rule_start |-> !rule_busy && !rule_clear);

  a_rule_budget :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) total_cycles_q <= 11'(UPDATE_BUDGET) +
      (rule_allowed_q ? 11'(RULE_BUDGET) : 11'd0));

  a_no_bandwidth_window_unless_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) request && kind == KIND_BANDWIDTH |->
      window_tap_en && !window_pair);

  a_no_rule_in_pair_mode :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) rule_start |-> !window_pair && window_tap_en);

  a_tap_pass_after_step :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) tap_pass |-> processing &&
      kind == KIND_BANDWIDTH && step_valid);

  a_taps_change_with_step :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $changed(
      tap
  ) |-> $past(
      tap_pass || update_init != '0
  ));

  // Every tap of a set that stepped sits within the clamp when the window is counted
  logic [1:0] stepped_q;
  logic [1:0] taps_in_range;

  always_ff @(posedge clk) begin
    if (!rst_n || count_cycle || between_windows) begin
      stepped_q <= '0;
    end else if (tap_pass) begin
      stepped_q[tap_set] <= 1'b1;
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      taps_in_range[ch] = 1'b1;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ($signed(
                tap[ch][lane]
            ) > $signed(
                {1'b0, tap_clamp}
            ) || $signed(
                tap[ch][lane]
            ) < -$signed(
                {1'b0, tap_clamp}
            )) begin
          taps_in_range[ch] = 1'b0;
        end
      end
    end
  end

  a_taps_within_clamp :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) count_cycle |->
      (taps_in_range | ~stepped_q) == 2'b11);

  c_spread_gate_open :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) rule_done && !rule_gated &&
      rule_lag >= 4'd2 && rule_lag <= LAST_PRODUCT_LAG);

  c_spread_gate_shut :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) rule_done && rule_gated);

  c_tap_clamp_hit :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) tap_range);

  // Only the tap pass moves a gear in a bandwidth window
  c_tap_gear_shift :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) processing && kind == KIND_BANDWIDTH &&
      $changed(
      gears[GEARS_W-1-:16]
  ));

  c_bandwidth_window_dropped :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) !cal_enable && processing &&
      kind == KIND_BANDWIDTH);

endmodule
