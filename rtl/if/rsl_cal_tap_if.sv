// Sequencer to bandwidth rule engine, one per calibration group
interface rsl_cal_tap_if #(
    parameter int unsigned NUM_LANES = 8
);
  localparam int unsigned TAP_W = 12;
  localparam int unsigned LAG_W = 4;
  localparam int unsigned SPREAD_W = 8;
  localparam int unsigned SUBADC_W = $clog2(2 * NUM_LANES);
  localparam int unsigned QUANTITY_W = 3;
  localparam int unsigned RESULT_W = 54;

  // Request. lag 1 runs the adjacent window's share, 2 to 12 a bandwidth window. set, lag,
  // taps and spread are held from start until done.
  logic                                         clear;
  logic                                         start;
  logic                                         set;
  logic        [    LAG_W-1:0]                  lag;
  logic signed [NUM_LANES-1:0][    TAP_W-1:0]   taps;
  logic        [ SPREAD_W-1:0]                  spread;

  // Completion. step holds -1, 0 or +1 per sub-ADC of the set, valid with done when
  // step_valid is set. gated is set with done when the spread gate stopped the numerators.
  logic                                         busy;
  logic                                         done;
  logic                                         step_valid;
  logic signed [NUM_LANES-1:0][            1:0] step;
  logic                                         gated;

  // Result reads, passed to the statistics engine while busy
  logic                                         read_en;
  logic        [ SUBADC_W-1:0]                  read_subadc;
  logic        [QUANTITY_W-1:0]                 read_quantity;
  logic signed [ RESULT_W-1:0]                  read_data;

  modport seq(
      output clear,
      output start,
      output set,
      output lag,
      output taps,
      output spread,
      input busy,
      input done,
      input step_valid,
      input step,
      input gated,
      input read_en,
      input read_subadc,
      input read_quantity,
      output read_data
  );

  modport rule(
      input clear,
      input start,
      input set,
      input lag,
      input taps,
      input spread,
      output busy,
      output done,
      output step_valid,
      output step,
      output gated,
      output read_en,
      output read_subadc,
      output read_quantity,
      input read_data
  );

endinterface
