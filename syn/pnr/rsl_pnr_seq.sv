// Layout wrapper: calibration sequencer with its update datapath and the
// shared adder and multiplier, and trim controller of one group, with flat ports
module rsl_pnr_seq
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 4,
    localparam int unsigned WIDE_W    = 84,
    localparam int unsigned MULT_A_W  = 20,
    localparam int unsigned MULT_B_W  = 27
) (
    input logic clk,
    input logic rst_n,

    // Statistics engine
    output logic                           stats_enable,
    output logic                           stats_request,
    output logic [                    1:0] stats_kind,
    output logic [                    3:0] stats_window_log2_m10,
    output logic                           stats_pair_mode,
    output logic [                    1:0] stats_take,
    input  logic                           stats_busy,
    input  logic                           stats_started,
    input  logic                           stats_done,
    input  logic                           stats_discarded,
    input  logic [                    1:0] stats_finished,
    output logic                           stats_read_en,
    output logic [$clog2(2*NUM_LANES)-1:0] stats_read_subadc,
    output logic [                    2:0] stats_read_quantity,
    input  logic [                   53:0] stats_read_data,

    // Qualifier
    output logic                                qual_start,
    output logic                                qual_full,
    output logic                                qual_band,
    output logic                                qual_pair_mode,
    output logic [                    3:0]      qual_window_log2_m10,
    output logic [                   15:0]      qual_ovr_thresh,
    output logic [                   31:0]      qual_power_thresh,
    output logic [                   15:0]      qual_tone_c,
    input  logic                                qual_read_en,
    input  logic [$clog2(2*NUM_LANES)-1:0]      qual_read_subadc,
    input  logic [                    2:0]      qual_read_quantity,
    output logic [                   53:0]      qual_read_data,
    input  logic                                qual_busy,
    input  logic                                qual_done,
    input  logic [                    1:0][2:0] qual_reasons,

    // Qualifier side of the shared adder and multiplier
    input  logic                                qual_arith_request,
    input  logic                                qual_arith_operate,
    input  logic                                qual_arith_load,
    input  logic        [           WIDE_W-1:0] qual_arith_base,
    input  logic        [           WIDE_W-1:0] qual_arith_x,
    input  logic                                qual_arith_negate_x,
    input  logic        [           WIDE_W-1:0] qual_arith_y,
    input  logic                                qual_arith_negate_y,
    input  logic signed [         MULT_A_W-1:0] qual_arith_mult_a,
    input  logic signed [         MULT_B_W-1:0] qual_arith_mult_b,
    output logic        [           WIDE_W-1:0] qual_arith_result,
    output logic signed [MULT_A_W+MULT_B_W-1:0] qual_arith_product,

    // Bandwidth rule engine
    output logic                                        rule_clear,
    output logic                                        rule_start,
    output logic                                        rule_set,
    output logic        [                    3:0]       rule_lag,
    output logic signed [          NUM_LANES-1:0][11:0] rule_taps,
    output logic        [                    7:0]       rule_spread,
    input  logic                                        rule_busy,
    input  logic                                        rule_done,
    input  logic                                        rule_step_valid,
    input  logic signed [          NUM_LANES-1:0][ 1:0] rule_step,
    input  logic                                        rule_gated,
    input  logic                                        rule_read_en,
    input  logic        [$clog2(2*NUM_LANES)-1:0]       rule_read_subadc,
    input  logic        [                    2:0]       rule_read_quantity,
    output logic signed [                   53:0]       rule_read_data,

    // Coefficient offers to the two corrections
    output logic [1:0]                              coef_update,
    output logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] coef_offset,
    output logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] coef_gain,
    output logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] coef_tap,
    input  logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] coef_active_offset,
    input  logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] coef_active_gain,
    input  logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] coef_active_tap,
    input  logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] manual_tap,
    input  logic [1:0]                              coef_pending,
    input  logic [1:0]                              coef_swapped,

    // Trim load buses
    output logic [1:0]                            trim_load,
    output logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,
    input  logic [1:0]                            trim_ack,

    // Register block
    input  logic                                                   pair_mode,
    input  logic        [          1:0]                            ch_enabled,
    input  logic        [          1:0]                            ch_running,
    input  cal_cfg_t                                               cal_cfg,
    input  logic        [          1:0][NUM_LANES-1:0][TRIM_W-1:0] manual_trim_code,
    input  logic                                                   commit_applied,
    input  logic                                                   frame_boundary,
    input  logic                                                   frame_boundary_ahead,
    output logic        [          1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_active,
    output cal_status_t                                            cal_status,
    output logic        [CAL_IRQ_W-1:0]                            evt_cal,
    output logic                                                   evt_window
);

  rsl_stats_if #(.NUM_LANES(NUM_LANES)) stats_bus ();

  rsl_trim_if #(.NUM_LANES(NUM_LANES)) trim_bus ();

  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef_bus[2] ();

  // One group on the small build's register interface
  rsl_csr_if #(
      .NUM_CH   (2),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_cal_arith_if #(
      .WIDE_W  (WIDE_W),
      .MULT_A_W(MULT_A_W),
      .MULT_B_W(MULT_B_W)
  ) qual_arith ();

  rsl_cal_tap_if #(.NUM_LANES(NUM_LANES)) rule_bus ();

  logic [CAL_IRQ_W-1:0] seq_evt_cal;

  // Statistics engine side
  assign stats_enable          = stats_bus.enable;
  assign stats_request         = stats_bus.request;
  assign stats_kind            = stats_bus.kind;
  assign stats_window_log2_m10 = stats_bus.window_log2_m10;
  assign stats_pair_mode       = stats_bus.pair_mode;
  assign stats_take            = stats_bus.take;
  assign stats_bus.busy        = stats_busy;
  assign stats_bus.started     = stats_started;
  assign stats_bus.done        = stats_done;
  assign stats_bus.discarded   = stats_discarded;
  assign stats_bus.finished    = stats_finished;
  assign stats_read_en         = stats_bus.read_en;
  assign stats_read_subadc     = stats_bus.read_subadc;
  assign stats_read_quantity   = stats_bus.read_quantity;
  assign stats_bus.read_data   = stats_read_data;

  for (genvar side = 0; side < 2; side++) begin : g_side
    assign coef_update[side]            = coef_bus[side].update;
    assign coef_offset[side]            = coef_bus[side].offset;
    assign coef_gain[side]              = coef_bus[side].gain;
    assign coef_tap[side]               = coef_bus[side].tap;
    assign coef_bus[side].active_offset = coef_active_offset[side];
    assign coef_bus[side].active_gain   = coef_active_gain[side];
    assign coef_bus[side].active_tap    = coef_active_tap[side];
    assign coef_bus[side].pending       = coef_pending[side];
    assign coef_bus[side].swapped       = coef_swapped[side];
  end

  // Qualifier side of the arithmetic
  assign qual_arith.request            = qual_arith_request;
  assign qual_arith.operate            = qual_arith_operate;
  assign qual_arith.load               = qual_arith_load;
  assign qual_arith.base               = qual_arith_base;
  assign qual_arith.x                  = qual_arith_x;
  assign qual_arith.negate_x           = qual_arith_negate_x;
  assign qual_arith.y                  = qual_arith_y;
  assign qual_arith.negate_y           = qual_arith_negate_y;
  assign qual_arith.mult_a             = qual_arith_mult_a;
  assign qual_arith.mult_b             = qual_arith_mult_b;
  assign qual_arith_result             = qual_arith.result;
  assign qual_arith_product            = qual_arith.product;

  // Rule engine side
  assign rule_clear                    = rule_bus.clear;
  assign rule_start                    = rule_bus.start;
  assign rule_set                      = rule_bus.set;
  assign rule_lag                      = rule_bus.lag;
  assign rule_taps                     = rule_bus.taps;
  assign rule_spread                   = rule_bus.spread;
  assign rule_bus.busy                 = rule_busy;
  assign rule_bus.done                 = rule_done;
  assign rule_bus.step_valid           = rule_step_valid;
  assign rule_bus.step                 = rule_step;
  assign rule_bus.gated                = rule_gated;
  assign rule_bus.read_en              = rule_read_en;
  assign rule_bus.read_subadc          = rule_read_subadc;
  assign rule_bus.read_quantity        = rule_read_quantity;
  assign rule_read_data                = rule_bus.read_data;

  // Register block side
  assign csr.cal_cfg[0]                = cal_cfg;
  assign csr.trim_code                 = manual_trim_code;
  assign csr.commit_applied            = commit_applied;
  assign csr.frame_boundary            = frame_boundary;
  assign trim_active                   = csr.trim_active;

  assign evt_cal[CAL_IRQ_CONVERGED]    = seq_evt_cal[CAL_IRQ_CONVERGED];
  assign evt_cal[CAL_IRQ_FREEZE_ON]    = seq_evt_cal[CAL_IRQ_FREEZE_ON];
  assign evt_cal[CAL_IRQ_FREEZE_OFF]   = seq_evt_cal[CAL_IRQ_FREEZE_OFF];
  assign evt_cal[CAL_IRQ_TRIM_RANGE]   = csr.evt_cal[0][CAL_IRQ_TRIM_RANGE];
  assign evt_cal[CAL_IRQ_TRIM_TIMEOUT] = csr.evt_cal[0][CAL_IRQ_TRIM_TIMEOUT];
  assign evt_cal[CAL_IRQ_TAP_RANGE]    = seq_evt_cal[CAL_IRQ_TAP_RANGE];

  rsl_cal_sequencer #(
      .NUM_LANES(NUM_LANES),
      .GROUP    (0)
  ) u_cal_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stats               (stats_bus.seq),
      .coef_a              (coef_bus[0].src),
      .coef_b              (coef_bus[1].src),
      .trim                (trim_bus.seq),
      .rule                (rule_bus.seq),
      .pair_mode           (pair_mode),
      .cal_cfg             (cal_cfg),
      .trim_code           (trim_code),
      .manual_tap          (manual_tap),
      .ch_enabled          (ch_enabled),
      .ch_running          (ch_running),
      .qual_start          (qual_start),
      .qual_full           (qual_full),
      .qual_band           (qual_band),
      .qual_pair_mode      (qual_pair_mode),
      .qual_window_log2_m10(qual_window_log2_m10),
      .qual_ovr_thresh     (qual_ovr_thresh),
      .qual_power_thresh   (qual_power_thresh),
      .qual_tone_c         (qual_tone_c),
      .qual_read_en        (qual_read_en),
      .qual_read_subadc    (qual_read_subadc),
      .qual_read_quantity  (qual_read_quantity),
      .qual_read_data      (qual_read_data),
      .qual_busy           (qual_busy),
      .qual_done           (qual_done),
      .qual_reasons        (qual_reasons),
      .qual_arith          (qual_arith.owner),
      .cal_status          (cal_status),
      .evt_cal             (seq_evt_cal),
      .evt_window          (evt_window)
  );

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
