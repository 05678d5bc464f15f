// Calibration sequencer to trim controller, one per calibration group
interface rsl_trim_if #(
    parameter int unsigned NUM_LANES = 8
);
  // Signed trim move, already re-centered and limited to the skew step by the
  // sequencer. Five bits hold the largest step of 15 codes.
  localparam int unsigned STEP_W = 5;

  // Update request with a step per sub-ADC of the two channels. The request
  // and its data stay up until a cycle with busy low takes them.
  logic                                  update;
  logic [1:0]                            update_ch;
  logic                                  pair_mode;
  logic [1:0][NUM_LANES-1:0][STEP_W-1:0] step;

  // Controller status. With applied, loaded tells whether the update put codes
  // on the trim bus.
  logic                                  busy;
  logic                                  applied;
  logic                                  loaded;

  modport seq(
      output update,
      output update_ch,
      output pair_mode,
      output step,
      input busy,
      input applied,
      input loaded
  );

  modport ctrl(
      input update,
      input update_ch,
      input pair_mode,
      input step,
      output busy,
      output applied,
      output loaded
  );
endinterface
