// SYSREF edge reports from the capture unit and its settings from the alignment FSM
interface rsl_sysref_if #(
    parameter int unsigned NUM_LANES = 8
);
  import rsl_pkg::*;

  // Cycles from a capture word on the ports to its edge report
  localparam int unsigned EDGE_LATENCY = 4;
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned POS_W = LANE_W + 2;
  localparam int unsigned PERIOD_W = MFRAME_W + 1;

  // Settings from the FSM
  sysref_mode_e                mode;
  margin_side_e                margin_side;
  logic         [PERIOD_W-1:0] period;
  logic                        arm;
  logic                        clear;

  // Edge report, one cycle per edge
  logic                        edge_valid;
  logic signed  [   POS_W-1:0] edge_offset;
  logic         [  LANE_W-1:0] nominal_lane;
  logic         [  LANE_W-1:0] resolved_lane;
  logic signed  [         1:0] delta;
  logic                        margin;
  logic                        period_ok;

  // Events, one-cycle pulses
  logic                        period_error;
  logic                        gap;

  logic                        armed;

  modport capture(
      input mode,
      input margin_side,
      input period,
      input arm,
      input clear,
      output edge_valid,
      output edge_offset,
      output nominal_lane,
      output resolved_lane,
      output delta,
      output margin,
      output period_ok,
      output period_error,
      output gap,
      output armed
  );

  modport fsm(
      output mode,
      output margin_side,
      output period,
      output arm,
      output clear,
      input edge_valid,
      input edge_offset,
      input nominal_lane,
      input resolved_lane,
      input delta,
      input margin,
      input period_ok,
      input period_error,
      input gap,
      input armed
  );

  modport monitor(
      input mode,
      input margin_side,
      input period,
      input arm,
      input clear,
      input edge_valid,
      input edge_offset,
      input nominal_lane,
      input resolved_lane,
      input delta,
      input margin,
      input period_ok,
      input period_error,
      input gap,
      input armed
  );
endinterface
