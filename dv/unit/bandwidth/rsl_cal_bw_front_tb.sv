// Front half of the bandwidth rule with its own arithmetic pair and a result bank that the test writes
module rsl_cal_bw_front_tb
  import rsl_bw_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned SUBADC_W  = $clog2(2 * NUM_LANES),
    localparam int unsigned NUM_ROWS  = num_rows(NUM_LANES),
    localparam int unsigned RESULT_W  = 54
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input logic             start,
    input logic             set,
    input logic [LAG_W-1:0] lag,

    // Bank writes, quantity 0 for SQ and 1 for ADJ
    input logic                       bank_write,
    input logic                       bank_quantity,
    input logic        [SUBADC_W-1:0] bank_subadc,
    input logic signed [RESULT_W-1:0] bank_data,

    output logic busy,
    output logic done,
    output logic held,
    output logic skipped,
    output logic bad_read,

    output rho_t  [1:0][ NUM_LAGS-1:0] rho,
    output logic  [1:0][ NUM_LAGS-1:0] rho_valid,
    output mean_t [1:0][ NUM_ROWS-1:0] means,
    output x_t    [1:0][NUM_LANES-1:0] x_now,
    output x_t    [1:0][NUM_LANES-1:0] x_one,
    output logic  [1:0]                x_one_valid,
    output logic                       product_lag
);

  localparam logic [2:0] QUANTITY_SQ = 3'd1;
  localparam logic [2:0] QUANTITY_ADJ = 3'd2;

  // Result bank with the engine's registered read
  logic signed [RESULT_W-1:0] bank[2][2*NUM_LANES];
  logic read_en;
  logic [SUBADC_W-1:0] read_subadc;
  logic [2:0] read_quantity;
  logic signed [RESULT_W-1:0] read_data;

  always_ff @(posedge clk) begin
    if (bank_write) bank[bank_quantity][bank_subadc] <= bank_data;
    if (read_en) read_data <= bank[read_quantity==QUANTITY_ADJ][read_subadc];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bad_read <= 1'b0;
    end else if (read_en && read_quantity != QUANTITY_SQ && read_quantity != QUANTITY_ADJ) begin
      bad_read <= 1'b1;
    end
  end

  rsl_cal_arith_if #(
      .WIDE_W  (WIDE_W),
      .MULT_A_W(MULT_A_W),
      .MULT_B_W(MULT_B_W)
  ) arith ();

  rsl_cal_wide #(
      .WIDTH(WIDE_W)
  ) u_wide (
      .clk     (clk),
      .rst_n   (rst_n),
      .enable  (arith.request),
      .operate (arith.operate),
      .load    (arith.load),
      .base    (arith.base),
      .x       (arith.x),
      .negate_x(arith.negate_x),
      .y       (arith.y),
      .negate_y(arith.negate_y),
      .result  (arith.result)
  );

  rsl_cal_bw_mult #(
      .A_W(MULT_A_W),
      .B_W(MULT_B_W)
  ) u_mult (
      .clk    (clk),
      .rst_n  (rst_n),
      .enable (arith.request),
      .a      (arith.mult_a),
      .b      (arith.mult_b),
      .product(arith.product)
  );

  rsl_cal_bw_front #(
      .NUM_LANES(NUM_LANES)
  ) u_front (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .start        (start),
      .set          (set),
      .lag          (lag),
      .read_en      (read_en),
      .read_subadc  (read_subadc),
      .read_quantity(read_quantity),
      .read_data    (read_data),
      .arith        (arith.user),
      .busy         (busy),
      .done         (done),
      .held         (held),
      .skipped      (skipped),
      .rho          (rho),
      .rho_valid    (rho_valid),
      .means        (means),
      .x_now        (x_now),
      .x_one        (x_one),
      .x_one_valid  (x_one_valid),
      .product_lag  (product_lag)
  );

endmodule
