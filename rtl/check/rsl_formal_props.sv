// Formal properties of the elastic buffer, the framer, the pair-mode merge and
// the divider reset handshake, written as concurrent SVA for simulation

// The checkers share this one file, so its name matches none of them
/* verilator lint_off DECLFILENAME */

// Elastic buffer scoreboard, bound into rsl_ingress
module rsl_formal_ingress_props
  import rsl_pkg::*;
#(
    parameter int unsigned SEQ_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_clk,
    input logic                adc_rst_n,
    input logic                ram_we,
    input logic [EB_PTR_W-2:0] ram_waddr,
    input logic [EB_PTR_W-2:0] ram_raddr,
    input logic                rd_pop,
    input logic                rd_equalize,
    input logic [EB_PTR_W-1:0] wr_gray,
    input logic [EB_PTR_W-1:0] rd_gray
);

  // Every stored word gets a number, and the read side must pop them in
  // order. A flush moves the expected number to the next word to be written.
  // The checker is never synthesized, so it may start from declared values.
  /* verilator lint_off PROCASSINIT */
  logic [SEQ_W-1:0] write_seq_q = '0;
  logic [SEQ_W-1:0] expect_seq_q = '0;
  logic             tracking_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic [SEQ_W-1:0] stored_seq_q      [EB_DEPTH];
  logic [SEQ_W-1:0] unread;
  logic             adc_reset_seen_q;
  logic             core_reset_seen_q;

  // Start-up gates, time zero included
  rsl_chk_start #(
      .DELAY          (0),
      .COUNT_TIME_ZERO(1'b1)
  ) u_adc_start (
      .clk   (adc_clk),
      .rst_n (adc_rst_n),
      .active(adc_reset_seen_q)
  );

  rsl_chk_start #(
      .DELAY          (0),
      .COUNT_TIME_ZERO(1'b1)
  ) u_core_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(core_reset_seen_q)
  );

  assign unread = write_seq_q - expect_seq_q;

  always_ff @(posedge adc_clk) begin
    if (ram_we) begin
      stored_seq_q[ram_waddr] <= write_seq_q;
      write_seq_q <= write_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (rd_equalize) begin
      tracking_q   <= 1'b1;
      expect_seq_q <= write_seq_q;
    end else if (rd_pop) begin
      expect_seq_q <= expect_seq_q + 1'b1;
    end
  end

  // Order, loss and duplication
  a_pop_after_flush :
  assert property (@(posedge clk) disable iff (!rst_n) core_reset_seen_q && rd_pop |-> tracking_q)
  else $error("pop before the first flush after reset");

  a_pop_not_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_pop && tracking_q |-> unread != '0 && unread <= SEQ_W'(EB_DEPTH))
  else $error("pop with no unread word");

  a_pop_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_pop && tracking_q |-> stored_seq_q[ram_raddr] == expect_seq_q)
  else $error("popped word %0d, expected word %0d", stored_seq_q[ram_raddr], expect_seq_q);

  a_write_has_room :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n)
      ram_we && tracking_q |-> unread < SEQ_W'(EB_DEPTH))
  else $error("write over an unread word");

  // Gray pointers, apart from resets and the flush jump
  a_wr_gray_one_bit :
  assert property (@(posedge adc_clk) disable iff (!adc_rst_n) adc_reset_seen_q && $past(
      adc_rst_n
  ) |-> $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else $error("write pointer moved more than one Gray bit");

  a_rd_gray_one_bit :
  assert property (@(posedge clk) disable iff (!rst_n) core_reset_seen_q && $past(
      rst_n
  ) && !$past(
      rd_equalize
  ) |-> $countones(
      rd_gray ^ $past(rd_gray)
  ) <= 1)
  else $error("read pointer moved more than one Gray bit");

endmodule

// Hold-and-drop accounting, bound into rsl_framer
module rsl_formal_framer_props
  import rsl_pkg::*;
#(
    parameter int unsigned DATA_W = 128
) (
    input logic               clk,
    input logic               rst_n,
    input logic               beat_valid,
    input logic [ DATA_W-1:0] m_axis_tdata,
    input logic [TUSER_W-1:0] m_axis_tuser,
    input logic               m_axis_tvalid,
    input logic               m_axis_tready,
    input logic               evt_drop
);

  logic [31:0] arrived_q;
  logic [31:0] taken_q;
  logic [31:0] dropped_q;
  logic        drop_due_q;
  logic        reset_seen_q;

  // Start-up gate, time zero included
  rsl_chk_start #(
      .DELAY          (0),
      .COUNT_TIME_ZERO(1'b1)
  ) u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(reset_seen_q)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      arrived_q  <= '0;
      taken_q    <= '0;
      dropped_q  <= '0;
      drop_due_q <= 1'b0;
    end else begin
      arrived_q  <= arrived_q + 32'(beat_valid);
      taken_q    <= taken_q + 32'(m_axis_tvalid && m_axis_tready);
      dropped_q  <= dropped_q + 32'(evt_drop);
      drop_due_q <= beat_valid && m_axis_tvalid && !m_axis_tready;
    end
  end

  a_held_beat_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q && m_axis_tvalid && !m_axis_tready |=> !rst_n || (m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tuser
  )))
  else $error("held beat changed before it was taken");

  a_taken_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q && m_axis_tvalid && m_axis_tready && !beat_valid |=> !m_axis_tvalid)
  else $error("beat offered again after it was taken");

  a_drop_reported_once :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q |-> evt_drop == drop_due_q)
  else $error("drop report does not match the dropped beats");

  a_every_beat_accounted :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q |-> arrived_q == taken_q + dropped_q + 32'(m_axis_tvalid) + 32'(drop_due_q))
  else $error("beats in %0d, taken %0d, dropped %0d", arrived_q, taken_q, dropped_q);

