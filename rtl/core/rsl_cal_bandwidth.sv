// Bandwidth rule engine of one calibration group. Each start runs the front
// half for one set, which reads the window's statistics and refreshes rho, the
// means and x_k(m). For a product lag with every rho_j and x_k(1) of the set
// valid, the back half then forms the numerators and the step. The halves take
// turns on one multiplier and adder, and the set's gate parts and summed sums
// are kept here between windows.
module rsl_cal_bandwidth
  import rsl_bw_pkg::*;
#(
    parameter  int unsigned NUM_LANES     = 8,
    localparam int unsigned NUM_MODES     = NUM_LANES / 2,
    localparam int unsigned NUM_GATE_LAGS = NUM_LANES == 4 ? 3 : 2,
    localparam int unsigned GATE_W        = 41,
    localparam int unsigned GAIN_W        = 42,
    localparam int unsigned SUM_W         = 64
) (
    input logic clk,
    input logic rst_n,

    rsl_cal_tap_if.rule tap
);

  localparam int unsigned NUM_ROWS = num_rows(NUM_LANES);

  typedef enum logic [1:0] {
    E_IDLE,
    E_FRONT,
    E_BACK
  } engine_e;

  engine_e engine_q;
  logic set_q;
  logic [LAG_W-1:0] lag_q;

  // Arithmetic pair, the front half's while it is busy
  rsl_cal_arith_if #(
      .WIDE_W  (WIDE_W),
      .MULT_A_W(MULT_A_W),
      .MULT_B_W(MULT_B_W)
  ) front_arith ();

  rsl_cal_arith_if #(
      .WIDE_W  (WIDE_W),
      .MULT_A_W(MULT_A_W),
      .MULT_B_W(MULT_B_W)
  ) back_arith ();

  // The front half owns the pair while it asks for it
  rsl_cal_share #(
      .WIDE_W      (WIDE_W),
      .MULT_A_W    (MULT_A_W),
      .MULT_B_W    (MULT_B_W),
      .MULT_LATENCY(MULT_LATENCY)
  ) u_share (
      .clk       (clk),
      .rst_n     (rst_n),
      .first_owns(front_arith.request),
      .first     (front_arith.owner),
      .second    (back_arith.owner)
  );

  // Front half
  logic front_done;
  rho_t [1:0][NUM_LAGS-1:0] rho;
  logic [1:0][NUM_LAGS-1:0] rho_valid;
  mean_t [1:0][NUM_ROWS-1:0] means;
  x_t [1:0][NUM_LANES-1:0] x_now;
  x_t [1:0][NUM_LANES-1:0] x_one;
  logic [1:0] x_one_valid;
  logic product_lag;

  logic front_busy, front_held, front_skipped;

  rsl_cal_bw_front #(
      .NUM_LANES(NUM_LANES)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (tap.clear),
      .start        (tap.start),
      .set          (tap.set),
      .lag          (tap.lag),
      .read_en      (tap.read_en),
      .read_subadc  (tap.read_subadc),
      .read_quantity(tap.read_quantity),
      .read_data    (tap.read_data),
      .arith        (front_arith.user),
      .busy         (front_busy),
      .done         (front_done),
      .held         (front_held),
      .skipped      (front_skipped),
      .rho          (rho),
      .rho_valid    (rho_valid),
      .means        (means),
      .x_now        (x_now),
      .x_one        (x_one),
      .x_one_valid  (x_one_valid),
      .product_lag  (product_lag)
  );

  // Stored sums of both sets
  logic [1:0][NUM_GATE_LAGS-1:0][NUM_MODES-1:0][GATE_W-1:0] gate_parts_q;
  logic [1:0][NUM_MODES-1:0][GAIN_W-1:0] summed_gain_q;
  logic [1:0][NUM_MODES-1:0][1:0][SUM_W-1:0] summed_numerator_q;

  // Back half
  logic back_start, back_busy, back_done, back_gated, back_step_valid, state_write;
  logic [NUM_LANES-1:0][1:0] back_step;
  logic [NUM_MODES-1:0][GATE_W-1:0] gate_part_next;
  logic [NUM_MODES-1:0][GAIN_W-1:0] summed_gain_next;
  logic [NUM_MODES-1:0][1:0][SUM_W-1:0] summed_numerator_next;
  logic [NUM_MODES-1:0] gate_open, mode_step;
  logic ready;

  assign ready = product_lag && (&rho_valid[set_q]) && x_one_valid[set_q];
  assign back_start = engine_q == E_FRONT && front_done && ready && !front_skipped && !tap.clear;

  rsl_cal_bw_back #(
      .NUM_LANES(NUM_LANES)
  ) u_back (
      .clk                  (clk),
      .rst_n                (rst_n),
      .clear                (tap.clear),
      .start                (back_start),
      .lag                  (lag_q),
      .spread_threshold     (tap.spread),
      .rho                  (rho[set_q]),
      .means                (means[set_q]),
      .x_now                (x_now[set_q]),
      .x_one                (x_one[set_q]),
      .taps                 (tap.taps),
      .gate_parts           (gate_parts_q[set_q]),
      .summed_gain          (summed_gain_q[set_q]),
      .summed_numerator     (summed_numerator_q[set_q]),
      .state_write          (state_write),
      .gate_part_next       (gate_part_next),
      .summed_gain_next     (summed_gain_next),
      .summed_numerator_next(summed_numerator_next),
      .arith                (back_arith.user),
      .busy                 (back_busy),
      .done                 (back_done),
      .gated                (back_gated),
      .step_valid           (back_step_valid),
      .step                 (back_step),
      .gate_open            (gate_open),
      .mode_step            (mode_step)
  );

  // Sequencing. A clear aborts both halves at any point and offers nothing.
  always_ff @(posedge clk) begin
    if (!rst_n || tap.clear) begin
      engine_q       <= E_IDLE;
      set_q          <= 1'b0;
      lag_q          <= '0;
      tap.done       <= 1'b0;
      tap.step_valid <= 1'b0;
      tap.step       <= '0;
      tap.gated      <= 1'b0;
    end else begin
      tap.done <= 1'b0;
      case (engine_q)
        E_IDLE: begin
          if (tap.start) begin
            engine_q       <= E_FRONT;
            set_q          <= tap.set;
            lag_q          <= tap.lag;
            tap.step_valid <= 1'b0;
            tap.step       <= '0;
            tap.gated      <= 1'b0;
          end
        end
        E_FRONT: begin
          if (front_done) begin
            if (ready && !front_skipped) begin
              engine_q <= E_BACK;
            end else begin
              engine_q <= E_IDLE;
              tap.done <= 1'b1;
            end
          end
        end
        default: begin
          if (back_done) begin
            engine_q       <= E_IDLE;
            tap.done       <= 1'b1;
            tap.step_valid <= back_step_valid;
            tap.step       <= $signed(back_step);
            tap.gated      <= back_gated;
          end
        end
      endcase
    end
  end

  assign tap.busy = engine_q != E_IDLE;

  // A restart clears the sums with the front half's rho and means
  always_ff @(posedge clk) begin
    if (!rst_n || tap.clear) begin
      gate_parts_q       <= '0;
      summed_gain_q      <= '0;
      summed_numerator_q <= '0;
    end else if (state_write) begin
      gate_parts_q[set_q][lag_q-LAG_W'(2)] <= gate_part_next;
      summed_gain_q[set_q]                 <= summed_gain_next;
      summed_numerator_q[set_q]            <= summed_numerator_next;
    end
  end

endmodule
