// Skew trim controller of one calibration group (channels 2*GROUP and 2*GROUP+1). An update
// adds the sequencer's moves to the trims of the updated channels and clamps them to MIN..MAX.
// A channel whose acknowledge is still high drops its moves (in a pair both channels do), and
// every other channel whose codes differ from the ones it last had acknowledged is loaded over
// its trim bus. Applied follows once every handshake, including the watch after a timeout, is
// over. A commit loads the manual trims of both channels unless the group calibrates before and
// after it. Loads start in the cycle before a boundary, so the bus leaves flops.
module rsl_trim_ctrl
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned GROUP = 0
) (
    input logic clk,
    input logic rst_n,

          rsl_trim_if.ctrl seq,
          rsl_csr_if.trim  csr,
    input logic            frame_boundary_ahead,

    output logic [1:0]                            trim_load,
    output logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,
    input  logic [1:0]                            trim_ack
);

  localparam int unsigned GROUP_CH = 2;
  localparam int unsigned FIRST_CH = GROUP_CH * GROUP;
  localparam int unsigned WIDE_W = TRIM_W + 2;
  localparam int unsigned ACK_TIMEOUT_W = 8;
  localparam int unsigned TIMER_W = ACK_TIMEOUT_W + 4;

  typedef logic [TRIM_W-1:0] trim_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef trim_t [NUM_LANES-1:0] channel_trims_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_APPLY,
    S_SELECT,
    S_ARM,
    S_LOAD
  } state_e;

  typedef enum logic [1:0] {
    H_IDLE,
    H_LOAD,
    H_RELEASE,
    H_WATCH
  } handshake_e;

  // Group settings
  trim_t trim_min, trim_max;
  logic [ACK_TIMEOUT_W-1:0] ack_timeout;

  assign trim_min    = csr.cal_cfg[GROUP].trim_min;
  assign trim_max    = csr.cal_cfg[GROUP].trim_max;
  assign ack_timeout = csr.cal_cfg[GROUP].trim_ack_timeout;

  // Acknowledge window of 16*ACK_TIMEOUT cycles, where 0 acts as 1
  logic [TIMER_W-1:0] timer_limit;

  always_comb begin
    if (ack_timeout == '0) begin
      timer_limit = TIMER_W'(15);
    end else begin
      timer_limit = {ack_timeout - 1'b1, 4'hf};
    end
  end

  // Acknowledge synchronizer. It reads 0 for two cycles after reset even if a
  // DAC still acknowledges an earlier load, so the acknowledges count as high
  // until it has filled. An update accepted in the first cycle after reset must
  // not change the codes under that acknowledge.
  logic [1:0] ack_sync;
  logic [1:0] sync_fill_q;
  logic [1:0] ack_busy;

  rsl_sync #(
      .WIDTH(GROUP_CH)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (trim_ack),
      .q    (ack_sync)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_fill_q <= '0;
    end else begin
      sync_fill_q <= {sync_fill_q[0], 1'b1};
    end
  end

  assign ack_busy = sync_fill_q[1] ? ack_sync : 2'b11;

  // Manual offer. A commit that sets or clears ENABLE, or one made with it
  // clear, loads the manual trims. The copy writes the new ENABLE at the end of
  // the copy cycle, so we compare the old and new values one cycle later.
  logic commit_q;
  logic enable_q;
  logic manual_offer;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_q <= 1'b0;
      enable_q <= 1'b0;
    end else begin
      commit_q <= csr.commit_applied;
      enable_q <= csr.cal_cfg[GROUP].enable;
    end
  end

  assign manual_offer = commit_q && !(enable_q && csr.cal_cfg[GROUP].enable);

  // Requests
  state_e state_q;
  logic   manual_q;
  logic   manual_due;
  logic accept, take_manual;

  // An update waits while busy, and the sequencer holds it until it is taken.
  // Manual codes are taken only with both acknowledges low, and one can still
  // be high here only after a timeout that left it high, or a reset.
  assign manual_due  = manual_q || manual_offer;
  assign seq.busy    = (state_q != S_IDLE) || manual_due;
  assign accept      = seq.update && !seq.busy;
  assign take_manual = (state_q == S_IDLE) && manual_due && (ack_busy == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      manual_q <= 1'b0;
    end else begin
      manual_q <= manual_due && !take_manual;
    end
  end

  // Move and clamp
  logic [1:0] affected_next;
  channel_trims_t [1:0] trim_q, moved_next;
  logic [1:0][NUM_LANES-1:0] outside_next;

  assign affected_next = seq.pair_mode ? 2'b11 : seq.update_ch;

  always_comb begin
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wide_t moved;
        moved = $signed({2'b00, trim_q[ch][lane]}) + WIDE_W'($signed(seq.step[ch][lane]));
        moved_next[ch][lane] = trim_q[ch][lane];
        outside_next[ch][lane] = 1'b0;
        if (affected_next[ch]) begin
          if (moved < $signed({2'b00, trim_min})) begin
            moved_next[ch][lane]   = trim_min;
            outside_next[ch][lane] = 1'b1;
          end else if (moved > $signed({2'b00, trim_max})) begin
            moved_next[ch][lane]   = trim_max;
            outside_next[ch][lane] = 1'b1;
          end else begin
            moved_next[ch][lane] = TRIM_W'(moved);
          end
        end
      end
    end
  end

  // Channels whose codes differ from the acknowledged ones
  channel_trims_t [1:0] trim_active_q;
  logic [1:0] differs;

  always_comb begin
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      differs[ch] = trim_q[ch] != trim_active_q[ch];
    end
  end

  // Load start, one cycle ahead of the boundary in which trim_load rises. The
  // codes are in trim_q from the cycle the controller arms, so they lead the
  // load by at least one cycle.
  logic [1:0] affected_q;
  logic [1:0] load_q;
  logic [1:0] load_start;
  logic start;
  logic [1:0] channel_idle;
  logic [1:0] blocked_q;
  logic [1:0] moving;
  logic [1:0] loading;

  assign start = (state_q == S_ARM) && frame_boundary_ahead && ((ack_busy & load_q) == '0);
  assign load_start = start ? load_q : 2'b00;

  // Update state
  channel_trims_t [1:0] moved_q;
  logic pair_q, update_q;
  logic [1:0] range_q;
  logic applied_q, loaded_q, evt_range_q;

  // Blocked channels. The codes must not change under a high acknowledge, so
  // we drop the moves of such a channel instead of waiting for a fall that may
  // never come, and load the other channel alone. A pair always loads both
  // channels, so there one blocked channel drops the whole update. With nothing
  // to load, the update is reported applied at once.
  assign moving = (pair_q && ack_sync != '0) ? 2'b00 : affected_q & ~ack_sync;

  always_comb begin
    if (!pair_q) begin
      loading = differs & ~blocked_q;
    end else if (blocked_q != '0) begin
      loading = 2'b00;
    end else begin
      loading = {GROUP_CH{|differs}};
    end
  end

  // Sequencing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      trim_q      <= {(GROUP_CH * NUM_LANES) {TRIM_CENTER}};
      moved_q     <= {(GROUP_CH * NUM_LANES) {TRIM_CENTER}};
      affected_q  <= '0;
      load_q      <= '0;
      pair_q      <= 1'b0;
      update_q    <= 1'b0;
      range_q     <= '0;
      blocked_q   <= '0;
      applied_q   <= 1'b0;
      evt_range_q <= 1'b0;
    end else begin
      applied_q   <= 1'b0;
      evt_range_q <= 1'b0;

      case (state_q)
        S_IDLE: begin
          if (take_manual) begin
            for (int ch = 0; ch < GROUP_CH; ch++) begin
              trim_q[ch] <= csr.trim_code[FIRST_CH+ch];
            end
            load_q   <= 2'b11;
            update_q <= 1'b0;
            state_q  <= S_ARM;
          end else if (accept) begin
            moved_q    <= moved_next;
            affected_q <= affected_next;
            pair_q     <= seq.pair_mode;
            update_q   <= 1'b1;
            for (int ch = 0; ch < GROUP_CH; ch++) begin
              range_q[ch] <= |outside_next[ch];
            end
            state_q <= S_APPLY;
          end
        end

        // The acknowledges read high until the synchronizer has filled, so an
        // update taken just after reset waits for it.
        S_APPLY: begin
          if (sync_fill_q[1]) begin
            for (int ch = 0; ch < GROUP_CH; ch++) begin
              if (moving[ch]) begin
                trim_q[ch] <= moved_q[ch];
              end
            end
            evt_range_q <= |(range_q & moving);
            blocked_q   <= ack_sync;
            state_q     <= S_SELECT;
          end
        end

        S_SELECT: begin
          load_q  <= loading;
          state_q <= (loading == '0) ? S_LOAD : S_ARM;
        end

        S_ARM: begin
          if (start) begin
            state_q <= S_LOAD;
          end
        end

        S_LOAD: begin
          if (&channel_idle) begin
            applied_q <= update_q;
            state_q   <= S_IDLE;
          end
        end

        default: begin
          state_q <= S_IDLE;
        end
      endcase
    end
  end

  // An update loads the bus when a channel that is not blocked has codes that
  // differ from the acknowledged ones, a clamp or a reload after a timeout included
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded_q <= 1'b0;
    end else if (state_q == S_SELECT) begin
      loaded_q <= loading != '0;
    end
  end

  // Per-channel four-phase handshake. A missing acknowledge ends its phase
  // after 16*ACK_TIMEOUT cycles. TRIM_ACTIVE then keeps the old codes while
  // trim_q keeps the new ones, so the next update loads the channel again.
  // A load that times out goes to H_WATCH instead of H_RELEASE and waits there
  // for another 16*ACK_TIMEOUT cycles, whatever the acknowledge does, because a
  // late acknowledge must not be read as the answer to a later load. One still
  // high at the end of the watch is reported once more.
  logic [1:0] timeout;
  logic [1:0] acknowledged;
  logic evt_timeout_q;

  for (genvar ch = 0; ch < GROUP_CH; ch++) begin : g_channel
    handshake_e handshake_q;
    logic [TIMER_W-1:0] timer_q;
    logic expired;
    logic load_out_q;

    assign expired = timer_q >= timer_limit;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        handshake_q <= H_IDLE;
        timer_q     <= '0;
      end else begin
        case (handshake_q)
          H_IDLE: begin
            if (load_start[ch]) begin
              handshake_q <= H_LOAD;
              timer_q     <= '0;
            end
          end

          H_LOAD: begin
            if (ack_sync[ch]) begin
              handshake_q <= H_RELEASE;
              timer_q     <= '0;
            end else if (expired) begin
              handshake_q <= H_WATCH;
              timer_q     <= '0;
            end else begin
              timer_q <= timer_q + 1'b1;
            end
          end

          H_RELEASE: begin
            if (!ack_sync[ch] || expired) begin
              handshake_q <= H_IDLE;
            end else begin
              timer_q <= timer_q + 1'b1;
            end
          end

          H_WATCH: begin
            if (expired) begin
              handshake_q <= H_IDLE;
            end else begin
              timer_q <= timer_q + 1'b1;
            end
          end

          default: begin
            handshake_q <= H_IDLE;
          end
        endcase
      end
    end

    always_comb begin
      case (handshake_q)
        H_LOAD:    timeout[ch] = expired && !ack_sync[ch];
        H_RELEASE, H_WATCH: timeout[ch] = expired && ack_sync[ch];
        default:   timeout[ch] = 1'b0;
      endcase
    end

    assign channel_idle[ch] = handshake_q == H_IDLE;
    assign acknowledged[ch] = handshake_q == H_LOAD && ack_sync[ch];

    // Load request, a copy of the H_LOAD state in a flop of its own
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        load_out_q <= 1'b0;
      end else if (handshake_q == H_IDLE) begin
        load_out_q <= load_start[ch];
      end else if (handshake_q == H_LOAD) begin
        load_out_q <= !(ack_sync[ch] || expired);
      end else begin
        load_out_q <= 1'b0;
      end
    end

    assign trim_load[ch] = load_out_q;
    assign trim_code[ch] = trim_q[ch];
    assign csr.trim_active[FIRST_CH+ch] = trim_active_q[ch];
  end

  // Codes last acknowledged, as read in TRIM_ACTIVE
  always_ff @(posedge clk) begin
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      if (!rst_n) begin
        trim_active_q[ch] <= {NUM_LANES{TRIM_CENTER}};
      end else if (acknowledged[ch]) begin
        trim_active_q[ch] <= trim_q[ch];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      evt_timeout_q <= 1'b0;
    end else begin
      evt_timeout_q <= |timeout;
    end
  end

  // Outputs
  assign seq.applied = applied_q;
  assign seq.loaded = loaded_q;
  assign csr.evt_cal[GROUP][CAL_IRQ_TRIM_RANGE] = evt_range_q;
  assign csr.evt_cal[GROUP][CAL_IRQ_TRIM_TIMEOUT] = evt_timeout_q;

endmodule
