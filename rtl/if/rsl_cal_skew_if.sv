// Update sequence to skew estimate, inside the calibration update of one group
interface rsl_cal_skew_if #(
    parameter int unsigned NUM_LANES = 8
);
  localparam int unsigned SUBADC_W = $clog2(2 * NUM_LANES);
  localparam int unsigned QUANTITY_W = 3;
  localparam int unsigned CHUNK_W = 26;
  localparam int unsigned COUNT_W = 7;
  localparam int unsigned WIDE_W = 84;
  localparam int unsigned TOTAL_W = 55;
  localparam int unsigned MULT_A_W = 18;
  localparam int unsigned MULT_B_W = 27;
  localparam int unsigned PRODUCT_W = MULT_A_W + MULT_B_W;

  // ADJ_k and SQ_k fit 51 bits signed, so the high chunk has 25
  localparam int unsigned HIGH_W = 25;
  localparam int unsigned READ_W = CHUNK_W + HIGH_W;

  // Pass in hand, one strobe per skew phase of the update
  logic                         adj_sum;
  logic                         norm;
  logic                         spacing;
  logic                         xsum;
  logic                         position;
  logic                         esum;
  logic                         signs;
  logic                         signs_end;

  // Reference set in hand and the pass counter
  logic        [   COUNT_W-1:0] count;
  logic        [   COUNT_W-1:0] members;
  logic        [           2:0] set_bits;
  logic                         pair;
  logic                         set;
  logic                         last_gear;
  logic        [           3:0] skew_average;
  logic                         clear_average;
  logic                         rescale;

  // Power total of the adjacent window, and the shared arithmetic results
  logic        [   TOTAL_W-1:0] power_total;
  logic                         read_valid;
  logic signed [    READ_W-1:0] read_data;
  logic        [    WIDE_W-1:0] wide_result;
  logic signed [ PRODUCT_W-1:0] product;

  // Operands of the skew phases
  logic                         read_en;
  logic        [  SUBADC_W-1:0] read_subadc;
  logic        [QUANTITY_W-1:0] read_quantity;
  logic                         wide_operate;
  logic                         wide_load;
  logic        [    WIDE_W-1:0] wide_base;
  logic        [    WIDE_W-1:0] wide_x;
  logic                         wide_negate_x;
  logic        [    WIDE_W-1:0] wide_y;
  logic                         wide_negate_y;
  logic signed [  MULT_A_W-1:0] mult_a;
  logic signed [  MULT_B_W-1:0] mult_b;

  // Pass status
  logic                         spacing_done;
  logic                         averaging;
  logic                         average_final;
  logic                         cross_saturated;

  modport update(
      output adj_sum,
      output norm,
      output spacing,
      output xsum,
      output position,
      output esum,
      output signs,
      output signs_end,
      output count,
      output members,
      output set_bits,
      output pair,
      output set,
      output last_gear,
      output skew_average,
      output clear_average,
      output rescale,
      output power_total,
      output read_valid,
      output read_data,
      output wide_result,
      output product,
      input read_en,
      input read_subadc,
      input read_quantity,
      input wide_operate,
      input wide_load,
      input wide_base,
      input wide_x,
      input wide_negate_x,
      input wide_y,
      input wide_negate_y,
      input mult_a,
      input mult_b,
      input spacing_done,
      input averaging,
      input average_final,
      input cross_saturated
  );

  modport skew(
      input adj_sum,
      input norm,
      input spacing,
      input xsum,
      input position,
      input esum,
      input signs,
      input signs_end,
      input count,
      input members,
      input set_bits,
      input pair,
      input set,
      input last_gear,
      input skew_average,
      input clear_average,
      input rescale,
      input power_total,
      input read_valid,
      input read_data,
      input wide_result,
      input product,
      output read_en,
      output read_subadc,
      output read_quantity,
      output wide_operate,
      output wide_load,
      output wide_base,
      output wide_x,
      output wide_negate_x,
      output wide_y,
      output wide_negate_y,
      output mult_a,
      output mult_b,
      output spacing_done,
      output averaging,
      output average_final,
      output cross_saturated
  );
endinterface
