// Assertions and cover points of the bandwidth rule engine
module rsl_cal_bandwidth_chk #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned NUM_MODES = NUM_LANES / 2
) (
    input logic clk,
    input logic rst_n,

    input logic                      clear,
    input logic                      start,
    input logic                      busy,
    input logic                      done,
    input logic                      step_valid,
    input logic [NUM_LANES-1:0][1:0] step,
    input logic                      gated,

    input logic                 front_busy,
    input logic                 front_held,
    input logic                 back_busy,
    input logic                 front_request,
    input logic                 back_request,
    input logic                 back_issue,
    input logic                 back_wide,
    input logic                 state_write,
    input logic [NUM_MODES-1:0] gate_open,
    input logic [NUM_MODES-1:0] mode_step
);

  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // Arithmetic
  a_one_user :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !(front_request && back_request));

  a_issue_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (back_issue || back_wide) |-> back_request);

  a_halves_in_turn :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !(front_busy && back_busy));

  a_busy_covers_halves :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) (front_busy || back_busy) |-> busy);

  // Handshake
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) start |-> !busy);

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) done |-> !busy);

  a_step_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $rose(step_valid) |-> done);

  a_step_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) !done && !$past(
      start
  ) && !$past(
      clear
  ) |-> $stable(
      step
  ) && $stable(
      step_valid
  ));

  // A clear aborts any run at once
  a_clear_aborts :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $past(
      clear
  ) |-> !busy && !done && !step_valid);

  a_gated_no_step :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) done && gated |-> !step_valid && step == '0);

  a_no_step_zero :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) done && !step_valid |-> step == '0);

  // Gate and steps of the windows that formed numerators
  c_gate_open :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) state_write && gate_open != '0);

  c_gate_shut :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) state_write && gate_open != '1);

  c_mode_step :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) state_write && mode_step != '0);

  c_no_mode_step :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) state_write && mode_step == '0);

  c_front_held :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) front_held);

  c_spread_gated :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) done && gated);

endmodule
