// Front half of the bandwidth rule of one calibration group. Each start takes one
// reference set's SQ_k and lag products from the result bank, normalises them by
// the reciprocal of the set's power, and refreshes rho_m, the spectral means and,
// on the adjacent share and the product lags, x_k(m). Every wide product goes
// through the shared multiplier and adder. We tag each operation with the place
// its result goes, so a fixed-priority pick can keep the multiplier busy.
module rsl_cal_bw_front
  import rsl_bw_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    localparam int unsigned SUBADC_W   = $clog2(2 * NUM_LANES),
    localparam int unsigned NUM_ROWS   = num_rows(NUM_LANES),
    localparam int unsigned QUANTITY_W = 3,
    localparam int unsigned RESULT_W   = 54
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // One set's share of a window per start
    input logic             start,
    input logic             set,
    input logic [LAG_W-1:0] lag,

    // Result bank
    output logic                         read_en,
    output logic        [  SUBADC_W-1:0] read_subadc,
    output logic        [QUANTITY_W-1:0] read_quantity,
    input  logic signed [  RESULT_W-1:0] read_data,

    // Shared adder and multiplier
    rsl_cal_arith_if.user arith,

    output logic busy,
    output logic done,
    output logic held,
    output logic skipped,

    // Held for the back half from done until the next start
    output rho_t  [1:0][ NUM_LAGS-1:0] rho,
    output logic  [1:0][ NUM_LAGS-1:0] rho_valid,
    output mean_t [1:0][ NUM_ROWS-1:0] means,
    output x_t    [1:0][NUM_LANES-1:0] x_now,
    output x_t    [1:0][NUM_LANES-1:0] x_one,
    output logic  [1:0]                x_one_valid,
    output logic                       product_lag
);

  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam logic [QUANTITY_W-1:0] QUANTITY_SQ = 3'd1;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ADJ = 3'd2;

  // SQ_k and R_k(m) are kept at 52 bits and go to the B port in two pieces
  localparam int unsigned STAT_W = 52;
  localparam int unsigned PIECE_W = 26;
  localparam int unsigned NUM_PIECES = 6;

  // Normalisation
  localparam int unsigned TOTAL_W = 56;
  localparam int unsigned LENGTH_W = 7;
  localparam int unsigned SHIFT_W = 6;
  localparam int unsigned POWER_BITS = 16;
  localparam int unsigned SKIP_BITS = 15;
  localparam int unsigned C_BITS = 18;
  localparam int unsigned Q_W = MULT_A_W;
  localparam int unsigned RECIP_SHIFT = 34;
  localparam int unsigned REST_W = 24;
  localparam int unsigned NEWTON_STEPS = 2;
  localparam int unsigned ROUND_W = 32;

  // X_k(m), then t_k = X >>> (sh + 4), v_k = (t q) >> 19, x_k = (v q L) >> 20
  localparam int unsigned X_SUM_W = 70;
  localparam int unsigned T_EXTRA_SHIFT = 4;
  localparam int unsigned V_SHIFT = 19;
  localparam int unsigned X_SHIFT = 20 - LANE_BITS;

  localparam int unsigned INDEX_W = 4;
  localparam logic [LANE_BITS:0] LAST_READ = '1;

  typedef logic signed [STAT_W-1:0] stat_t;
  typedef logic signed [X_BITS-1:0] word_t;
  typedef logic signed [WIDE_W-1:0] wide_t;

  typedef enum logic [1:0] {
    F_IDLE,
    F_READ,
    F_RUN
  } phase_e;

  typedef enum logic [2:0] {
    R_IDLE,
    R_POWER,
    R_ERROR,
    R_WAIT,
    R_FIX,
    R_DONE
  } recip_e;

  typedef enum logic [2:0] {
    M_POWER,
    M_ERROR,
    M_RHO,
    M_X,
    M_V,
    M_W,
    M_MEAN
  } mult_kind_e;

  typedef enum logic [1:0] {
    A_SQUARE_TOTAL,
    A_LAG_TOTAL,
    A_X,
    A_MEAN
  } wide_kind_e;

  typedef struct packed {
    logic               valid;
    mult_kind_e         kind;
    logic [INDEX_W-1:0] index;
    logic [2:0]         piece;
  } mult_tag_t;

  typedef struct packed {
    logic               valid;
    wide_kind_e         kind;
    logic [INDEX_W-1:0] index;
  } wide_tag_t;

  function automatic logic signed [ROW_BITS-1:0] row_constant(logic [INDEX_W-1:0] row_index,
                                                              logic [LAG_W-1:0] row_lag);
    return NUM_LANES == 4 ? rsl_bw_tables::row_4(row_index, row_lag) :
        rsl_bw_tables::row_8(row_index, row_lag);
  endfunction

  // Sequencing
  phase_e phase_q;
  logic begin_share;
  logic finished;
  logic set_q;
  logic [LAG_W-1:0] lag_q;
  logic x_needed_q;
  logic held_any_q;
  logic done_q, held_q, skipped_q;
  logic abandon;

  assign begin_share = start && phase_q == F_IDLE;
  assign busy = phase_q != F_IDLE;
  assign done = done_q;
  assign held = held_q;
  assign skipped = skipped_q;

  // Held state of both sets
  rho_t [1:0][NUM_LAGS-1:0] rho_q;
  logic [1:0][NUM_LAGS-1:0] rho_valid_q;
  mean_t [1:0][NUM_ROWS-1:0] means_q;
  logic [1:0] x_one_valid_q;

  // Result bank reads, SQ_k first and then R_k(m)
  logic [LANE_BITS:0] read_count_q;
  logic read_valid_q;
  logic [LANE_BITS:0] read_index_q;
  stat_t [NUM_LANES-1:0] square_q, lag_product_q;

  assign read_en = phase_q == F_READ;
  assign read_subadc = {set_q, read_count_q[LANE_BITS-1:0]};
  assign read_quantity = read_count_q[LANE_BITS] ? QUANTITY_ADJ : QUANTITY_SQ;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= read_en;
    end
  end

  always_ff @(posedge clk) begin
    read_index_q <= read_count_q;
    if (read_valid_q) begin
      if (read_index_q[LANE_BITS]) begin
        lag_product_q[read_index_q[LANE_BITS-1:0]] <= read_data[STAT_W-1:0];
      end else begin
        square_q[read_index_q[LANE_BITS-1:0]] <= read_data[STAT_W-1:0];
      end
    end
  end

  // Arithmetic pair
  logic signed [ MULT_A_W-1:0] mult_a;
  logic signed [ MULT_B_W-1:0] mult_b;
  logic signed [PRODUCT_W-1:0] product;
  logic wide_operate, wide_load, wide_negate_x;
  wide_t wide_base, wide_x;
  logic [X_SUM_W-1:0] wide_result;

  assign arith.request = busy;
  assign arith.operate = wide_operate;
  assign arith.load = wide_load;
  assign arith.base = wide_base;
  assign arith.x = wide_x;
  assign arith.negate_x = wide_negate_x;
  assign arith.y = '0;
  assign arith.negate_y = 1'b0;
  assign arith.mult_a = mult_a;
  assign arith.mult_b = mult_b;
  assign product = arith.product;
  assign wide_result = arith.result[X_SUM_W-1:0];

  // Tags travel beside the pipelines and are empty again by done
  mult_tag_t [MULT_LATENCY-1:0] mult_tag_q;
  wide_tag_t [WIDE_LATENCY-1:0] wide_tag_q;
  mult_tag_t mult_issue, mult_out;
  wide_tag_t wide_issue, wide_out;

  assign mult_out = mult_tag_q[MULT_LATENCY-1];
  assign wide_out = wide_tag_q[WIDE_LATENCY-1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      mult_tag_q <= '0;
      wide_tag_q <= '0;
    end else if (busy) begin
      mult_tag_q <= {mult_tag_q[MULT_LATENCY-2:0], mult_issue};
      wide_tag_q <= {wide_tag_q[WIDE_LATENCY-2:0], wide_issue};
    end
  end

  logic mult_done_power, mult_done_error, mult_done_rho, mult_done_x;
  logic mult_done_v, mult_done_w, mult_done_mean;

  assign mult_done_power = mult_out.valid && mult_out.kind == M_POWER;
  assign mult_done_error = mult_out.valid && mult_out.kind == M_ERROR;
  assign mult_done_rho = mult_out.valid && mult_out.kind == M_RHO;
  assign mult_done_x = mult_out.valid && mult_out.kind == M_X;
  assign mult_done_v = mult_out.valid && mult_out.kind == M_V;
  assign mult_done_w = mult_out.valid && mult_out.kind == M_W;
  assign mult_done_mean = mult_out.valid && mult_out.kind == M_MEAN;

  // Power and correlation sums
  logic square_total_valid_q, shift_valid_q, power_valid_q, lag_total_valid_q, c_valid_q;
  logic norm_valid;
  logic [TOTAL_W-1:0] square_total_q;
  logic signed [TOTAL_W-1:0] lag_total_q, lag_shifted;
  logic [LENGTH_W-1:0] square_length;
  logic [SHIFT_W-1:0] shift_q;
  logic [POWER_BITS-1:0] power_q;
  logic signed [C_BITS-1:0] c_q;
  logic c_fits;

  assign norm_valid = power_valid_q && c_valid_q;

  // A set whose power total is below 2^15 gives nothing to the rule in this window.
  // We stop as soon as the total is known, before anything of the set is refreshed.
  assign abandon = square_total_valid_q && !shift_valid_q && square_total_q[TOTAL_W-1:SKIP_BITS] == '0;

  always_comb begin
    square_length = '0;
    for (int i = 0; i < TOTAL_W; i++) begin
      if (square_total_q[i]) square_length = LENGTH_W'(i + 1);
    end
  end

  assign lag_shifted = lag_total_q >>> shift_q;
  assign c_fits = &lag_shifted[TOTAL_W-1:C_BITS-1] || ~|lag_shifted[TOTAL_W-1:C_BITS-1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      square_total_valid_q <= 1'b0;
      shift_valid_q        <= 1'b0;
      power_valid_q        <= 1'b0;
      lag_total_valid_q    <= 1'b0;
      c_valid_q            <= 1'b0;
    end else begin
      if (wide_out.valid && wide_out.kind == A_SQUARE_TOTAL) square_total_valid_q <= 1'b1;
      if (wide_out.valid && wide_out.kind == A_LAG_TOTAL) lag_total_valid_q <= 1'b1;
      if (square_total_valid_q) shift_valid_q <= 1'b1;
      if (shift_valid_q) power_valid_q <= 1'b1;
      if (lag_total_valid_q && shift_valid_q) c_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wide_out.valid && wide_out.kind == A_SQUARE_TOTAL)
      square_total_q <= wide_result[TOTAL_W-1:0];
    if (wide_out.valid && wide_out.kind == A_LAG_TOTAL) lag_total_q <= wide_result[TOTAL_W-1:0];
    if (square_total_valid_q && !shift_valid_q) begin
      shift_q <= square_length > LENGTH_W'(POWER_BITS) ? SHIFT_W'(square_length - LENGTH_W'(POWER_BITS)) : '0;
    end
    if (shift_valid_q && !power_valid_q) power_q <= POWER_BITS'(square_total_q >> shift_q);
    if (lag_total_valid_q && shift_valid_q && !c_valid_q) begin
      if (c_fits) begin
        c_q <= lag_shifted[C_BITS-1:0];
      end else begin
        c_q <= lag_shifted[TOTAL_W-1] ? {1'b1, {(C_BITS - 1) {1'b0}}} : {1'b0, {(C_BITS - 1) {1'b1}}};
      end
    end
  end

  // Reciprocal q = floor((2^34 - 1) / p): seed, two Newton steps and two corrections.
  // A power total below 2^15 leaves the top bit of p clear, and q is then not the
  // reciprocal. The model makes the same assumption.
  recip_e recip_q;
  logic [1:0] step_q;
  logic fix_q;
  logic [Q_W-1:0] q_q;
  logic signed [MULT_B_W-1:0] error_q;
  logic signed [REST_W-1:0] rest_q, power_wide;
  logic q_valid;

  assign q_valid = recip_q == R_DONE;
  assign power_wide = REST_W'(power_q);

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      recip_q <= R_IDLE;
      step_q  <= '0;
      fix_q   <= 1'b0;
    end else begin
      unique case (recip_q)
        R_IDLE: if (norm_valid) recip_q <= R_POWER;
        R_POWER, R_ERROR: recip_q <= R_WAIT;
        R_WAIT: begin
          if (mult_done_power) begin
            recip_q <= step_q == 2'(NEWTON_STEPS) ? R_FIX : R_ERROR;
          end
          if (mult_done_error) begin
            recip_q <= R_POWER;
            step_q  <= step_q + 2'd1;
          end
        end
        R_FIX: begin
          fix_q <= 1'b1;
          if (fix_q) recip_q <= R_DONE;
        end
        default: ;
      endcase
    end
  end

  // d = 2^34 - p q fits the B port, and the rest after the last step is below 2^23,
  // so both are taken from the low bits of the product
  always_ff @(posedge clk) begin
    if (recip_q == R_IDLE && norm_valid) begin
      q_q <= Q_W'(rsl_bw_tables::seed(power_q[POWER_BITS-2-:7]));
    end
    if (mult_done_power) begin
      error_q <= -product[MULT_B_W-1:0];
      rest_q  <= ~product[REST_W-1:0];
    end
    if (mult_done_error) begin
      q_q <= q_q + Q_W'(product >>> RECIP_SHIFT);
    end
    if (recip_q == R_FIX) begin
      if (rest_q < 0) begin
        q_q    <= q_q - Q_W'(1);
        rest_q <= rest_q + power_wide;
      end else if (rest_q >= power_wide) begin
        q_q    <= q_q + Q_W'(1);
        rest_q <= rest_q - power_wide;
      end
    end
  end

  // rho_m = (c q) >> 17 and its change against the stored rho_m
  logic rho_issued_q, rho_new_valid_q, change_valid_q;
  logic signed [ROUND_W-1:0] rho_round;
  logic rho_fits;
  rho_t rho_new_q;
  logic signed [RHO_BITS:0] change_q;

  assign rho_round = (ROUND_W'(product >>> (RECIP_SHIFT - RHO_FRAC - 1)) + ROUND_W'(1)) >>> 1;
  assign rho_fits  = &rho_round[ROUND_W-1:RHO_BITS-1] || ~|rho_round[ROUND_W-1:RHO_BITS-1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      rho_issued_q    <= 1'b0;
      rho_new_valid_q <= 1'b0;
      change_valid_q  <= 1'b0;
    end else begin
      if (mult_issue.valid && mult_issue.kind == M_RHO) rho_issued_q <= 1'b1;
      if (mult_done_rho) rho_new_valid_q <= 1'b1;
      if (rho_new_valid_q) change_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mult_done_rho) begin
      if (rho_fits) begin
        rho_new_q <= rho_round[RHO_BITS-1:0];
      end else begin
        rho_new_q <= rho_round[ROUND_W-1] ? {1'b1, {(RHO_BITS - 1) {1'b0}}} : {1'b0, {(RHO_BITS - 1) {1'b1}}};
      end
    end
    if (rho_new_valid_q && !change_valid_q) begin
      change_q <= (RHO_BITS + 1)'(rho_new_q) - (RHO_BITS + 1)'(rho_q[set_q][lag_q]);
    end
  end

  // X_k(m) = 2p R_k(m) - c (SQ_k + SQ_k+m) from six partial products
  logic [LANE_BITS:0] x_lane_q;
  logic [2:0] piece_q;
  logic x_issue_done;
  logic [LANE_BITS-1:0] x_lane, x_partner;
  stat_t x_operand;
  logic signed [MULT_B_W-1:0] x_piece;

  assign x_issue_done = x_lane_q[LANE_BITS];
  assign x_lane = x_lane_q[LANE_BITS-1:0];
  assign x_partner = x_lane + LANE_BITS'(lag_q);

  always_comb begin
    if (piece_q < 3'd2) begin
      x_operand = lag_product_q[x_lane];
    end else if (piece_q < 3'd4) begin
      x_operand = square_q[x_lane];
    end else begin
      x_operand = square_q[x_partner];
    end
    if (piece_q[0]) begin
      x_piece = MULT_B_W'($signed(x_operand[STAT_W-1:PIECE_W]));
    end else begin
      x_piece = {1'b0, x_operand[PIECE_W-1:0]};
    end
  end

  // t_k = X_k >>> (sh + 4), held to 27 bits
  logic x_sum_valid_q, t_shift_valid_q;
  logic [LANE_BITS-1:0] x_sum_lane_q, t_lane_q;
  logic signed [X_SUM_W-1:0] x_sum_q, t_shifted_q;
  logic t_fits;
  word_t [NUM_LANES-1:0] t_q;
  logic [NUM_LANES-1:0] t_valid_q;

  assign t_fits = &t_shifted_q[X_SUM_W-1:X_BITS-1] || ~|t_shifted_q[X_SUM_W-1:X_BITS-1];

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      x_sum_valid_q   <= 1'b0;
      t_shift_valid_q <= 1'b0;
      t_valid_q       <= '0;
    end else begin
      x_sum_valid_q   <= wide_out.valid && wide_out.kind == A_X;
      t_shift_valid_q <= x_sum_valid_q;
      if (t_shift_valid_q) t_valid_q[t_lane_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (wide_out.valid && wide_out.kind == A_X) begin
      x_sum_q      <= wide_result[X_SUM_W-1:0];
      x_sum_lane_q <= wide_out.index[LANE_BITS-1:0];
    end
    if (x_sum_valid_q) begin
      t_shifted_q <= x_sum_q >>> (shift_q + SHIFT_W'(T_EXTRA_SHIFT));
      t_lane_q    <= x_sum_lane_q;
    end
    if (t_shift_valid_q) begin
      if (t_fits) begin
        t_q[t_lane_q] <= t_shifted_q[X_BITS-1:0];
      end else begin
        t_q[t_lane_q] <= t_shifted_q[X_SUM_W-1] ? {1'b1, {(X_BITS - 1) {1'b0}}} : {1'b0, {(X_BITS - 1) {1'b1}}};
      end
    end
  end

  // v_k = (t_k q) >> 19 and x_k = (v_k q) >> (20 - log2 L), both rounded
  logic [LANE_BITS:0] v_lane_q, w_lane_q, x_done_q;
  word_t [NUM_LANES-1:0] v_q;
  logic [NUM_LANES-1:0] v_valid_q;
  word_t v_round;
  logic signed [ROUND_W-1:0] x_round, x_round_q;
  logic x_write_q;
  logic [LANE_BITS-1:0] x_write_lane_q;
  logic x_fits;
  word_t x_value;

  assign v_round = X_BITS'((ROUND_W'(product >>> (V_SHIFT - 1)) + ROUND_W'(1)) >>> 1);
  assign x_round = (ROUND_W'(product >>> (X_SHIFT - 1)) + ROUND_W'(1)) >>> 1;

  // x_k is rounded as its product returns, then held and written a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      x_write_q <= 1'b0;
    end else begin
      x_write_q <= mult_done_w;
    end
  end

  always_ff @(posedge clk) begin
    if (mult_done_w) begin
      x_round_q      <= x_round;
      x_write_lane_q <= mult_out.index[LANE_BITS-1:0];
    end
  end

  assign x_fits = &x_round_q[ROUND_W-1:X_BITS-1] || ~|x_round_q[ROUND_W-1:X_BITS-1];

  always_comb begin
    if (x_fits) begin
      x_value = x_round_q[X_BITS-1:0];
    end else begin
      x_value = x_round_q[ROUND_W-1] ? {1'b1, {(X_BITS - 1) {1'b0}}} : {1'b0, {(X_BITS - 1) {1'b1}}};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      v_valid_q <= '0;
    end else if (mult_done_v) begin
      v_valid_q[mult_out.index[LANE_BITS-1:0]] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (mult_done_v) v_q[mult_out.index[LANE_BITS-1:0]] <= v_round;
  end

  // Spectral means, moved by row times the change of rho_m
  logic [INDEX_W:0] mean_issued_q, mean_done_q;

  // Multiplier pick: the reciprocal chain first, then rho, then the later stages
  // of x_k ahead of new X_k products, and the means last. The means wait for the
  // last X_k product, because both accumulate on the one adder.
  logic want_recip, want_rho, want_w, want_v, want_x, want_mean;

  assign want_recip = recip_q == R_POWER || recip_q == R_ERROR;
  assign want_rho = q_valid && !rho_issued_q;
  assign want_w = !w_lane_q[LANE_BITS] && v_valid_q[w_lane_q[LANE_BITS-1:0]];
  assign want_v = x_needed_q && q_valid && !v_lane_q[LANE_BITS] &&
      t_valid_q[v_lane_q[LANE_BITS-1:0]];
  assign want_x = x_needed_q && norm_valid && !x_issue_done;
  assign want_mean = change_valid_q && mean_issued_q != (INDEX_W + 1)'(NUM_ROWS) &&
      (x_issue_done || !x_needed_q);

  always_comb begin
    mult_a = '0;
    mult_b = '0;
    mult_issue = '0;
    if (want_recip) begin
      mult_a = MULT_A_W'(q_q);
      mult_b = recip_q == R_POWER ? MULT_B_W'(power_q) : error_q;
      mult_issue.valid = 1'b1;
      mult_issue.kind = recip_q == R_POWER ? M_POWER : M_ERROR;
    end else if (want_rho) begin
      mult_a = MULT_A_W'(q_q);
      mult_b = MULT_B_W'(c_q);
      mult_issue.valid = 1'b1;
      mult_issue.kind = M_RHO;
    end else if (want_w) begin
      mult_a = MULT_A_W'(q_q);
      mult_b = v_q[w_lane_q[LANE_BITS-1:0]];
      mult_issue.valid = 1'b1;
      mult_issue.kind = M_W;
      mult_issue.index = INDEX_W'(w_lane_q[LANE_BITS-1:0]);
    end else if (want_v) begin
      mult_a = MULT_A_W'(q_q);
      mult_b = t_q[v_lane_q[LANE_BITS-1:0]];
      mult_issue.valid = 1'b1;
      mult_issue.kind = M_V;
      mult_issue.index = INDEX_W'(v_lane_q[LANE_BITS-1:0]);
    end else if (want_x) begin
      mult_a = piece_q < 3'd2 ? MULT_A_W'({power_q, 1'b0}) : MULT_A_W'(c_q);
      mult_b = x_piece;
      mult_issue.valid = 1'b1;
      mult_issue.kind = M_X;
      mult_issue.index = INDEX_W'(x_lane);
      mult_issue.piece = piece_q;
    end else if (want_mean) begin
      mult_a = MULT_A_W'(change_q);
      mult_b = row_constant(mean_issued_q[INDEX_W-1:0], lag_q);
      mult_issue.valid = 1'b1;
      mult_issue.kind = M_MEAN;
      mult_issue.index = mean_issued_q[INDEX_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear || begin_share || abandon) begin
      x_lane_q      <= '0;
      piece_q       <= '0;
      v_lane_q      <= '0;
      w_lane_q      <= '0;
      x_done_q      <= '0;
      mean_issued_q <= '0;
      mean_done_q   <= '0;
    end else begin
      if (mult_issue.valid && mult_issue.kind == M_X) begin
        if (piece_q == 3'(NUM_PIECES - 1)) begin
          piece_q  <= '0;
          x_lane_q <= x_lane_q + 1'b1;
        end else begin
          piece_q <= piece_q + 3'd1;
        end
      end
      if (mult_issue.valid && mult_issue.kind == M_V) v_lane_q <= v_lane_q + 1'b1;
      if (mult_issue.valid && mult_issue.kind == M_W) w_lane_q <= w_lane_q + 1'b1;
      if (mult_issue.valid && mult_issue.kind == M_MEAN) mean_issued_q <= mean_issued_q + 1'b1;
      if (x_write_q) x_done_q <= x_done_q + 1'b1;
      if (wide_out.valid && wide_out.kind == A_MEAN) mean_done_q <= mean_done_q + 1'b1;
    end
  end

  // Adder: the bank sums during the reads, then the X_k products, then the means
  logic [LANE_BITS-1:0] read_lane;
  mean_t mean_base;

  assign read_lane = read_index_q[LANE_BITS-1:0];
  assign mean_base = means_q[set_q][mult_out.index];

  always_comb begin
    wide_operate = 1'b0;
    wide_load = 1'b0;
    wide_base = '0;
    wide_x = '0;
    wide_negate_x = 1'b0;
    wide_issue = '0;
    if (read_valid_q) begin
      wide_operate = 1'b1;
      wide_load = read_lane == '0;
      wide_x = WIDE_W'(read_data);
      if (read_lane == LANE_BITS'(NUM_LANES - 1)) begin
        wide_issue.valid = 1'b1;
        wide_issue.kind  = read_index_q[LANE_BITS] ? A_LAG_TOTAL : A_SQUARE_TOTAL;
      end
    end else if (mult_done_x) begin
      wide_operate = 1'b1;
      wide_load = mult_out.piece == '0;
      wide_x = mult_out.piece[0] ? WIDE_W'(product) <<< PIECE_W : WIDE_W'(product);
      wide_negate_x = mult_out.piece >= 3'd2;
      if (mult_out.piece == 3'(NUM_PIECES - 1)) begin
        wide_issue.valid = 1'b1;
        wide_issue.kind  = A_X;
        wide_issue.index = mult_out.index;
      end
    end else if (mult_done_mean) begin
      wide_operate = 1'b1;
      wide_load = 1'b1;
      wide_base = WIDE_W'(mean_base);
      wide_x = WIDE_W'(product);
      wide_issue.valid = 1'b1;
      wide_issue.kind = A_MEAN;
      wide_issue.index = mult_out.index;
    end
  end

  // Sequencing
  assign finished = mean_done_q == (INDEX_W + 1)'(NUM_ROWS) &&
      (!x_needed_q || x_done_q == (LANE_BITS + 1)'(NUM_LANES));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      phase_q      <= F_IDLE;
      read_count_q <= '0;
      done_q       <= 1'b0;
      held_q       <= 1'b0;
      held_any_q   <= 1'b0;
      skipped_q    <= 1'b0;
    end else begin
      done_q    <= 1'b0;
      held_q    <= 1'b0;
      skipped_q <= abandon;
      unique case (phase_q)
        F_IDLE: begin
          if (start) begin
            phase_q      <= F_READ;
            read_count_q <= '0;
            held_any_q   <= 1'b0;
          end
        end
        F_READ: begin
          read_count_q <= read_count_q + 1'b1;
          if (read_count_q == LAST_READ) phase_q <= F_RUN;
        end
        default: begin
          if (finished) begin
            phase_q <= F_IDLE;
            done_q  <= 1'b1;
            held_q  <= held_any_q;
          end
        end
      endcase
      if (abandon) begin
        phase_q <= F_IDLE;
        done_q  <= 1'b1;
      end
      if ((lag_total_valid_q && shift_valid_q && !c_valid_q && !c_fits) ||
          (mult_done_rho && !rho_fits) || (t_shift_valid_q && !t_fits) ||
          (x_write_q && !x_fits)) begin
        held_any_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_q       <= 1'b0;
      lag_q       <= '0;
      x_needed_q  <= 1'b0;
      product_lag <= 1'b0;
    end else if (begin_share) begin
      set_q       <= set;
      lag_q       <= lag;
      x_needed_q  <= lag == LAG_W'(1) || is_product_lag(NUM_LANES, lag);
      product_lag <= is_product_lag(NUM_LANES, lag);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int s = 0; s < 2; s++) begin
        rho_q[s]       <= '0;
        rho_q[s][0]    <= rho_t'(1 << RHO_FRAC);
        rho_valid_q[s] <= NUM_LAGS'(1);
        for (int i = 0; i < NUM_ROWS; i++) begin
          means_q[s][i] <= MEAN_W'(row_constant(INDEX_W'(i), '0)) <<< RHO_FRAC;
        end
      end
      x_one_valid_q <= '0;
    end else begin
      if (rho_new_valid_q && !change_valid_q) begin
        rho_q[set_q][lag_q]       <= rho_new_q;
        rho_valid_q[set_q][lag_q] <= 1'b1;
      end
      if (wide_out.valid && wide_out.kind == A_MEAN) begin
        means_q[set_q][wide_out.index] <= wide_result[MEAN_W-1:0];
      end
      if (phase_q == F_RUN && finished && lag_q == LAG_W'(1)) x_one_valid_q[set_q] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (x_write_q) begin
      x_now[set_q][x_write_lane_q] <= x_value;
      if (lag_q == LAG_W'(1)) x_one[set_q][x_write_lane_q] <= x_value;
    end
  end

  assign rho = rho_q;
  assign rho_valid = rho_valid_q;
  assign means = means_q;
  assign x_one_valid = x_one_valid_q;

endmodule
