// Unit wrapper of SYSREF capture and alignment FSM with flat ports for cocotb
module tb_align #(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter bit PAIR_EN = 0
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
    input  logic [                      NUM_LANES-1:0] sysref_phase,
    input  logic [                      NUM_LANES-1:0] sysref_early,
    input  logic [                      NUM_LANES-1:0] sysref_late,
    output logic                                       div_reset_req,
    input  logic                                       div_reset_ack,
    output logic [                       NUM_CH/2-1:0] afe_pair_mode,
    output logic [                       NUM_CH/2-1:0] pair_mode,
    input  logic [    $bits(rsl_pkg::align_cfg_t)-1:0] align_cfg,
    input  logic                                       cmd_align_start,
    input  logic                                       cmd_align_stop,
    input  logic                                       cmd_relock,
    input  logic                                       cmd_sysref_arm,
    output logic                                       frame_boundary,
    output logic [ $bits(rsl_pkg::align_status_t)-1:0] align_status,
    output logic [$bits(rsl_pkg::sysref_status_t)-1:0] sysref_status,
    output logic [          rsl_pkg::IRQ_GLOBAL_W-1:0] evt_global,
    output logic                                       evt_lock,
    output logic [               rsl_pkg::FRAME_W-1:0] frame_len_m1,
    output logic [              rsl_pkg::MFRAME_W-1:0] mframe_len_m1,
    output logic [                         NUM_CH-1:0] ch_enable,
    output logic                                       align_mode,
    output logic [                         NUM_CH-1:0] flush,
    output logic                                       restart_arm,
    output logic [               rsl_pkg::START_W-1:0] start_point,
    output logic                                       start_valid,
    output logic                                       release_pulse,
    output logic                                       aligned,
    output logic                                       lock_event,
    input  logic [                         NUM_CH-1:0] wr_running,
    input  logic [                         NUM_CH-1:0] wr_flushed,
    input  logic [                         NUM_CH-1:0] wr_restarted,
    input  logic [                         NUM_CH-1:0] wr_writing,
    input  logic [                         NUM_CH-1:0] wr_late,
    input  logic [                         NUM_CH-1:0] rd_released,
    input  logic [                         NUM_CH-1:0] rd_head_first,
    input  logic [          NUM_CH*rsl_pkg::OCC_W-1:0] rd_occupancy,
    input  logic [                         NUM_CH-1:0] evt_slip,
    input  logic [                         NUM_CH-1:0] evt_overflow,
    input  logic [                         NUM_CH-1:0] evt_underflow,
    input  logic [                         NUM_CH-1:0] evt_lost,
    output logic                                       edge_valid,
    output logic                                       edge_margin,
    output logic [                                1:0] edge_delta
);
  import rsl_pkg::*;

  rsl_csr_if #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_align_if #(.NUM_CH(NUM_CH)) align ();

  rsl_sysref_if #(.NUM_LANES(NUM_LANES)) sysref ();

  // Register block side
  assign csr.align_cfg = align_cfg_t'(align_cfg);
  assign csr.cmd_align_start = cmd_align_start;
  assign csr.cmd_align_stop = cmd_align_stop;
  assign csr.cmd_relock = cmd_relock;
  assign csr.cmd_sysref_arm = cmd_sysref_arm;
  assign frame_boundary = csr.frame_boundary;
  assign align_status = csr.align_status;
  assign sysref_status = csr.sysref_status;
  assign evt_global = csr.evt_global;
  assign evt_lock = csr.evt_lock;

  // Ingress side
  assign frame_len_m1 = align.frame_len_m1;
  assign mframe_len_m1 = align.mframe_len_m1;
  assign ch_enable = align.ch_enable;
  assign align_mode = align.align_mode;
  assign flush = align.flush;
  assign restart_arm = align.restart_arm;
  assign start_point = align.start_point;
  assign start_valid = align.start_valid;
  assign release_pulse = align.release_pulse;
  assign aligned = align.aligned;
  assign lock_event = align.lock_event;
  assign align.wr_running = wr_running;
  assign align.wr_flushed = wr_flushed;
  assign align.wr_restarted = wr_restarted;
  assign align.wr_writing = wr_writing;
  assign align.wr_late = wr_late;
  assign align.rd_released = rd_released;
  assign align.rd_head_first = rd_head_first;
  assign align.rd_occupancy = rd_occupancy;
  assign align.rd_mark_pop = '0;
  assign align.rd_occ_samples = '0;
  assign align.evt_slip = evt_slip;
  assign align.evt_overflow = evt_overflow;
  assign align.evt_underflow = evt_underflow;
  assign align.evt_lost = evt_lost;

  // Edge report tap
  assign edge_valid = sysref.edge_valid;
  assign edge_margin = sysref.margin;
  assign edge_delta = sysref.delta;

  rsl_sysref_capture #(
      .NUM_LANES(NUM_LANES)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .sysref_phase(sysref_phase),
      .sysref_early(sysref_early),
      .sysref_late (sysref_late),
      .sysref      (sysref)
  );

  rsl_align_fsm #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN)
  ) u_align (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr),
      .ingress      (align),
      .sysref       (sysref),
      .div_reset_req(div_reset_req),
      .div_reset_ack(div_reset_ack),
      .afe_pair_mode(afe_pair_mode),
      .pair_mode    (pair_mode)
  );

endmodule
