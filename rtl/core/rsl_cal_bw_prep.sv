// Means and correlations of the set that the back half of the bandwidth rule loads when it starts
module rsl_cal_bw_prep
  import rsl_bw_pkg::*;
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned NUM_ROWS  = num_rows(NUM_LANES)
) (
    input logic clk,

    input logic             pick,
    input logic [LAG_W-1:0] lag,

    input rho_t  [NUM_LAGS-1:0] rho,
    input mean_t [NUM_ROWS-1:0] means,

    output held_t                      c0,
    output held_t                      c_one,
    output held_t                      c_lag,
    output held_t                      d_one,
    output held_t                      d_lag,
    output logic signed [MULT_A_W-1:0] a_one,
    output logic signed [MULT_A_W-1:0] a_lag,
    output rho_t                       rho_zero,
    output rho_t                       rho_one,
    output rho_t                       rho_two,
    output rho_t                       rho_lag,
    output rho_t                       rho_after,
    output rho_t                       rho_before
);

  localparam int unsigned TERM_FRAC = 23;
  localparam int unsigned WEIGHT_FRAC = 17;

  // Rounding by adding half, taken on the bits above the half so the adder is short
  function automatic total_t rounded_mean(mean_t mean, int unsigned shift);
    return (total_t'(mean >>> (shift - 1)) + total_t'(1)) >>> 1;
  endfunction

  function automatic held_t term(mean_t mean);
    return hold_held(rounded_mean(mean, MEAN_FRAC - TERM_FRAC));
  endfunction

  function automatic logic signed [MULT_A_W-1:0] weight(mean_t mean);
    return hold_port(rounded_mean(mean, MEAN_FRAC - WEIGHT_FRAC));
  endfunction

  // The rows are picked by lag a cycle ahead of the rounding, because the row
  // mux and the rounding adder together miss the clock. The outputs are valid
  // from the cycle after pick.
  mean_t c0_mean_q, c_one_mean_q, c_lag_mean_q, d_one_mean_q, d_lag_mean_q;
  mean_t w_one_mean_q, w_lag_mean_q;

  always_ff @(posedge clk) begin
    if (pick) begin
      c0_mean_q    <= means[0];
      c_one_mean_q <= means[row_c(1)];
      c_lag_mean_q <= means[row_c(int'(lag))];
      d_one_mean_q <= means[row_d(1)];
      d_lag_mean_q <= means[row_d(int'(lag))];
      w_one_mean_q <= means[row_w(1)];
      w_lag_mean_q <= means[row_w(int'(lag))];
    end
  end

  assign c0 = term(c0_mean_q);
  assign c_one = term(c_one_mean_q);
  assign c_lag = term(c_lag_mean_q);
  assign d_one = term(d_one_mean_q);
  assign d_lag = term(d_lag_mean_q);
  assign a_one = weight(w_one_mean_q);
  assign a_lag = weight(w_lag_mean_q);
  assign rho_zero = rho[0];
  assign rho_one = rho[1];
  assign rho_two = rho[2];
  assign rho_lag = rho[lag];
  assign rho_after = rho[lag+1];
  assign rho_before = rho[lag-1];

endmodule
