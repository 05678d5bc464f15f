// Local frame counter and the SYSREF grid counters of the alignment FSM.
// The frame counter free-runs and only changes at a restart (ALIGN_STOP) or a
// re-phase (START). The grid counters follow the last anchored edge with the
// taken F and P, and the re-phase copies the frame grid into the frame counter.
module rsl_timebase #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned ANCHOR_DELAY = 7
) (
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic        [   rsl_pkg::FRAME_W:0] frame_len,
    input  logic        [  rsl_pkg::MFRAME_W:0] period,
    input  logic                                anchor,
    input  logic signed [$clog2(NUM_LANES)+1:0] offset_ahead,
    input  logic                                restart,
    input  logic        [   rsl_pkg::FRAME_W:0] restart_frame_len,
    input  logic                                rephase,
    input  logic                                ahead_hold,
    output logic                                frame_boundary,
    output logic                                boundary_ahead,
    output logic        [  rsl_pkg::MFRAME_W:0] grid_phase
);
  import rsl_pkg::*;

  localparam int unsigned FRAME_LEN_W = FRAME_W + 1;
  localparam int unsigned GRID_FRAME_W = FRAME_W + 3;
  localparam int unsigned PERIOD_W = MFRAME_W + 1;
  localparam int unsigned ANCHOR_SPAN = ANCHOR_DELAY * NUM_LANES;
  localparam logic [FRAME_LEN_W-1:0] FRAME_LEN_RESET = FRAME_LEN_W'(1024);
  localparam int unsigned WRAPS = (ANCHOR_DELAY + 1) / 2;
  localparam int unsigned SHORT_FRAME = ANCHOR_SPAN + 2 * NUM_LANES;
  localparam int unsigned SHORT_W = $clog2((WRAPS + 1) * SHORT_FRAME) + 1;

  // Derived lengths
  logic [FRAME_LEN_W-1:0] grid_frame_step_q;
  logic [PERIOD_W-1:0] period_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grid_frame_step_q <= FRAME_LEN_RESET - FRAME_LEN_W'(NUM_LANES);
      period_step_q <= '0;
    end else begin
      grid_frame_step_q <= frame_len - FRAME_LEN_W'(NUM_LANES);
      period_step_q <= period - PERIOD_W'(NUM_LANES);
    end
  end

  // Anchor load, F - ANCHOR_SPAN + offset brought into 0 to F - 1. A short
  // frame needs up to WRAPS frames added, so we form every candidate in
  // parallel from the offset a cycle ahead of the anchor and register the
  // smallest one that is not negative. Only frames below SHORT_FRAME need
  // more than the first candidate, so the others use the low bits of F.
  logic signed [GRID_FRAME_W-1:0] long_base_q, long_candidate;
  logic [WRAPS:1][SHORT_W-1:0] short_base_q, short_candidate;
  logic [FRAME_LEN_W-1:0] anchor_load, anchor_load_q;
  logic [PERIOD_W-1:0] phase_load_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      long_base_q  <= '0;
      short_base_q <= '0;
    end else begin
      long_base_q <= GRID_FRAME_W'(frame_len) - GRID_FRAME_W'(ANCHOR_SPAN);
      for (int k = 1; k <= WRAPS; k++) begin
        short_base_q[k] <= SHORT_W'(frame_len) * SHORT_W'(k + 1) - SHORT_W'(ANCHOR_SPAN);
      end
    end
  end

  always_comb begin
    long_candidate = long_base_q + GRID_FRAME_W'(offset_ahead);
    for (int k = 1; k <= WRAPS; k++) begin
      short_candidate[k] = $signed(short_base_q[k]) + SHORT_W'(offset_ahead);
    end

    anchor_load = FRAME_LEN_W'(short_candidate[WRAPS]);
    for (int k = WRAPS - 1; k >= 1; k--) begin
      if (!short_candidate[k][SHORT_W-1]) anchor_load = FRAME_LEN_W'(short_candidate[k]);
    end
    if (!long_candidate[GRID_FRAME_W-1]) anchor_load = FRAME_LEN_W'(long_candidate);
  end

  // A legal P (32L or more) always exceeds the phase load
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      anchor_load_q <= '0;
      phase_load_q  <= '0;
    end else begin
      anchor_load_q <= anchor_load;
      phase_load_q  <= PERIOD_W'(ANCHOR_SPAN) - PERIOD_W'(offset_ahead);
    end
  end

  // Grid frame counter, samples from lane 0 to the next frame start of the grid
  logic [FRAME_LEN_W-1:0] grid_frame_left_q, grid_frame_next;

  always_comb begin
    if (anchor) begin
      grid_frame_next = anchor_load_q;
    end else if (grid_frame_left_q < FRAME_LEN_W'(NUM_LANES)) begin
      grid_frame_next = grid_frame_left_q + grid_frame_step_q;
    end else begin
      grid_frame_next = grid_frame_left_q - FRAME_LEN_W'(NUM_LANES);
    end
  end

  // Local frame counter, samples from lane 0 to the next frame start
  logic [FRAME_LEN_W-1:0] frame_left_q, frame_step_q;

  // The boundary flag is computed a cycle ahead, because it gates the commit
  // of every active register and must leave a flop.
  logic boundary_q;
  logic boundary_next;
  logic grid_boundary_next;
  logic [FRAME_LEN_W-1:0] frame_wrap_next;

  assign frame_wrap_next = frame_left_q + frame_step_q;
  assign grid_boundary_next = grid_frame_next < FRAME_LEN_W'(NUM_LANES);

  always_comb begin
    if (restart) begin
      boundary_next = 1'b1;
    end else if (rephase) begin
      boundary_next = grid_boundary_next;
    end else if (boundary_q) begin
      boundary_next = frame_wrap_next < FRAME_LEN_W'(NUM_LANES);
    end else begin
      boundary_next = frame_left_q < FRAME_LEN_W'(2 * NUM_LANES);
    end
  end

  // Frame counter of the next cycle
  logic [FRAME_LEN_W-1:0] frame_left_next;

  always_comb begin
    if (restart) begin
      frame_left_next = '0;
    end else if (rephase) begin
      frame_left_next = grid_frame_next;
    end else if (boundary_q) begin
      frame_left_next = frame_wrap_next;
    end else begin
      frame_left_next = frame_left_q - FRAME_LEN_W'(NUM_LANES);
    end
  end

  // Boundary ahead, high in the cycle before a boundary that the count
  // reaches. F is at least 2L, so no boundary follows a boundary, and a
  // counter of L to 2L - 1 is the only one that reaches 0 to L - 1 next.
  // A re-phase could take an announced boundary away, so nothing is announced
  // for a cycle in which the FSM may re-phase (ahead_hold the cycle before).
  // A restart always makes the next cycle a boundary.
  logic ahead_q;
  logic ahead_next;

  assign ahead_next = !ahead_hold && frame_left_next >= FRAME_LEN_W'(NUM_LANES) &&
      frame_left_next < FRAME_LEN_W'(2 * NUM_LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_left_q <= '0;
      frame_step_q <= FRAME_LEN_RESET - FRAME_LEN_W'(NUM_LANES);
      grid_frame_left_q <= '0;
      boundary_q <= 1'b1;
      ahead_q <= 1'b0;
    end else begin
      grid_frame_left_q <= grid_frame_next;
      boundary_q <= boundary_next;
      ahead_q <= ahead_next;
      frame_left_q <= frame_left_next;
      if (restart) begin
        frame_step_q <= restart_frame_len - FRAME_LEN_W'(NUM_LANES);
      end else if (rephase) begin
        frame_step_q <= grid_frame_step_q;
      end
    end
  end

  assign frame_boundary = boundary_q;
  assign boundary_ahead = ahead_q;

  // Multiframe grid phase of lane 0
  logic [PERIOD_W-1:0] grid_phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      grid_phase_q <= '0;
    end else if (anchor) begin
      grid_phase_q <= phase_load_q;
    end else if (grid_phase_q >= period_step_q) begin
      grid_phase_q <= grid_phase_q - period_step_q;
    end else begin
      grid_phase_q <= grid_phase_q + PERIOD_W'(NUM_LANES);
    end
  end

  assign grid_phase = grid_phase_q;

endmodule
