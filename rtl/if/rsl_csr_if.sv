// Register block traffic: active configuration out, status and events in
interface rsl_csr_if #(
  parameter int unsigned NUM_CH = 4,
  parameter int unsigned NUM_LANES = 8
);
  import rsl_pkg::*;

  localparam int unsigned NUM_GROUPS = NUM_CH / 2;

  // Alignment registers and commands
  align_cfg_t                                     align_cfg;
  logic                                           cmd_align_start;
  logic                                           cmd_align_stop;
  logic                                           cmd_relock;
  logic                                           cmd_sysref_arm;

  // Shadowed data path settings, active copy
  logic [NUM_CH-1:0]                              ramp_en;
  skew_cfg_t                                      skew_cfg;
  logic [NUM_CH-1:0][NUM_LANES-1:0][OFFSET_W-1:0] coef_offset;
  logic [NUM_CH-1:0][NUM_LANES-1:0][GAIN_W-1:0]   coef_gain;
  logic [NUM_CH-1:0][NUM_LANES-1:0][TAP_W-1:0]    coef_tap;
  logic [NUM_CH-1:0][NUM_LANES-1:0][TRIM_W-1:0]   trim_code;
  cal_cfg_t [NUM_GROUPS-1:0]                      cal_cfg;

  // Pulse in the cycle a commit copies the shadows to the active set
  logic                                           commit_applied;

  // Local timebase
  logic                                           frame_boundary;

  // Status
  align_status_t                                  align_status;
  sysref_status_t                                 sysref_status;
  logic [NUM_CH-1:0]                              ch_running;
  skew_stat_t [NUM_CH-1:0]                        skew_stat;
  logic [NUM_CH-1:0][NUM_LANES-1:0][OFFSET_W-1:0] coef_active_offset;
  logic [NUM_CH-1:0][NUM_LANES-1:0][GAIN_W-1:0]   coef_active_gain;
  logic [NUM_CH-1:0][NUM_LANES-1:0][TAP_W-1:0]    coef_active_tap;
  logic [NUM_CH-1:0][NUM_LANES-1:0][TRIM_W-1:0]   trim_active;
  cal_status_t [NUM_GROUPS-1:0]                   cal_status;

  // Events, one-cycle pulses
  logic [IRQ_GLOBAL_W-1:0]                        evt_global;
  logic                                           evt_lock;
  logic [NUM_CH-1:0][3:0]                         evt_ingress;
  logic [NUM_CH-1:0]                              evt_drop;
  logic [NUM_CH-1:0]                              evt_drift;
  logic [NUM_GROUPS-1:0][CAL_IRQ_W-1:0]           evt_cal;
  logic [NUM_GROUPS-1:0]                          evt_cal_window;

  modport regs(
    output align_cfg,
    output cmd_align_start,
    output cmd_align_stop,
    output cmd_relock,
    output cmd_sysref_arm,
    output ramp_en,
    output skew_cfg,
    output coef_offset,
    output coef_gain,
    output coef_tap,
    output trim_code,
    output cal_cfg,
    output commit_applied,
    input  frame_boundary,
    input  align_status,
    input  sysref_status,
    input  ch_running,
    input  skew_stat,
    input  coef_active_offset,
    input  coef_active_gain,
    input  coef_active_tap,
    input  trim_active,
    input  cal_status,
    input  evt_global,
    input  evt_lock,
    input  evt_ingress,
    input  evt_drop,
    input  evt_drift,
    input  evt_cal,
    input  evt_cal_window
  );

  modport align(
    input  align_cfg,
    input  cmd_align_start,
    input  cmd_align_stop,
    input  cmd_relock,
    input  cmd_sysref_arm,
    output frame_boundary,
    output align_status,
    output sysref_status,
    output evt_global,
    output evt_lock
  );

  modport skew(
    input  skew_cfg,
    output skew_stat,
    output evt_drift
  );

  modport trim(
    input  cal_cfg,
    input  trim_code,
    input  commit_applied,
    input  frame_boundary,
    output trim_active,
    output evt_cal
  );

  modport cal(
    input  cal_cfg,
    input  commit_applied,
    input  coef_offset,
    input  coef_gain,
    input  coef_tap,
    output cal_status,
    output evt_cal,
    output evt_cal_window
  );
endinterface
