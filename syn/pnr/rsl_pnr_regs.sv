// Layout wrapper: register block with flat ports
module rsl_pnr_regs
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter bit PAIR_EN = 1'b0
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic [15:0] paddr,
    input  logic        psel,
    input  logic        penable,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,
    output logic        irq,

    // Active configuration and commands
    output align_cfg_t                                     align_cfg,
    output logic                                           cmd_align_start,
    output logic                                           cmd_align_stop,
    output logic                                           cmd_relock,
    output logic                                           cmd_sysref_arm,
    output logic       [   NUM_CH-1:0]                     ramp_en,
    output skew_cfg_t                                      skew_cfg,
    output logic       [   NUM_CH-1:0][NUM_LANES-1:0][OFFSET_W-1:0] coef_offset,
    output logic       [   NUM_CH-1:0][NUM_LANES-1:0][  GAIN_W-1:0] coef_gain,
    output logic       [   NUM_CH-1:0][NUM_LANES-1:0][   TAP_W-1:0] coef_tap,
    output logic       [   NUM_CH-1:0][NUM_LANES-1:0][  TRIM_W-1:0] trim_code,
    output cal_cfg_t   [NUM_CH/2-1:0]                  cal_cfg,
    output logic                                           commit_applied,

    // Status and events
    input logic                                                frame_boundary,
    input align_status_t                                       align_status,
    input sysref_status_t                                      sysref_status,
    input logic           [   NUM_CH-1:0]                      ch_running,
    input skew_stat_t     [   NUM_CH-1:0]                      skew_stat,
    input logic           [   NUM_CH-1:0][NUM_LANES-1:0][OFFSET_W-1:0] coef_active_offset,
    input logic           [   NUM_CH-1:0][NUM_LANES-1:0][  GAIN_W-1:0] coef_active_gain,
    input logic           [   NUM_CH-1:0][NUM_LANES-1:0][   TAP_W-1:0] coef_active_tap,
    input logic           [   NUM_CH-1:0][NUM_LANES-1:0][  TRIM_W-1:0] trim_active,
    input cal_status_t    [NUM_CH/2-1:0]                       cal_status,
    input logic           [IRQ_GLOBAL_W-1:0]                   evt_global,
    input logic                                                evt_lock,
    input logic           [   NUM_CH-1:0][3:0]                 evt_ingress,
    input logic           [   NUM_CH-1:0]                      evt_drop,
    input logic           [   NUM_CH-1:0]                      evt_drift,
    input logic           [NUM_CH/2-1:0][CAL_IRQ_W-1:0]        evt_cal,
    input logic           [NUM_CH/2-1:0]                       evt_cal_window
);

  rsl_csr_if #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  assign align_cfg       = csr.align_cfg;
  assign cmd_align_start = csr.cmd_align_start;
  assign cmd_align_stop  = csr.cmd_align_stop;
  assign cmd_relock      = csr.cmd_relock;
  assign cmd_sysref_arm  = csr.cmd_sysref_arm;
  assign ramp_en         = csr.ramp_en;
  assign skew_cfg        = csr.skew_cfg;
  assign coef_offset     = csr.coef_offset;
  assign coef_gain       = csr.coef_gain;
  assign coef_tap        = csr.coef_tap;
  assign trim_code       = csr.trim_code;
  assign cal_cfg         = csr.cal_cfg;
  assign commit_applied  = csr.commit_applied;

  assign csr.frame_boundary     = frame_boundary;
  assign csr.align_status       = align_status;
  assign csr.sysref_status      = sysref_status;
  assign csr.ch_running         = ch_running;
  assign csr.skew_stat          = skew_stat;
  assign csr.coef_active_offset = coef_active_offset;
  assign csr.coef_active_gain   = coef_active_gain;
  assign csr.coef_active_tap    = coef_active_tap;
  assign csr.trim_active        = trim_active;
  assign csr.cal_status         = cal_status;
  assign csr.evt_global         = evt_global;
  assign csr.evt_lock           = evt_lock;
  assign csr.evt_ingress        = evt_ingress;
  assign csr.evt_drop           = evt_drop;
  assign csr.evt_drift          = evt_drift;
  assign csr.evt_cal            = evt_cal;
  assign csr.evt_cal_window     = evt_cal_window;

  rsl_apb_regs #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN)
  ) u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .pready (pready),
      .prdata (prdata),
      .pslverr(pslverr),
      .irq    (irq),
      .csr    (csr.regs)
  );

endmodule
