// Alignment control between the alignment FSM, the ingress units and the skew monitor
interface rsl_align_if #(
    parameter int unsigned NUM_CH = 4
);
  import rsl_pkg::*;

  // Configuration taken at the alignment start, quasi-static
  logic [ FRAME_W-1:0]                    frame_len_m1;
  logic [MFRAME_W-1:0]                    mframe_len_m1;
  logic [  NUM_CH-1:0]                    ch_enable;

  // FSM to ingress
  logic                                   align_mode;
  logic [  NUM_CH-1:0]                    flush;
  logic                                   restart_arm;
  logic [ START_W-1:0]                    start_point;
  logic                                   start_valid;
  logic                                   release_pulse;
  logic                                   aligned;
  logic                                   lock_event;

  // Ingress write side status, synchronized to clk
  logic [  NUM_CH-1:0]                    wr_running;
  logic [  NUM_CH-1:0]                    wr_flushed;
  logic [  NUM_CH-1:0]                    wr_restarted;
  logic [  NUM_CH-1:0]                    wr_writing;
  logic [  NUM_CH-1:0]                    wr_late;

  // Ingress read side status
  logic [  NUM_CH-1:0]                    rd_released;
  logic [  NUM_CH-1:0]                    rd_aligned;
  logic [  NUM_CH-1:0]                    rd_head_first;
  logic [  NUM_CH-1:0][        OCC_W-1:0] rd_occupancy;
  logic [  NUM_CH-1:0]                    rd_mark_pop;
  logic [  NUM_CH-1:0][OCC_SAMPLES_W-1:0] rd_occ_samples;

  // Ingress events, one-cycle pulses
  logic [  NUM_CH-1:0]                    evt_slip;
  logic [  NUM_CH-1:0]                    evt_overflow;
  logic [  NUM_CH-1:0]                    evt_underflow;
  logic [  NUM_CH-1:0]                    evt_lost;

  modport fsm(
      output frame_len_m1,
      output mframe_len_m1,
      output ch_enable,
      output align_mode,
      output flush,
      output restart_arm,
      output start_point,
      output start_valid,
      output release_pulse,
      output aligned,
      output lock_event,
      input wr_running,
      input wr_flushed,
      input wr_restarted,
      input wr_writing,
      input wr_late,
      input rd_released,
      input rd_head_first,
      input rd_occupancy,
      input evt_slip,
      input evt_overflow,
      input evt_underflow,
      input evt_lost
  );

  modport ingress(
      input frame_len_m1,
      input mframe_len_m1,
      input ch_enable,
      input align_mode,
      input flush,
      input restart_arm,
      input start_point,
      input start_valid,
      input release_pulse,
      input aligned,
      output wr_running,
      output wr_flushed,
      output wr_restarted,
      output wr_writing,
      output wr_late,
      output rd_released,
      output rd_aligned,
      output rd_head_first,
      output rd_occupancy,
      output rd_mark_pop,
      output rd_occ_samples,
      output evt_slip,
      output evt_overflow,
      output evt_underflow,
      output evt_lost
  );

  modport monitor(
      input lock_event,
      input aligned,
      input rd_released,
      input rd_aligned,
      input rd_mark_pop,
      input rd_occ_samples
  );
endinterface
