// Assertions for the calibration sequencer
module rsl_cal_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned STEP_W = 5,
    parameter int unsigned WINDOW_STATE_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [WINDOW_STATE_W-1:0]                            window_state,
    input logic                                                 processing,
    input logic                                                 window_open,
    input logic                                                 qual_start,
    input logic                                                 update_en,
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
    input logic                                                 cal_enable
);

  // Budget of the update enable per window
  localparam int unsigned UPDATE_BUDGET = 496;
  localparam int unsigned NUM_WINDOW_STATES = 10;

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

  a_trim_step_limit :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) trim_update |-> step_in_range);

endmodule
