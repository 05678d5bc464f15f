// Cover points of the test plan seen at the top level
module rsl_top_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8
) (
    input logic clk,
    input logic rst_n,

    // Resets and traffic
    input logic [NUM_CH-1:0] adc_rst_n,
    input logic [NUM_CH-1:0] ch_running,
    input logic [NUM_CH-1:0] m_axis_tvalid,
    input logic              psel,

    // Drops and interrupt events
    input logic [    NUM_CH/2-1:0]                pair_mode,
    input logic [      NUM_CH-1:0]                evt_drop,
    input logic                                   commit_applied,
    input logic [IRQ_GLOBAL_W-1:0]                evt_global,
    input logic [      NUM_CH-1:0][          3:0] evt_ingress,
    input logic [      NUM_CH-1:0]                evt_drift,
    input logic [    NUM_CH/2-1:0][CAL_IRQ_W-1:0] evt_cal,

    // Alignment and SYSREF capture
    input align_state_e align_state,
    input lock_policy_e policy,
    input logic         sysref_found,
    input logic         early_at_lane,
    input logic         late_at_lane,
    input margin_side_e margin_side,

    // Calibration
    input cal_status_t [NUM_CH/2-1:0] cal_status,

    // Coefficient offers: applied CAL_CTRL and the active manual set
    input cal_cfg_t [NUM_CH/2-1:0]                              cal_cfg,
    input logic     [  NUM_CH-1:0][NUM_LANES-1:0][OFFSET_W-1:0] manual_offset,
    input logic     [  NUM_CH-1:0][NUM_LANES-1:0][  GAIN_W-1:0] manual_gain,
    input logic     [  NUM_CH-1:0][NUM_LANES-1:0][   TAP_W-1:0] manual_tap
);

  localparam int unsigned NUM_GROUPS = NUM_CH / 2;

  // Sources of the interrupt covergroup
  localparam int unsigned SOURCE_CHANNEL = IRQ_GLOBAL_W;
  localparam int unsigned SOURCE_CAL = IRQ_GLOBAL_W + CH_IRQ_W;
  localparam int unsigned NUM_SOURCES = SOURCE_CAL + CAL_IRQ_W;

  // Calibration state changes
  localparam int unsigned MOVE_IDLE_ACQUIRE = 0;
  localparam int unsigned MOVE_ACQUIRE_TRACK = 1;
  localparam int unsigned MOVE_TRACK_HOLD = 2;
  localparam int unsigned MOVE_HOLD_TRACK = 3;
  localparam int unsigned MOVE_TO_IDLE = 4;

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // Resets in mid-traffic
  // The ADC resets are sampled on the core clock, which is enough to see a
  // reset of at least four cycles start and end.
  logic              rst_q;
  logic [NUM_CH-1:0] adc_rst_q;
  logic              core_reset_ended;
  logic [NUM_CH-1:0] adc_reset_ended;
  logic [NUM_CH-1:0] adc_reset_alone;
  logic              core_reset_alone;

  // TVALID is gated by rst_n, so traffic is judged from the cycle before
  logic [NUM_CH-1:0] tvalid_q;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    adc_rst_q <= adc_rst_n;
    tvalid_q  <= m_axis_tvalid;
  end

  assign core_reset_ended = past_valid && rst_n && !rst_q;
  assign adc_reset_ended  = past_valid && rst_n ? adc_rst_n & ~adc_rst_q : '0;
  assign core_reset_alone = past_valid && !rst_n && rst_q && &adc_rst_n && |tvalid_q;

  for (genvar c = 0; c < NUM_CH; c++) begin : g_adc_reset
    assign adc_reset_alone[c] = past_valid && rst_n && !adc_rst_n[c] && adc_rst_q[c] && ch_running[c]
        && &(adc_rst_n | (NUM_CH'(1) << c)) && |(m_axis_tvalid & ~(NUM_CH'(1) << c));
  end

  // The covergroup expansion declares members that are never read
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off VARHIDDEN */

  c_core_reset_alone_in_traffic :
  cover property (@(posedge clk) core_reset_alone);

  c_apb_after_core_reset :
  cover property (@(posedge clk) core_reset_ended && psel);

  covergroup cg_adc_reset with function sample (int unsigned channel, bit apb_access);
    cp_alone: coverpoint channel iff (!apb_access) {bins channel[] = {[0 : NUM_CH - 1]};}
    cp_apb_after: coverpoint channel iff (apb_access) {bins channel[] = {[0 : NUM_CH - 1]};}
  endgroup

  cg_adc_reset adc_reset_cov = new;

  always_ff @(posedge clk) begin
    for (int c = 0; c < NUM_CH; c++) begin
      if (adc_reset_alone[c]) adc_reset_cov.sample(c, 1'b0);
      if (adc_reset_ended[c] && psel) adc_reset_cov.sample(c, 1'b1);
    end
  end

  // Drops on every stream, alone and in pair mode
  covergroup cg_drop with function sample (int unsigned channel, bit paired);
    cp_channel: coverpoint channel {bins channel[] = {[0 : NUM_CH - 1]};}
    cp_mode: coverpoint paired {bins single = {1'b0}; bins pair = {1'b1};}
    x_channel_mode : cross cp_channel, cp_mode;
  endgroup

  cg_drop drop_cov = new;

  always_ff @(posedge clk) begin
    if (past_valid && rst_n) begin
      for (int c = 0; c < NUM_CH; c++) begin
        if (evt_drop[c]) drop_cov.sample(c, pair_mode[c/2]);
      end
    end
  end

  // Interrupt sources, by bit of the three status registers
  covergroup cg_irq with function sample (int unsigned source);
    cp_source: coverpoint source {
      bins commit_done = {IRQ_COMMIT_DONE};
      bins locked = {IRQ_LOCKED};
      bins align_error = {IRQ_ALIGN_ERROR};
      bins phase_move = {IRQ_PHASE_MOVE};
      bins margin = {IRQ_MARGIN};
      bins period_error = {IRQ_PERIOD_ERROR};
      bins gap = {IRQ_GAP};
      bins config_error = {IRQ_CONFIG_ERROR};
      bins lock_lost = {IRQ_LOCK_LOST};
      bins slip = {SOURCE_CHANNEL + CH_IRQ_SLIP};
      bins overflow = {SOURCE_CHANNEL + CH_IRQ_OVERFLOW};
      bins underflow = {SOURCE_CHANNEL + CH_IRQ_UNDERFLOW};
      bins lost = {SOURCE_CHANNEL + CH_IRQ_LOST};
      bins drop = {SOURCE_CHANNEL + CH_IRQ_DROP};
      bins drift = {SOURCE_CHANNEL + CH_IRQ_DRIFT};
      bins converged = {SOURCE_CAL + CAL_IRQ_CONVERGED};
      bins freeze_on = {SOURCE_CAL + CAL_IRQ_FREEZE_ON};
      bins freeze_off = {SOURCE_CAL + CAL_IRQ_FREEZE_OFF};
      bins trim_range = {SOURCE_CAL + CAL_IRQ_TRIM_RANGE};
      bins trim_timeout = {SOURCE_CAL + CAL_IRQ_TRIM_TIMEOUT};
    }
  endgroup

  cg_irq irq_cov = new;

  always_ff @(posedge clk) begin
    if (past_valid && rst_n) begin
      // COMMIT_DONE comes from the register block, not from evt_global
      if (commit_applied) irq_cov.sample(IRQ_COMMIT_DONE);
      for (int unsigned bit_index = 1; bit_index < IRQ_GLOBAL_W; bit_index++) begin
        if (evt_global[bit_index]) irq_cov.sample(bit_index);
      end
      for (int c = 0; c < NUM_CH; c++) begin
        for (int unsigned bit_index = 0; bit_index < 4; bit_index++) begin
          if (evt_ingress[c][bit_index]) irq_cov.sample(SOURCE_CHANNEL + bit_index);
        end
        if (evt_drop[c]) irq_cov.sample(SOURCE_CHANNEL + CH_IRQ_DROP);
        if (evt_drift[c]) irq_cov.sample(SOURCE_CHANNEL + CH_IRQ_DRIFT);
      end
      for (int g = 0; g < NUM_GROUPS; g++) begin
        for (int unsigned bit_index = 0; bit_index < CAL_IRQ_W; bit_index++) begin
          if (evt_cal[g][bit_index]) irq_cov.sample(SOURCE_CAL + bit_index);
        end
      end
    end
  end

  // SYSREF faults after lock under each policy
  align_state_e state_q;

  always_ff @(posedge clk) state_q <= align_state;

  covergroup cg_locked_fault with function sample (bit period_fault, bit relock);
    cp_fault: coverpoint period_fault {bins gap = {1'b0}; bins period_mismatch = {1'b1};}
    cp_policy: coverpoint relock {bins alarm = {1'b0}; bins relock = {1'b1};}
    x_fault_policy : cross cp_fault, cp_policy;
  endgroup

  cg_locked_fault locked_fault_cov = new;

  always_ff @(posedge clk) begin
    if (past_valid && rst_n && (align_state == ALIGN_LOCKED || state_q == ALIGN_LOCKED)) begin
      if (evt_global[IRQ_GAP]) locked_fault_cov.sample(1'b0, policy == POLICY_RELOCK);
      if (evt_global[IRQ_PERIOD_ERROR]) locked_fault_cov.sample(1'b1, policy == POLICY_RELOCK);
    end
  end

  // Early and late copies that disagree, by the copy that moved and MARGIN_SIDE
  covergroup cg_margin with function sample (bit late_moved, bit early_side);
    cp_moved: coverpoint late_moved {bins early_copy = {1'b0}; bins late_copy = {1'b1};}
    cp_side: coverpoint early_side {bins side_late = {1'b0}; bins side_early = {1'b1};}
    x_moved_side : cross cp_moved, cp_side;
  endgroup

  cg_margin margin_cov = new;

  always_ff @(posedge clk) begin
    if (past_valid && rst_n && sysref_found) begin
      if (!early_at_lane) margin_cov.sample(1'b0, margin_side == MARGIN_EARLY);
      if (!late_at_lane) margin_cov.sample(1'b1, margin_side == MARGIN_EARLY);
    end
  end

  // Calibration state changes and freeze reasons
  cal_state_e [NUM_GROUPS-1:0]      cal_state_q;
  logic       [NUM_GROUPS-1:0][2:0] freeze_q;

  always_ff @(posedge clk) begin
    for (int g = 0; g < NUM_GROUPS; g++) begin
      cal_state_q[g] <= cal_status[g].state;
      freeze_q[g] <= cal_status[g].freeze_reason;
    end
  end

  covergroup cg_cal_state with function sample (int unsigned move);
    cp_move: coverpoint move {
      bins idle_to_acquire = {MOVE_IDLE_ACQUIRE};
      bins acquire_to_track = {MOVE_ACQUIRE_TRACK};
      bins track_to_hold = {MOVE_TRACK_HOLD};
      bins hold_to_track = {MOVE_HOLD_TRACK};
      bins to_idle = {MOVE_TO_IDLE};
    }
  endgroup

  covergroup cg_freeze with function sample (int unsigned reason, bit on, bit acquire);
    cp_reason: coverpoint reason {bins overload = {0}; bins power = {1}; bins tone = {2};}
    cp_on: coverpoint on {bins off = {1'b0}; bins on = {1'b1};}
    x_reason_on : cross cp_reason, cp_on;
    cp_clip_in_acquire: coverpoint reason iff (on && acquire) {bins overload = {0};}
  endgroup


  cg_cal_state cal_state_cov = new;
  cg_freeze freeze_cov = new;

  function automatic int unsigned state_move(cal_state_e from, cal_state_e to);
    int unsigned move;
    move = NUM_SOURCES;
    if (to == CAL_IDLE) move = MOVE_TO_IDLE;
    else if (from == CAL_IDLE && to == CAL_ACQUIRE) move = MOVE_IDLE_ACQUIRE;
    else if (from == CAL_ACQUIRE && to == CAL_TRACK) move = MOVE_ACQUIRE_TRACK;
    else if (from == CAL_TRACK && to == CAL_HOLD) move = MOVE_TRACK_HOLD;
    else if (from == CAL_HOLD && to == CAL_TRACK) move = MOVE_HOLD_TRACK;
    return move;
  endfunction

  always_ff @(posedge clk) begin
    if (past_valid && rst_n) begin
      for (int g = 0; g < NUM_GROUPS; g++) begin
        if (cal_status[g].state != cal_state_q[g]) begin
          cal_state_cov.sample(state_move(cal_state_q[g], cal_status[g].state));
        end
        for (int reason = 0; reason < 3; reason++) begin
          if (cal_status[g].freeze_reason[reason] != freeze_q[g][reason]) begin
            freeze_cov.sample(reason, cal_status[g].freeze_reason[reason],
                              cal_status[g].state == CAL_ACQUIRE);
          end
        end
      end
    end
  end

  /* verilator lint_on VARHIDDEN */
  /* verilator lint_on UNUSEDSIGNAL */

  // Coefficient offer ownership
  // The manual set is offered in the cycle after the copy cycle, which is
  // also the first cycle in which a committed ENABLE is applied.
  logic              manual_offer_q;
  logic [NUM_CH-1:0] enable_changed;
  logic [NUM_CH-1:0] offer_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) manual_offer_q <= 1'b0;
    else manual_offer_q <= commit_applied;
  end

  for (genvar c = 0; c < NUM_CH; c++) begin : g_offer
    localparam int unsigned GROUP = c / 2;
    localparam int unsigned SIDE = c % 2;

    logic                               owned;
    logic                               owned_q;
    logic                               cal_update;
    logic [NUM_LANES-1:0][OFFSET_W-1:0] cal_offset;
    logic [NUM_LANES-1:0][  GAIN_W-1:0] cal_gain;
    logic [NUM_LANES-1:0][   TAP_W-1:0] cal_tap;
    logic                               update;
    logic [NUM_LANES-1:0][OFFSET_W-1:0] offset;
    logic [NUM_LANES-1:0][  GAIN_W-1:0] gain;
    logic [NUM_LANES-1:0][   TAP_W-1:0] tap;

    // The sequencer's offers live in the generate block of each group, which a
    // bind port list cannot index, so they are taken by name from the top.
    assign owned      = cal_cfg[GROUP].enable;
    assign cal_update = rsl_top.g_group[GROUP].seq_coef[SIDE].update;
    assign cal_offset = rsl_top.g_group[GROUP].seq_coef[SIDE].offset;
    assign cal_gain   = rsl_top.g_group[GROUP].seq_coef[SIDE].gain;
    assign cal_tap    = rsl_top.g_group[GROUP].seq_coef[SIDE].tap;
    assign update     = rsl_top.coef_bus[c].update;
    assign offset     = rsl_top.coef_bus[c].offset;
    assign gain       = rsl_top.coef_bus[c].gain;
    assign tap        = rsl_top.coef_bus[c].tap;

    always_ff @(posedge clk) owned_q <= owned;

    assign enable_changed[c] = past_valid && rst_n && owned != owned_q;
    assign offer_pending[c]  = rsl_top.coef_bus[c].pending;

    a_offer_from_sequencer :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
        owned |-> update == cal_update &&
        (!update || (offset == cal_offset && gain == cal_gain && tap == cal_tap)));

    a_offer_from_registers :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
        !owned |-> update == manual_offer_q
        && (!update || (offset == manual_offset[c] && gain == manual_gain[c] &&
        tap == manual_tap[c])));

    // A commit that clears ENABLE therefore offers the manual set, and one
    // that sets it leaves the offers to the sequencer from that cycle on.
    a_enable_applied_at_offer :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
        enable_changed[c] |-> manual_offer_q);
  end

  c_enable_change_offer_pending :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
      |(enable_changed & offer_pending));

endmodule
