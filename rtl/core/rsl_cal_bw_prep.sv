// Values that the back half of the bandwidth rule loads when it starts: the
// rounded means, the rho terms of the lag terms, the gate parts of the other
// lags, and the even and odd half-sums of the three DFTs over the sub-ADCs
module rsl_cal_bw_prep
  import rsl_pkg::TAP_W;
  import rsl_bw_pkg::*;
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_ROWS      = num_rows(NUM_LANES),
    localparam int unsigned NUM_GATE_LAGS = num_gate_lags(NUM_LANES)
) (
    input logic [LAG_W-1:0] lag,

    input rho_t  [ NUM_LAGS-1:0]            rho,
    input mean_t [ NUM_ROWS-1:0]            means,
    input x_t    [NUM_LANES-1:0]            x_now,
    input x_t    [NUM_LANES-1:0]            x_one,
    input logic  [NUM_LANES-1:0][TAP_W-1:0] taps,

    input logic [NUM_GATE_LAGS-1:0][NUM_MODES-1:0][GATE_W-1:0] gate_parts,

    output held_t                      c0,
    output held_t                      c_one,
    output held_t                      c_lag,
    output held_t                      d_one,
    output held_t                      d_lag,
    output logic signed [MULT_A_W-1:0] a_one,
    output logic signed [MULT_A_W-1:0] a_lag,
    output rho_t                       rho_one,
    output rho_t                       rho_two,
    output rho_t                       rho_lag,
    output logic signed [RHO_BITS+2:0] bend_one,
    output logic signed [RHO_BITS+2:0] bend_lag,
    output logic        [    GATE_W:0] other_parts[NUM_MODES],
    output held_t                      dft_x      [NUM_MODES][2],
    output held_t                      odd_x      [NUM_MODES][2],
    output held_t                      dft_one    [NUM_MODES][2],
    output held_t                      odd_one    [NUM_MODES][2],
    output held_t                      dft_tap    [NUM_MODES][2],
    output held_t                      odd_tap    [NUM_MODES][2]
);

  localparam int unsigned TERM_FRAC = 23;
  localparam int unsigned WEIGHT_FRAC = 17;
  localparam int unsigned TAP_DFT_FRAC = 4;

  function automatic held_t term(mean_t mean);
    return hold_held(round_shift(long_t'(mean), MEAN_FRAC - TERM_FRAC));
  endfunction

  function automatic logic signed [MULT_A_W-1:0] weight(mean_t mean);
    return hold_port(round_shift(long_t'(mean), MEAN_FRAC - WEIGHT_FRAC));
  endfunction

  // 2 rho_m - rho_(m+1) - rho_(m-1)
  function automatic logic signed [RHO_BITS+2:0] bend(rho_t middle, rho_t later, rho_t earlier);
    return (RHO_BITS + 3)'(2 * long_t'(middle) - long_t'(later) - long_t'(earlier));
  endfunction

  // Means and rho
  assign c0 = term(means[0]);
  assign c_one = term(means[row_c(1)]);
  assign c_lag = term(means[row_c(int'(lag))]);
  assign d_one = term(means[row_d(1)]);
  assign d_lag = term(means[row_d(int'(lag))]);
  assign a_one = weight(means[row_w(1)]);
  assign a_lag = weight(means[row_w(int'(lag))]);
  assign rho_one = rho[1];
  assign rho_two = rho[2];
  assign rho_lag = rho[lag];
  assign bend_one = bend(rho[1], rho[2], rho[0]);
  assign bend_lag = bend(rho[lag], rho[lag+1], rho[lag-1]);

  // Gate parts of the other product lags
  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      other_parts[m] = '0;
      for (int l = 0; l < NUM_GATE_LAGS; l++) begin
        if (l + 2 != int'(lag)) begin
          other_parts[m] += (GATE_W + 1)'(gate_parts[l][m]);
        end
      end
    end
  end

  // DFT halves over even and odd k, each turned by z^-2i exactly
  always_comb begin
    for (int m = 0; m < NUM_MODES; m++) begin
      long_t half[3][2][2];
      half = '{default: 0};
      for (int k = 0; k < NUM_LANES; k++) begin
        logic [2:0] eighth;
        long_t tap;
        eighth = angle(NUM_LANES, m + 1, -2 * (k / 2));
        tap = long_t'($signed(taps[k])) <<< TAP_DFT_FRAC;
        for (int p = 0; p < 2; p++) begin
          half[0][k%2][p] += exact_turn(long_t'(x_now[k]), 0, eighth, p[0]);
          half[1][k%2][p] += exact_turn(long_t'(x_one[k]), 0, eighth, p[0]);
          half[2][k%2][p] += exact_turn(tap, 0, eighth, p[0]);
        end
      end
      for (int p = 0; p < 2; p++) begin
        dft_x[m][p]   = hold_held(half[0][0][p]);
        odd_x[m][p]   = hold_held(half[0][1][p]);
        dft_one[m][p] = hold_held(half[1][0][p]);
        odd_one[m][p] = hold_held(half[1][1][p]);
        dft_tap[m][p] = hold_held(half[2][0][p]);
        odd_tap[m][p] = hold_held(half[2][1][p]);
      end
    end
  end

endmodule
