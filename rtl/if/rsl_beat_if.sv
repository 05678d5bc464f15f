// One beat of L samples per core cycle, with its marker and index
interface rsl_beat_if #(
  parameter int unsigned NUM_LANES = 8,
  parameter int unsigned SAMPLE_BITS = rsl_pkg::SAMPLE_W
);
  import rsl_pkg::*;

  logic                                    valid;
  logic [NUM_LANES-1:0][SAMPLE_BITS-1:0]   sample;
  logic [NUM_LANES-1:0]                    ovr;
  logic                                    mark;
  logic [2:0]                              mark_lane;
  logic                                    first;
  logic                                    ramp;
  logic [INDEX_W-1:0]                      index;
  logic                                    mframe_end;
  logic                                    aligned;
  // A raw beat carries the group's current pair mode, which the ingress
  // drives, and a corrected beat the mode its tap terms were formed in
  logic                                    pair;

  modport tx(
    output valid,
    output sample,
    output ovr,
    output mark,
    output mark_lane,
    output first,
    output ramp,
    output index,
    output mframe_end,
    output aligned,
    output pair
  );

  modport rx(
    input valid,
    input sample,
    input ovr,
    input mark,
    input mark_lane,
    input first,
    input ramp,
    input index,
    input mframe_end,
    input aligned,
    input pair
  );
endinterface
