// Statistics engine to calibration sequencer and qualifier, one per calibration group
interface rsl_stats_if #(
    parameter int unsigned NUM_LANES = 8
);
  // Sub-ADCs of the group in storage order ch*L + lane
  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned SUBADC_W = $clog2(NUM_SUBADC);

  // Every result is read sign-extended to this width, so SSQ up to 2^52 stays positive
  localparam int unsigned RESULT_W = 54;

  // Partner lag of a bandwidth window
  localparam int unsigned LAG_W = rsl_pkg::LAG_W;

  // Result quantities. SQ belongs to the last squares, adjacent or bandwidth window,
  // because every window clears its accumulators when it starts. ALT is read after a
  // squares window only, and ADJ holds R_k(m) after a bandwidth window.
  localparam int unsigned QUANTITY_W = 3;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SUM = 3'd0;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SQ = 3'd1;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ADJ = 3'd2;
  localparam logic [QUANTITY_W-1:0] QUANTITY_DSQ = 3'd3;
  localparam logic [QUANTITY_W-1:0] QUANTITY_SSQ = 3'd4;
  localparam logic [QUANTITY_W-1:0] QUANTITY_PS = 3'd5;
  localparam logic [QUANTITY_W-1:0] QUANTITY_OVR = 3'd6;
  localparam logic [QUANTITY_W-1:0] QUANTITY_ALT = 3'd7;

  // Window control. The engine takes a request while it is idle and captures kind,
  // lag, window_log2_m10 and pair_mode with it. A request seen in the cycle of started
  // or later is only taken after request has been low, so one request gives one window.
  // Enable low stops the engine at once and abandons a window without discarded.
  // Lag (2 to 12) is read in bandwidth windows only, which pair mode never requests.
  logic                              enable;
  logic                              request;
  logic        [rsl_pkg::KIND_W-1:0] kind;
  logic        [          LAG_W-1:0] lag;
  logic        [                3:0] window_log2_m10;
  logic                              pair_mode;

  // Channels that take part, index 0 is channel 2g (the pair in pair mode). The
  // engine captures take with the request. A bit that falls while the window runs
  // drops that channel from it.
  logic        [                1:0] take;

  // Window status. Started pulses at the marker that opens the window (the first of the
  // two channels without pair mode) and clears done. Done stays high with the results
  // of the whole group until the next started.
  logic                              busy;
  logic                              started;
  logic                              done;
  logic                              discarded;

  // Channels whose window finished, valid with done. A taking channel that missed
  // a beat or lost its take bit is not among them. Discarded pulses only when
  // every taking channel has dropped out.
  logic        [                1:0] finished;

  // Drift test of the last squares window, one flag per reference set. Busy rises
  // with done, and the flags are valid while it is low until the next squares
  // window's test starts. The qualifier reads them directly.
  logic                              drift_busy;
  logic        [                1:0] drift;

  // Result bank, registered read with one cycle of latency
  logic                              read_en;
  logic        [       SUBADC_W-1:0] read_subadc;
  logic        [     QUANTITY_W-1:0] read_quantity;
  logic signed [       RESULT_W-1:0] read_data;

  modport engine(
      input enable,
      input request,
      input kind,
      input lag,
      input window_log2_m10,
      input pair_mode,
      input take,
      output busy,
      output started,
      output done,
      output discarded,
      output finished,
      input read_en,
      input read_subadc,
      input read_quantity,
      output read_data,
      output drift_busy,
      output drift
  );

  modport seq(
      output enable,
      output request,
      output kind,
      output lag,
      output window_log2_m10,
      output pair_mode,
      output take,
      input busy,
      input started,
      input done,
      input discarded,
      input finished,
      output read_en,
      output read_subadc,
      output read_quantity,
      input read_data
  );
endinterface
