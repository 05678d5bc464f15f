// SYSREF capture: finds the rising edge of the nominal capture word, resolves
// it against the early or late copy and checks its distance to the previous
// edge. We register the words once and then look at one word with its
// neighbours, so an edge near a cycle boundary sees both sides. Each edge is
// reported EDGE_LATENCY cycles after its word was on the ports.
module rsl_sysref_capture #(
    parameter int unsigned NUM_LANES = 8
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                 [NUM_LANES-1:0] sysref_phase,
    input logic                 [NUM_LANES-1:0] sysref_early,
    input logic                 [NUM_LANES-1:0] sysref_late,
          rsl_sysref_if.capture                 sysref
);
  import rsl_pkg::*;

  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned POS_W = LANE_W + 2;
  localparam int unsigned PERIOD_W = MFRAME_W + 1;
  localparam int unsigned DIST_W = PERIOD_W + 1;
  localparam int unsigned EXT_W = NUM_LANES + 3;
  localparam logic [DIST_W-1:0] LANES = DIST_W'(NUM_LANES);

  // Input registers
  logic [NUM_LANES-1:0] nominal_in_q, early_in_q, late_in_q;
  logic [NUM_LANES-1:0] nominal_q, early_q, late_q;
  logic [1:0] nominal_prev_q, early_prev_q, late_prev_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nominal_in_q <= '0;
      early_in_q <= '0;
      late_in_q <= '0;
      nominal_q <= '0;
      early_q <= '0;
      late_q <= '0;
      nominal_prev_q <= '0;
      early_prev_q <= '0;
      late_prev_q <= '0;
    end else begin
      nominal_in_q <= sysref_phase;
      early_in_q <= sysref_early;
      late_in_q <= sysref_late;
      nominal_q <= nominal_in_q;
      early_q <= early_in_q;
      late_q <= late_in_q;
      nominal_prev_q <= nominal_q[NUM_LANES-1-:2];
      early_prev_q <= early_q[NUM_LANES-1-:2];
      late_prev_q <= late_q[NUM_LANES-1-:2];
    end
  end

  // Rising edges from sample -1 to sample L of the word in nominal_q
  logic [EXT_W-1:0] nominal_ext, early_ext, late_ext;
  logic [NUM_LANES+1:0] nominal_rise, early_rise, late_rise;

  assign nominal_ext = {nominal_in_q[0], nominal_q, nominal_prev_q};
  assign early_ext = {early_in_q[0], early_q, early_prev_q};
  assign late_ext = {late_in_q[0], late_q, late_prev_q};

  always_comb begin
    for (int i = 0; i < NUM_LANES + 2; i++) begin
      nominal_rise[i] = nominal_ext[i+1] & ~nominal_ext[i];
      early_rise[i] = early_ext[i+1] & ~early_ext[i];
      late_rise[i] = late_ext[i+1] & ~late_ext[i];
    end
  end

  // First nominal edge of the word. A legal SYSREF (P of at least 32L) never
  // puts two rising edges in one word, so a second one is not looked for.
  logic found;
  logic [LANE_W-1:0] lane;

  always_comb begin
    found = 1'b0;
    lane  = '0;
    for (int k = NUM_LANES - 1; k >= 0; k--) begin
      if (nominal_rise[k+1]) begin
        found = 1'b1;
        lane  = LANE_W'(k);
      end
    end
  end

  // Margin flag, and the resolution by either copy
  logic early_at_lane, late_at_lane, flagged;
  logic signed [1:0] early_delta, late_delta;

  logic [LANE_W:0] at_index;

  assign at_index = {1'b0, lane} + 1'b1;

  function automatic logic signed [1:0] resolve(input logic [NUM_LANES+1:0] rise,
                                                input logic [LANE_W:0] at);
    if (rise[at]) return 2'sd0;
    else if (rise[at-1'b1]) return -2'sd1;
    else if (rise[at+1'b1]) return 2'sd1;
    else return 2'sd0;
  endfunction

  always_comb begin
    early_at_lane = early_rise[at_index];
    late_at_lane = late_rise[at_index];
    flagged = !(early_at_lane && late_at_lane);
    early_delta = flagged ? resolve(early_rise, at_index) : 2'sd0;
    late_delta = flagged ? resolve(late_rise, at_index) : 2'sd0;
  end

  // One-shot arming
  logic arm_q, armed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arm_q   <= 1'b0;
      armed_q <= 1'b0;
    end else begin
      arm_q <= sysref.arm;
      if (arm_q) armed_q <= 1'b1;
      else if (found) armed_q <= 1'b0;
    end
  end

  assign sysref.armed = armed_q;

  // Stage A result. The FSM switches MARGIN_SIDE and the mode late in the
  // cycle that begins an alignment, so we only register them here and apply
  // them to the word in stage B. The mode then also stays with its word for
  // the period and gap checks.
  logic found_q, unarmed_q;
  logic signed [POS_W-1:0] early_offset_q, late_offset_q;
  logic signed [1:0] early_delta_q, late_delta_q;
  logic [LANE_W-1:0] lane_q;
  logic margin_q;
  margin_side_e side_q;
  sysref_mode_e mode_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      found_q <= 1'b0;
      unarmed_q <= 1'b0;
      early_offset_q <= '0;
      late_offset_q <= '0;
      early_delta_q <= '0;
      late_delta_q <= '0;
      lane_q <= '0;
      margin_q <= 1'b0;
      side_q <= MARGIN_LATE;
      mode_q <= SYSREF_PERIODIC;
    end else begin
      found_q <= found;
      unarmed_q <= !armed_q;
      early_offset_q <= $signed({2'b00, lane}) + POS_W'(early_delta);
      late_offset_q <= $signed({2'b00, lane}) + POS_W'(late_delta);
      early_delta_q <= early_delta;
      late_delta_q <= late_delta;
      lane_q <= lane;
      margin_q <= flagged;
      side_q <= sysref.margin_side;
      mode_q <= sysref.mode;
    end
  end

  // Accepted edge and its resolved offset
  logic accepted;
  logic signed [POS_W-1:0] offset;
  logic signed [1:0] delta;

  assign accepted = found_q && (mode_q != SYSREF_ONE_SHOT || !unarmed_q);
  assign offset = side_q == MARGIN_EARLY ? early_offset_q : late_offset_q;
  assign delta = side_q == MARGIN_EARLY ? early_delta_q : late_delta_q;

  // Period thresholds, static between alignments
  logic [DIST_W-1:0] period_q, gap_threshold_q, late_threshold_q, period_minus_lanes_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      period_q <= '0;
      gap_threshold_q <= '0;
      late_threshold_q <= '0;
      period_minus_lanes_q <= '0;
    end else begin
      period_q <= DIST_W'(sysref.period);
      gap_threshold_q <= DIST_W'(sysref.period) + DIST_W'(2) - LANES;
      late_threshold_q <= DIST_W'(sysref.period) + DIST_W'(2);
      period_minus_lanes_q <= DIST_W'(sysref.period) - LANES;
    end
  end

  // Distance from the previous edge to lane 0 of the word being checked.
  // When a cycle without an edge reaches sample prev + P + 1 we count one
  // missing edge and move the reference forward by P, so the distance never
  // grows past P + L + 1. An edge that shares its word with that sample but
  // comes after it still leaves one missing edge, which we count with the edge.
  logic have_prev_q, missed_q;
  logic [DIST_W-1:0] since_q;
  logic [DIST_W-1:0] distance;
  logic periodic, checked, period_ok, period_error, gap, late_gap;

  // The clear replaces the predecessor only at the end of its cycle, and the
  // edge or gap judged in that cycle already belongs to the new run, so the
  // clear also keeps it unchecked.
  assign periodic = mode_q == SYSREF_PERIODIC;
  assign checked = have_prev_q && !sysref.clear && mode_q != SYSREF_ONE_SHOT;
  assign distance = since_q + DIST_W'(offset);
  assign period_ok = checked && distance == period_q && (!periodic || !missed_q);
  assign period_error = accepted && checked && !period_ok;
  assign gap = !accepted && checked && since_q >= gap_threshold_q;
  assign late_gap = accepted && checked && distance >= late_threshold_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      have_prev_q <= 1'b0;
      missed_q <= 1'b0;
      since_q <= '0;
    end else begin
      if (accepted) begin
        since_q  <= LANES - DIST_W'(offset);
        missed_q <= 1'b0;
      end else if (gap) begin
        since_q  <= since_q - period_minus_lanes_q;
        missed_q <= 1'b1;
      end else if (have_prev_q) begin
        since_q <= since_q + LANES;
      end

      // An edge found with the clear is the first one of the new run
      if (sysref.clear) have_prev_q <= accepted;
      else if (accepted) have_prev_q <= 1'b1;
    end
  end

  // Edge report
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sysref.edge_valid <= 1'b0;
      sysref.edge_offset <= '0;
      sysref.nominal_lane <= '0;
      sysref.resolved_lane <= '0;
      sysref.delta <= '0;
      sysref.margin <= 1'b0;
      sysref.period_ok <= 1'b0;
      sysref.period_error <= 1'b0;
      sysref.gap <= 1'b0;
    end else begin
      sysref.edge_valid <= accepted;
      sysref.edge_offset <= offset;
      sysref.nominal_lane <= lane_q;
      sysref.resolved_lane <= LANE_W'(offset);
      sysref.delta <= delta;
      sysref.margin <= margin_q;
      sysref.period_ok <= accepted && period_ok;
      sysref.period_error <= period_error;
      sysref.gap <= (gap || late_gap) && periodic;
    end
  end

endmodule
