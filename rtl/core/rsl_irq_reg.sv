// Interrupt status (W1C) and enable register pair
module rsl_irq_reg #(
    parameter int unsigned WIDTH = 32,
    parameter logic [WIDTH-1:0] IMPL_MASK = '1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             status_write,
    input  logic             enable_write,
    input  logic [WIDTH-1:0] write_data,
    input  logic [WIDTH-1:0] write_mask,
    input  logic [WIDTH-1:0] events,
    output logic [WIDTH-1:0] status,
    output logic [WIDTH-1:0] enable,
    output logic             pending
);

  logic [WIDTH-1:0] status_q;
  logic [WIDTH-1:0] enable_q;
  logic [WIDTH-1:0] clear_bits;
  logic [WIDTH-1:0] enable_bits;

  assign clear_bits  = status_write ? (write_data & write_mask & IMPL_MASK) : '0;
  assign enable_bits = write_mask & IMPL_MASK;

  // Status, event wins over clear
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= (status_q & ~clear_bits) | (events & IMPL_MASK);
    end
  end

  // Enable
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      enable_q <= '0;
    end else if (enable_write) begin
      enable_q <= (enable_q & ~enable_bits) | (write_data & enable_bits);
    end
  end

  assign status  = status_q;
  assign enable  = enable_q;
  assign pending = |(status_q & enable_q);

endmodule
