// Coefficient set offered to one channel's correction, and its active set
interface rsl_coef_if #(
  parameter int unsigned NUM_LANES = 8
);
  import rsl_pkg::*;

  // Offered set, taken as the pending set on update
  logic                                  update;
  logic [NUM_LANES-1:0][OFFSET_W-1:0]    offset;
  logic [NUM_LANES-1:0][GAIN_W-1:0]      gain;
  logic [NUM_LANES-1:0][TAP_W-1:0]       tap;

  // Active set, and a pulse in the cycle the last pending set became active in every lane
  logic [NUM_LANES-1:0][OFFSET_W-1:0]    active_offset;
  logic [NUM_LANES-1:0][GAIN_W-1:0]      active_gain;
  logic [NUM_LANES-1:0][TAP_W-1:0]       active_tap;
  logic                                  pending;
  logic                                  swapped;

  modport src(
    output update,
    output offset,
    output gain,
    output tap,
    input  active_offset,
    input  active_gain,
    input  active_tap,
    input  pending,
    input  swapped
  );

  modport dst(
    input  update,
    input  offset,
    input  gain,
    input  tap,
    output active_offset,
    output active_gain,
    output active_tap,
    output pending,
    output swapped
  );

  modport mon(
    input pending,
    input swapped
  );
endinterface