endmodule

// Pair-mode merge, bound into rsl_framer. Without pair mode nothing is read.
/* verilator lint_off UNUSEDSIGNAL */
module rsl_formal_pair_props
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          PAIR_EN   = 1'b1,
    parameter bit          UPPER     = 1'b0
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  pair_mode,
    input logic                                  load,
    input logic [      NUM_LANES-1:0][OUT_W-1:0] own_sample,
    input logic [      NUM_LANES-1:0][OUT_W-1:0] partner_sample,
    input logic [NUM_LANES*OUT_W-1:0]            m_axis_tdata
);

  // Port lane m carries merged sample s = m + L*UPPER, which is lane s/2 of
  // channel A (port 2g) for an even s and of channel B for an odd one
  logic [NUM_LANES-1:0][OUT_W-1:0] merged;

  always_comb begin
    for (int m = 0; m < NUM_LANES; m++) begin
      int unsigned position;
      position = m + (UPPER ? NUM_LANES : 0);
      if ((position % 2 == 1) == UPPER) merged[m] = own_sample[position/2];
      else merged[m] = partner_sample[position/2];
    end
  end

  if (PAIR_EN) begin : g_pair
    a_pair_merge_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        PAIR_EN && pair_mode && load |=> m_axis_tdata == $past(
        merged
    ))
    else $error("pair-mode beat does not hold the merged samples in order");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */

// Divider reset handshake, bound into rsl_align_fsm
module rsl_formal_align_props
  import rsl_pkg::*;
#(
    parameter int unsigned PROGRESS_SLACK = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                div_reset_req,
    input logic                div_reset_ack,
    input logic                ack_sync,
    input logic                command,
    input logic                edge_valid,
    input logic                restart_arm,
    input align_state_e        state,
    input logic         [15:0] ack_timeout
);

  logic [2:0] edge_history_q;
  logic       command_q;
  logic       reset_seen_q;

  // Start-up gate, time zero included
  rsl_chk_start #(
      .DELAY          (0),
      .COUNT_TIME_ZERO(1'b1)
  ) u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(reset_seen_q)
  );

  always_ff @(posedge clk) begin
    edge_history_q <= {edge_history_q[1:0], edge_valid};
    command_q <= command;
  end

  a_req_rises_ack_low :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q && $rose(
      div_reset_req
  ) |-> !div_reset_ack && !$past(
      ack_sync
  ))
  else $error("divider reset request raised while the acknowledge is high");

  a_req_falls_on_ack :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q && div_reset_req && ack_sync |=> !div_reset_req)
  else $error("divider reset request held after the acknowledge");

  // Without the acknowledge the request falls only for a command, a timeout
  // or an off-grid divider edge, whose report came three cycles earlier
  a_req_falls_for_cause :
  assert property (@(posedge clk) disable iff (!rst_n) reset_seen_q && $fell(
      div_reset_req
  ) && !$past(
      ack_sync
  ) |-> command_q || state inside {ALIGN_IDLE, ALIGN_ERROR} || edge_history_q[2])
  else $error("divider reset request dropped without a cause");

  // Restart arm high in the request's first cycle and the six before it
  logic [5:0] arm_history_q;

  always_ff @(posedge clk) arm_history_q <= {arm_history_q[4:0], restart_arm};

  a_arm_ahead_of_req :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q && $rose(div_reset_req) |-> restart_arm && &arm_history_q)
  else $error("divider reset request raised without six cycles of restart arm");

  // SETTLE or ERROR within ACK_TIMEOUT*16 + PROGRESS_SLACK cycles of the
  // request, unless a command arrives or an off-grid edge restarts it
  logic        waiting_q;
  logic [31:0] waited_q;
  logic        retry;
  logic        restart_arm_q;
  logic        req_q;

  always_ff @(posedge clk) begin
    restart_arm_q <= restart_arm;
    req_q <= div_reset_req;
  end

  assign retry = restart_arm_q && !restart_arm && state == ALIGN_DIVRESET;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting_q <= 1'b0;
      waited_q  <= '0;
    end else if (command || retry || state inside {ALIGN_SETTLE, ALIGN_ERROR, ALIGN_IDLE}) begin
      waiting_q <= 1'b0;
    end else if (div_reset_req && !req_q) begin
      waiting_q <= 1'b1;
      waited_q  <= 32'd1;
    end else if (waiting_q) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  a_divreset_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      reset_seen_q && waiting_q |-> waited_q <= 32'(ack_timeout) * 16 + PROGRESS_SLACK)
  else $error("no SETTLE or ERROR %0d cycles after the divider reset request", waited_q);

endmodule

/* verilator lint_on DECLFILENAME */
