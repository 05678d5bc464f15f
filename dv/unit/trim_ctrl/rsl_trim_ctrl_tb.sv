// Unit testbench top: one trim controller with flat ports and a local frame counter
module rsl_trim_ctrl_tb
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned STEP_W = 5
) (
    input  logic                          clk,
    input  logic                          rst_n,
    // Sequencer side
    input  logic                          update,
    input  logic [                   1:0] update_ch,
    input  logic                          pair_mode,
    input  logic [2*NUM_LANES*STEP_W-1:0] step,
    output logic                          busy,
    output logic                          applied,
    output logic                          loaded,
    // Registers
    input  logic                          cal_enable,
    input  logic [            TRIM_W-1:0] trim_center,
    input  logic [            TRIM_W-1:0] trim_min,
    input  logic [            TRIM_W-1:0] trim_max,
    input  logic [                   7:0] ack_timeout,
    input  logic [2*NUM_LANES*TRIM_W-1:0] manual_code,
    input  logic                          commit_applied,
    output logic [2*NUM_LANES*TRIM_W-1:0] trim_active,
    output logic                          evt_range,
    output logic                          evt_timeout,
    // Local frame counter
    input  logic [             FRAME_W:0] frame_len,
    input  logic                          ahead_hold,
    output logic                          frame_boundary,
    output logic                          frame_boundary_ahead,
    // Trim bus
    output logic [                   1:0] trim_load,
    output logic [2*NUM_LANES*TRIM_W-1:0] trim_code,
    input  logic [                   1:0] trim_ack
);

  rsl_csr_if #(
      .NUM_CH   (2),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_trim_if #(.NUM_LANES(NUM_LANES)) trim_bus ();

  // Local frame boundaries as the timebase makes them, phase 0 at reset
  logic [FRAME_W:0] frame_left_q;
  logic [FRAME_W:0] frame_left_next;

  assign frame_left_next = frame_boundary ? frame_left_q + frame_len - (FRAME_W + 1)'(NUM_LANES) :
      frame_left_q - (FRAME_W + 1)'(NUM_LANES);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_left_q <= '0;
    end else begin
      frame_left_q <= frame_left_next;
    end
  end

  assign frame_boundary = frame_left_q < (FRAME_W + 1)'(NUM_LANES);

  // The timebase announces the next boundary a cycle ahead unless held, as it
  // is in the cycles in which the alignment FSM may re-phase it
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_boundary_ahead <= 1'b0;
    end else begin
      frame_boundary_ahead <= !ahead_hold && frame_left_next >= (FRAME_W + 1)'(NUM_LANES) &&
          frame_left_next < (FRAME_W + 1)'(2 * NUM_LANES);
    end
  end

  // Register side
  always_comb begin
    csr.cal_cfg = '0;
    csr.cal_cfg[0].enable = cal_enable;
    csr.cal_cfg[0].trim_center = trim_center;
    csr.cal_cfg[0].trim_min = trim_min;
    csr.cal_cfg[0].trim_max = trim_max;
    csr.cal_cfg[0].trim_ack_timeout = ack_timeout;
  end

  assign csr.trim_code = manual_code;
  assign csr.commit_applied = commit_applied;
  assign csr.frame_boundary = frame_boundary;
  assign trim_active = csr.trim_active;
  assign evt_range = csr.evt_cal[0][CAL_IRQ_TRIM_RANGE];
  assign evt_timeout = csr.evt_cal[0][CAL_IRQ_TRIM_TIMEOUT];

  // Sequencer side
  assign trim_bus.update = update;
  assign trim_bus.update_ch = update_ch;
  assign trim_bus.pair_mode = pair_mode;
  assign trim_bus.step = step;
  assign busy = trim_bus.busy;
  assign applied = trim_bus.applied;
  assign loaded = trim_bus.loaded;

  rsl_trim_ctrl #(
      .NUM_LANES(NUM_LANES),
      .GROUP    (0)
  ) u_trim_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq                 (trim_bus.ctrl),
      .csr                 (csr.trim),
      .frame_boundary_ahead(frame_boundary_ahead),
      .trim_load           (trim_load),
      .trim_code           (trim_code),
      .trim_ack            (trim_ack)
  );

endmodule
