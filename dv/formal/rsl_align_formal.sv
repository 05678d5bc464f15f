// Formal harness of the divider reset handshake of rsl_align_fsm
module rsl_align_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter int unsigned ACK_TIMEOUT = 2,
    parameter int unsigned ACK_TO_EDGE = 4,
    parameter int unsigned PROGRESS_SLACK = 8
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input align_cfg_t                                    align_cfg,
    input logic                                          cmd_align_start,
    input logic                                          cmd_align_stop,
    input logic                                          cmd_relock,
    input logic                                          cmd_sysref_arm,
    input logic                                          div_reset_ack,
    input logic                                          edge_valid,
    input logic       [$clog2(NUM_LANES)+1:0]            edge_offset,
    input logic       [$clog2(NUM_LANES)-1:0]            nominal_lane,
    input logic       [$clog2(NUM_LANES)-1:0]            resolved_lane,
    input logic       [                  1:0]            delta,
    input logic                                          margin,
    input logic                                          period_ok,
    input logic                                          period_error,
    input logic                                          gap,
    input logic                                          armed,
    input logic       [           NUM_CH-1:0]            wr_running,
    input logic       [           NUM_CH-1:0]            wr_flushed,
    input logic       [           NUM_CH-1:0]            wr_late,
    input logic       [           NUM_CH-1:0]            rd_head_first,
    input logic       [           NUM_CH-1:0][OCC_W-1:0] rd_occupancy,
    input logic       [           NUM_CH-1:0]            evt_slip,
    input logic       [           NUM_CH-1:0]            evt_lost
);

  localparam int unsigned EDGE_LATENCY = 4;
  localparam int unsigned PROGRESS_BOUND = ACK_TIMEOUT * 16 + PROGRESS_SLACK;

  rsl_csr_if #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_align_if #(.NUM_CH(NUM_CH)) ingress ();

  rsl_sysref_if #(.NUM_LANES(NUM_LANES)) sysref ();

  logic                div_reset_req;
  logic [NUM_CH/2-1:0] afe_pair_mode;
  logic [NUM_CH/2-1:0] pair_mode;

  assign csr.align_cfg = align_cfg;
  assign csr.cmd_align_start = cmd_align_start;
  assign csr.cmd_align_stop = cmd_align_stop;
  assign csr.cmd_relock = cmd_relock;
  assign csr.cmd_sysref_arm = cmd_sysref_arm;

  assign sysref.edge_valid = edge_valid;
  assign sysref.edge_offset = edge_offset;
  assign sysref.nominal_lane = nominal_lane;
  assign sysref.resolved_lane = resolved_lane;
  assign sysref.delta = delta;
  assign sysref.margin = margin;
  assign sysref.period_ok = period_ok;
  assign sysref.period_error = period_error;
  assign sysref.gap = gap;
  assign sysref.armed = armed;

  assign ingress.wr_running = wr_running;
  assign ingress.wr_flushed = wr_flushed;
  assign ingress.wr_restarted = '0;
  assign ingress.wr_writing = '0;
  assign ingress.wr_late = wr_late;
  assign ingress.rd_released = '0;
  assign ingress.rd_aligned = '0;
  assign ingress.rd_head_first = rd_head_first;
  assign ingress.rd_occupancy = rd_occupancy;
  assign ingress.evt_slip = evt_slip;
  assign ingress.evt_overflow = '0;
  assign ingress.evt_underflow = '0;
  assign ingress.evt_lost = evt_lost;

  rsl_align_fsm #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (1'b0)
  ) u_fsm (
      .clk          (clk),
      .rst_n        (rst_n),
      .csr          (csr),
      .ingress      (ingress),
      .sysref       (sysref),
      .div_reset_req(div_reset_req),
      .div_reset_ack(div_reset_ack),
      .afe_pair_mode(afe_pair_mode),
      .pair_mode    (pair_mode)
  );

  align_state_e state;
  logic         command;

  assign state   = csr.align_status.state;
  assign command = cmd_align_start || cmd_align_stop || cmd_relock;

  // History of the handshake. Bit 1 of ack_sync_q matches the FSM's own
  // synchronized acknowledge.
  logic       init_q = 1'b1;
  logic       req_q;
  logic       ack_q;
  logic [2:0] ack_sync_q;
  logic       command_q;
  logic       restart_arm_q;
  logic [2:0] edge_history_q;
  logic [7:0] req_age_q;
  logic [5:0] arm_history_q = '0;

  always_ff @(posedge clk) begin
    init_q         <= 1'b0;
    req_q          <= div_reset_req;
    ack_q          <= div_reset_ack;
    ack_sync_q     <= {ack_sync_q[1:0], div_reset_ack};
    command_q      <= command;
    restart_arm_q  <= ingress.restart_arm;
    arm_history_q  <= {arm_history_q[4:0], ingress.restart_arm};
    edge_history_q <= {edge_history_q[1:0], edge_valid};
    if (div_reset_req && !req_q) begin
      req_age_q <= 8'd1;
    end else if (req_age_q != '1) begin
      req_age_q <= req_age_q + 1'b1;
    end
  end

  // Analog side. The acknowledge rises only while the request is high and
  // falls only after it has fallen. It follows the restart word of the first
  // SYSREF edge after the request, so the capture unit reports that edge no
  // later than ACK_TO_EDGE cycles after the acknowledge rises.
  logic       edge_seen_q;
  logic       edge_owed_q;
  logic [3:0] owed_left_q;
  logic       qualifying_edge;

  assign qualifying_edge = edge_valid && req_age_q >= 8'(EDGE_LATENCY);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      edge_seen_q <= 1'b0;
      edge_owed_q <= 1'b0;
      owed_left_q <= '0;
    end else begin
      if (div_reset_req && !req_q) begin
        edge_seen_q <= 1'b0;
      end else if (qualifying_edge) begin
        edge_seen_q <= 1'b1;
      end
      if (qualifying_edge) begin
        edge_owed_q <= 1'b0;
      end else if (div_reset_ack && !ack_q && !edge_seen_q) begin
        edge_owed_q <= 1'b1;
        owed_left_q <= 4'(ACK_TO_EDGE);
      end else if (edge_owed_q && owed_left_q != '0) begin
        owed_left_q <= owed_left_q - 1'b1;
      end
    end
  end

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
      assume (!div_reset_ack);
    end else begin
      if (div_reset_ack && !ack_q) assume (req_q && div_reset_req);
      if (!div_reset_ack && ack_q) assume (!req_q && !div_reset_req);
      if (edge_owed_q && owed_left_q == '0) assume (qualifying_edge);
    end
    assume (align_cfg.ack_timeout == 16'(ACK_TIMEOUT));
  end

  // Four-phase order
  logic req_rose;
  logic req_fell;

  assign req_rose = div_reset_req && !req_q;
  assign req_fell = !div_reset_req && req_q;

  always_comb begin
    if (!init_q && rst_n) begin
      if (req_rose) begin
        assert (!ack_q && !div_reset_ack);
      end
      if (req_q && ack_sync_q[2]) begin
        assert (!div_reset_req);
      end
      if (req_fell && !ack_sync_q[2]) begin
        assert (command_q || state inside {ALIGN_IDLE, ALIGN_ERROR} || edge_history_q[2]);
      end
    end
  end

  // Restart arm six cycles ahead of the request
  always_comb begin
    if (!init_q && rst_n && req_rose) begin
      assert (ingress.restart_arm && &arm_history_q);
    end
  end

  // Progress: SETTLE or ERROR within the bound of the request, unless the
  // FSM drops the request for an off-grid divider edge or a command arrives
  logic        waiting_q;
  logic [15:0] waited_q;
  logic        retry;

  assign retry = restart_arm_q && !ingress.restart_arm && state == ALIGN_DIVRESET;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (command || retry || state inside {ALIGN_SETTLE, ALIGN_ERROR, ALIGN_IDLE}) begin
      waiting_q <= 1'b0;
    end else if (req_rose) begin
      waiting_q <= 1'b1;
      waited_q  <= 16'd1;
    end else if (waiting_q) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  always_comb begin
    if (!init_q && rst_n && waiting_q) begin
      assert (waited_q <= 16'(PROGRESS_BOUND));
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      cover (req_fell && ack_q);
      cover (waiting_q && state == ALIGN_SETTLE);
      cover (waiting_q && state == ALIGN_ERROR);
    end
  end

endmodule
