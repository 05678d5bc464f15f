// Layout wrapper: SYSREF capture, alignment FSM with its timebase, and skew monitor
module rsl_pnr_align
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter bit PAIR_EN = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // SYSREF capture words
    input logic [NUM_LANES-1:0] sysref_phase,
    input logic [NUM_LANES-1:0] sysref_early,
    input logic [NUM_LANES-1:0] sysref_late,

    // Analog block
    output logic                div_reset_req,
    input  logic                div_reset_ack,
    output logic [NUM_CH/2-1:0] afe_pair_mode,
    output logic [NUM_CH/2-1:0] pair_mode,

    // Register block
    input  align_cfg_t                        align_cfg,
    input  logic                              cmd_align_start,
    input  logic                              cmd_align_stop,
    input  logic                              cmd_relock,
    input  logic                              cmd_sysref_arm,
    input  skew_cfg_t                         skew_cfg,
    output logic                              frame_boundary,
    output logic                              frame_boundary_ahead,
    output align_status_t                     align_status,
    output sysref_status_t                    sysref_status,
    output skew_stat_t     [      NUM_CH-1:0] skew_stat,
    output logic           [IRQ_GLOBAL_W-1:0] evt_global,
    output logic                              evt_lock,
    output logic           [      NUM_CH-1:0] evt_drift,

    // Ingress control and status
    output logic [ FRAME_W-1:0]                    frame_len_m1,
    output logic [MFRAME_W-1:0]                    mframe_len_m1,
    output logic [  NUM_CH-1:0]                    ch_enable,
    output logic                                   align_mode,
    output logic [  NUM_CH-1:0]                    flush,
    output logic                                   restart_arm,
    output logic [ START_W-1:0]                    start_point,
    output logic                                   start_valid,
    output logic                                   release_pulse,
    output logic                                   aligned,
    input  logic [  NUM_CH-1:0]                    wr_running,
    input  logic [  NUM_CH-1:0]                    wr_flushed,
    input  logic [  NUM_CH-1:0]                    wr_restarted,
    input  logic [  NUM_CH-1:0]                    wr_writing,
    input  logic [  NUM_CH-1:0]                    wr_late,
    input  logic [  NUM_CH-1:0]                    rd_released,
    input  logic [  NUM_CH-1:0]                    rd_head_first,
    input  logic [  NUM_CH-1:0][        OCC_W-1:0] rd_occupancy,
    input  logic [  NUM_CH-1:0]                    rd_mark_pop,
    input  logic [  NUM_CH-1:0][OCC_SAMPLES_W-1:0] rd_occ_samples,
    input  logic [  NUM_CH-1:0]                    evt_slip,
    input  logic [  NUM_CH-1:0]                    evt_overflow,
    input  logic [  NUM_CH-1:0]                    evt_underflow,
    input  logic [  NUM_CH-1:0]                    evt_lost
);

  rsl_csr_if #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_align_if #(.NUM_CH(NUM_CH)) align_bus ();

  rsl_sysref_if #(.NUM_LANES(NUM_LANES)) sysref_bus ();

  // Register block side
  assign csr.align_cfg            = align_cfg;
  assign csr.cmd_align_start      = cmd_align_start;
  assign csr.cmd_align_stop       = cmd_align_stop;
  assign csr.cmd_relock           = cmd_relock;
  assign csr.cmd_sysref_arm       = cmd_sysref_arm;
  assign csr.skew_cfg             = skew_cfg;
  assign frame_boundary           = csr.frame_boundary;
  assign align_status             = csr.align_status;
  assign sysref_status            = csr.sysref_status;
  assign skew_stat                = csr.skew_stat;
  assign evt_global               = csr.evt_global;
  assign evt_lock                 = csr.evt_lock;
  assign evt_drift                = csr.evt_drift;

  // Ingress side
  assign frame_len_m1             = align_bus.frame_len_m1;
  assign mframe_len_m1            = align_bus.mframe_len_m1;
  assign ch_enable                = align_bus.ch_enable;
  assign align_mode               = align_bus.align_mode;
  assign flush                    = align_bus.flush;
  assign restart_arm              = align_bus.restart_arm;
  assign start_point              = align_bus.start_point;
  assign start_valid              = align_bus.start_valid;
  assign release_pulse            = align_bus.release_pulse;
  assign aligned                  = align_bus.aligned;

  assign align_bus.wr_running     = wr_running;
  assign align_bus.wr_flushed     = wr_flushed;
  assign align_bus.wr_restarted   = wr_restarted;
  assign align_bus.wr_writing     = wr_writing;
  assign align_bus.wr_late        = wr_late;
  assign align_bus.rd_released    = rd_released;
  assign align_bus.rd_head_first  = rd_head_first;
  assign align_bus.rd_occupancy   = rd_occupancy;
  assign align_bus.rd_mark_pop    = rd_mark_pop;
  assign align_bus.rd_occ_samples = rd_occ_samples;
  assign align_bus.evt_slip       = evt_slip;
  assign align_bus.evt_overflow   = evt_overflow;
  assign align_bus.evt_underflow  = evt_underflow;
  assign align_bus.evt_lost       = evt_lost;

  rsl_sysref_capture #(
      .NUM_LANES(NUM_LANES)
  ) u_sysref (
      .clk         (clk),
      .rst_n       (rst_n),
      .sysref_phase(sysref_phase),
      .sysref_early(sysref_early),
      .sysref_late (sysref_late),
      .sysref      (sysref_bus.capture)
  );

  rsl_align_fsm #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN)
  ) u_align (
      .clk                 (clk),
      .rst_n               (rst_n),
      .csr                 (csr.align),
      .ingress             (align_bus.fsm),
      .sysref              (sysref_bus.fsm),
      .div_reset_req       (div_reset_req),
      .div_reset_ack       (div_reset_ack),
      .afe_pair_mode       (afe_pair_mode),
      .pair_mode           (pair_mode),
      .frame_boundary_ahead(frame_boundary_ahead)
  );

  rsl_skew_monitor #(
      .NUM_CH(NUM_CH)
  ) u_skew (
      .clk  (clk),
      .rst_n(rst_n),
      .mon  (align_bus.monitor),
      .csr  (csr.skew)
  );

endmodule
