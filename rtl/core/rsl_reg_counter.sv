// Saturating event counter cleared by a register write
module rsl_reg_counter #(
    parameter int unsigned WIDTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             clear,
    input  logic             increment,
    output logic [WIDTH-1:0] count
);

  logic [WIDTH-1:0] count_q;

  // A clear in the cycle of an event leaves exactly that event counted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (clear) begin
      count_q <= WIDTH'(increment);
    end else if (increment && !(&count_q)) begin
      count_q <= count_q + 1'b1;
    end
  end

  assign count = count_q;

endmodule
