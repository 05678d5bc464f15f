// Assertions of rsl_stats_engine
module rsl_stats_engine_chk #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned GROUP = 0,
    parameter int unsigned SQ_W = 52,
    parameter int unsigned ADJ_W = 53,
    parameter int unsigned SUM_W = 38,
    parameter int unsigned OVR_W = 21,
    parameter int unsigned HISTORY_W = 128
) (
    input logic                              clk,
    input logic                              rst_n,
    input logic                              enable,
    input logic                              busy,
    input logic                              started,
    input logic                              done,
    input logic                              discarded,
    input logic [            1:0]            finished,
    input logic                              pair_mode,
    input logic [            3:0]            window_log2_m10,
    input logic                              squares_kind,
    input logic                              adjacent_kind,
    input logic                              bandwidth_kind,
    input logic                              accept,
    input logic [            1:0]            request_kind,
    input logic [            3:0]            request_lag,
    input logic [            3:0]            lag,
    input logic [  HISTORY_W-1:0]            partner_history,
    input logic [2*NUM_LANES-1:0][     15:0] lane_partner,
    input logic [            1:0]            window_consume,
    input logic [            1:0]            window_capture,
    input logic [2*NUM_LANES-1:0]            lane_take,
    input logic [2*NUM_LANES-1:0]            lane_clear,
    input logic [2*NUM_LANES-1:0]            lane_update,
    input logic [2*NUM_LANES-1:0]            lane_active,
    input logic [2*NUM_LANES-1:0]            lane_square_update,
    input logic [2*NUM_LANES-1:0]            lane_square_active,
    input logic [2*NUM_LANES-1:0][ SQ_W-1:0] lane_sq,
    input logic [2*NUM_LANES-1:0][ADJ_W-1:0] lane_adj,
    input logic [2*NUM_LANES-1:0][SUM_W-1:0] lane_sum,
    input logic [2*NUM_LANES-1:0][OVR_W-1:0] lane_ovr
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned COUNT_W = 22;

  logic                               bandwidth_busy;

  logic [NUM_SUBADC-1:0][COUNT_W-1:0] take_count_q;
  logic [           3:0]              window_log2_m10_q;
  logic [   COUNT_W-1:0]              window_length;

  // Checks start one edge after a reset at a real clock edge
  logic                               past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // Samples taken per sub-ADC since its window started
  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_SUBADC; i++) begin
      if (!rst_n || lane_clear[i]) begin
        take_count_q[i] <= '0;
      end else if (lane_take[i]) begin
        take_count_q[i] <= take_count_q[i] + 1'b1;
      end
    end
  end

  // Length code of the request the engine took, the last one seen while idle.
  // Codes above 10 run the longest window.
  always_ff @(posedge clk) begin
    if (!busy) begin
      window_log2_m10_q <= window_log2_m10 > 4'd10 ? 4'd10 : window_log2_m10;
    end
  end

  assign window_length = COUNT_W'(1) << (10 + 32'(window_log2_m10_q));

  // Window length exact on every channel that finished
  for (genvar i = 0; i < NUM_SUBADC; i++) begin : g_subadc
    logic channel_finished;

    assign channel_finished = pair_mode ? finished[0] : finished[i/NUM_LANES];

    a_window_length :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
        done
    ) && channel_finished |-> take_count_q[i] == window_length)
    else $error("group %0d sub-ADC %0d took %0d samples", GROUP, i, take_count_q[i]);
  end

  // No accumulator update and no enable outside a window
  a_update_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lane_update != '0 |-> busy);

  a_idle_between_windows :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !busy |->
      lane_active == '0 && window_consume == '0 && window_capture == '0);

  // SQ takes products only in squares and adjacent windows, and the third
  // multiplier runs only in adjacent windows
  a_square_kind :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lane_square_update != '0 |->
      busy && (squares_kind || adjacent_kind));

  a_third_mult_adjacent :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lane_square_active != '0 |->
      busy && adjacent_kind);

  // Every window starts from empty accumulators, SQ included
  for (genvar i = 0; i < NUM_SUBADC; i++) begin : g_clear
    a_cleared_at_start :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) lane_clear[i] |=>
        lane_sq[i] == '0 && lane_adj[i] == '0 && lane_sum[i] == '0 && lane_ovr[i] == '0)
    else $error("group %0d sub-ADC %0d not cleared at window start", GROUP, i);
  end

  // Nothing in flight when the window ends, since the end flushes the lanes
  a_drained_at_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      done
  ) |-> $past(
      lane_active
  ) == '0);

  // Results stable while done
  a_results_stable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) done && $past(
      done
  ) |-> $stable(
      {lane_sq, lane_adj, lane_sum, lane_ovr}
  ));

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) started |-> !done);

  a_discard_without_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) discarded |-> !done && !started);

  // Bandwidth windows. The lag arrives with the request and holds while the window
  // runs, and the partner path is still outside bandwidth windows.
  assign bandwidth_busy = busy && bandwidth_kind;

  a_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      accept && request_kind == rsl_pkg::KIND_BANDWIDTH |->
      request_lag >= 4'(rsl_pkg::MIN_LAG) && request_lag <= 4'(rsl_pkg::MAX_LAG))
  else $error("group %0d bandwidth window requested with lag %0d", GROUP, request_lag);

  a_lag_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      bandwidth_busy |-> request_lag == lag)
  else
    $error("group %0d lag changed from %0d to %0d in a bandwidth window", GROUP, lag, request_lag);

  a_partner_history_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !bandwidth_busy |=> $stable(
      partner_history
  ));

  a_partner_select_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !bandwidth_busy |-> lane_partner == '0);

  c_bandwidth_lag_2 :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      done
  ) && bandwidth_kind && lag == 4'd2 && finished != '0);

  c_bandwidth_lag_12 :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      done
  ) && bandwidth_kind && lag == 4'd12 && finished != '0);

  a_done_needs_enable :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(
      done
  ) |-> $past(
      enable
  ));

endmodule
