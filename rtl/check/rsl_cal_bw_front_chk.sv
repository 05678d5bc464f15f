// Assertions for the front half of the bandwidth rule
module rsl_cal_bw_front_chk
  import rsl_bw_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned NUM_ROWS  = num_rows(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic             start,
    input logic [LAG_W-1:0] lag,
    input logic             busy,
    input logic             done,
    input logic             held,

    // Adder sources and multiplier requests of the cycle
    input logic [2:0] wide_sources,
    input logic [5:0] mult_wants,
    input logic       mult_issued,

    input rho_t  [1:0][ NUM_LAGS-1:0] rho,
    input logic  [1:0][ NUM_LAGS-1:0] rho_valid,
    input mean_t [1:0][ NUM_ROWS-1:0] means,
    input x_t    [1:0][NUM_LANES-1:0] x_now,
    input x_t    [1:0][NUM_LANES-1:0] x_one,
    input logic  [1:0]                x_one_valid,
    input logic                       product_lag
);

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // Arithmetic issue
  a_one_adder_source :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) $onehot0(wide_sources));

  a_multiplier_never_idles_on_a_request :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) |mult_wants |-> mult_issued);

  a_multiplier_only_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) mult_issued |-> busy);

  // Start and done
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) start |-> !busy);

  a_start_lag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      start |-> lag >= LAG_W'(1) && lag <= LAG_W'(NUM_LAGS - 1));

  a_done_ends_a_share :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) done |-> !busy && $past(
      busy
  ));

  a_held_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) held |-> done);

  // Outputs for the back half
  a_outputs_stable_while_idle :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      !busy && !clear && !start |=> $stable(
      rho
  ) && $stable(
      rho_valid
  ) && $stable(
      means
  ) && $stable(
      x_now
  ) && $stable(
      x_one
  ) && $stable(
      x_one_valid
  ) && $stable(
      product_lag
  ));

  a_rho_zero_always_valid :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      rho_valid[0][0] && rho_valid[1][0] && rho[0][0] == rho_t'(1 << RHO_FRAC) &&
      rho[1][0] == rho_t'(1 << RHO_FRAC));

  c_held :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid) held);

endmodule
