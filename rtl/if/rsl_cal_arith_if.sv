// One user's port on the shared calibration adder and multiplier
interface rsl_cal_arith_if #(
    parameter int unsigned WIDE_W   = 84,
    parameter int unsigned MULT_A_W = 20,
    parameter int unsigned MULT_B_W = 27
);

  // Request and adder operands
  logic request;
  logic operate;
  logic load;
  logic [WIDE_W-1:0] base;
  logic [WIDE_W-1:0] x;
  logic negate_x;
  logic [WIDE_W-1:0] y;
  logic negate_y;

  // Multiplier operands
  logic signed [MULT_A_W-1:0] mult_a;
  logic signed [MULT_B_W-1:0] mult_b;

  // Results. Each user reads only the bits of its own width.
  // verilator lint_off UNUSEDSIGNAL
  logic [WIDE_W-1:0] result;
  logic signed [MULT_A_W+MULT_B_W-1:0] product;
  // verilator lint_on UNUSEDSIGNAL

  modport user(
      output request,
      output operate,
      output load,
      output base,
      output x,
      output negate_x,
      output y,
      output negate_y,
      output mult_a,
      output mult_b,
      input result,
      input product
  );

  modport owner(
      input request,
      input operate,
      input load,
      input base,
      input x,
      input negate_x,
      input y,
      input negate_y,
      input mult_a,
      input mult_b,
      output result,
      output product
  );

endinterface
