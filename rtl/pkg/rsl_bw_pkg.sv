// Formats shared by the two halves of the bandwidth rule engine
package rsl_bw_pkg;

  // Lags 0 to 12, lag 1 being the adjacent window's share
  localparam int unsigned NUM_LAGS = 13;
  localparam int unsigned LAG_W = 4;

  // Shared arithmetic pair. The multiplier takes two stages more than the
  // sequencer's, which split its slice products and its last sum.
  localparam int unsigned WIDE_W = 84;
  localparam int unsigned MULT_A_W = 20;
  localparam int unsigned MULT_B_W = 27;
  localparam int unsigned PRODUCT_W = MULT_A_W + MULT_B_W;
  localparam int unsigned MULT_LATENCY = 6;
  localparam int unsigned WIDE_LATENCY = 5;

  // rho_j in Q1.17, fitted rows in Q.24
  localparam int unsigned RHO_BITS = 19;
  localparam int unsigned RHO_FRAC = 17;
  localparam int unsigned ROW_BITS = 27;
  localparam int unsigned ROW_FRAC = 24;

  // Every row's absolute sum is below 2^27 and |rho_j| is at most 2^18, so a mean
  // stays below 2^45 in magnitude
  localparam int unsigned MEAN_W = 48;
  localparam int unsigned MEAN_FRAC = ROW_FRAC + RHO_FRAC;

  // x_k(m) in Q.26
  localparam int unsigned X_BITS = 27;
  localparam int unsigned X_FRAC = 26;

  typedef logic signed [RHO_BITS-1:0] rho_t;
  typedef logic signed [MEAN_W-1:0] mean_t;
  typedef logic signed [X_BITS-1:0] x_t;

  // Rows in the order c, then c_m, d_m and w_m for every lag m from 1 up to the
  // last product lag
  function automatic int unsigned last_product_lag(int unsigned num_lanes);
    return num_lanes == 4 ? 4 : 3;
  endfunction

  function automatic int unsigned num_rows(int unsigned num_lanes);
    return 1 + 3 * last_product_lag(num_lanes);
  endfunction

  function automatic logic is_product_lag(int unsigned num_lanes, logic [LAG_W-1:0] lag);
    return lag >= LAG_W'(2) && lag <= LAG_W'(last_product_lag(num_lanes));
  endfunction

endpackage
