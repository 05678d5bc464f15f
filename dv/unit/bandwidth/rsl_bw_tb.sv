// Rule engine of one group with the result bank played by the testbench
module rsl_bw_tb #(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned SUBADC_W  = $clog2(2 * NUM_LANES)
) (
    input logic clk,
    input logic rst_n,

    // Result bank writes
    input logic                bank_write,
    input logic [SUBADC_W-1:0] bank_subadc,
    input logic [         2:0] bank_quantity,
    input logic [        53:0] bank_data,

    // Sequencer side of the rule engine
    input  logic                       clear,
    input  logic                       start,
    input  logic                       set,
    input  logic [          3:0]       lag,
    input  logic [NUM_LANES-1:0][11:0] taps,
    input  logic [          7:0]       spread,
    output logic                       busy,
    output logic                       done,
    output logic                       step_valid,
    output logic [NUM_LANES-1:0][ 1:0] step,
    output logic                       gated,
    output logic                       read_en
);

  rsl_cal_tap_if #(.NUM_LANES(NUM_LANES)) tap ();

  assign tap.clear  = clear;
  assign tap.start  = start;
  assign tap.set    = set;
  assign tap.lag    = lag;
  assign tap.taps   = taps;
  assign tap.spread = spread;
  assign busy       = tap.busy;
  assign done       = tap.done;
  assign step_valid = tap.step_valid;
  assign step       = tap.step;
  assign gated      = tap.gated;
  assign read_en    = tap.read_en;

  // Registered reads with one cycle of latency, as the statistics engine gives them
  logic [53:0] bank[2*NUM_LANES][8];

  always_ff @(posedge clk) begin
    if (bank_write) begin
      bank[bank_subadc][bank_quantity] <= bank_data;
    end
    if (tap.read_en) begin
      tap.read_data <= $signed(bank[tap.read_subadc][tap.read_quantity]);
    end
  end

  rsl_cal_bandwidth #(
      .NUM_LANES(NUM_LANES)
  ) u_rule (
      .clk  (clk),
      .rst_n(rst_n),
      .tap  (tap.rule)
  );

endmodule
