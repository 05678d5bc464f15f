// Partner lag of the next bandwidth window
module rsl_cal_lags
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,

    input logic clear,
    input logic advance,

    output logic [LAG_W-1:0] lag
);

  // Product lags run from 2 up to LAST_PRODUCT (2 to 4 on the small build, 2 and 3
  // on the large one), and the set lags from the next one up to 12
  localparam logic [LAG_W-1:0] FIRST_PRODUCT = LAG_W'(2);
  localparam logic [LAG_W-1:0] LAST_PRODUCT = NUM_LANES == 4 ? LAG_W'(4) : LAG_W'(3);
  localparam logic [LAG_W-1:0] FIRST_SET = LAST_PRODUCT + 1'b1;
  localparam logic [LAG_W-1:0] LAST_SET = LAG_W'(12);

  // The first pass fills every set lag, then each turn runs the product lags and
  // one set lag, which steps through the set lags from turn to turn
  logic filling_q;
  logic [LAG_W-1:0] lag_q, turn_q;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      filling_q <= 1'b1;
      lag_q     <= FIRST_SET;
      turn_q    <= FIRST_SET;
    end else if (advance) begin
      if (filling_q) begin
        if (lag_q == LAST_SET) begin
          filling_q <= 1'b0;
          lag_q     <= FIRST_PRODUCT;
        end else begin
          lag_q <= lag_q + 1'b1;
        end
      end else if (lag_q < LAST_PRODUCT) begin
        lag_q <= lag_q + 1'b1;
      end else if (lag_q == LAST_PRODUCT) begin
        lag_q <= turn_q;
      end else begin
        lag_q  <= FIRST_PRODUCT;
        turn_q <= turn_q == LAST_SET ? FIRST_SET : turn_q + 1'b1;
      end
    end
  end

  assign lag = lag_q;

endmodule
