// Skew trim controller of one calibration group (channels 2*GROUP and 2*GROUP+1).
// A calibration update adds the sequencer's step to every trim of the affected
// channels, clamps to MIN..MAX and then moves the reference set one code toward
// CENTER when its mean is a code or more away. The result goes out on the trim
// bus of those channels, and the sequencer gets an applied pulse once every
// acknowledge is back. While calibration is idle, a commit loads the manual trims.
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

    output logic [1:0]                            trim_load,
    output logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,
    input  logic [1:0]                            trim_ack
);

  localparam int unsigned GROUP_CH = 2;
  localparam int unsigned FIRST_CH = GROUP_CH * GROUP;
  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam int unsigned WIDE_W = TRIM_W + 2;
  localparam int unsigned SUM_W = TRIM_W + LANE_BITS + 1;
  localparam int unsigned TARGET_W = SUM_W + 2;
  localparam int unsigned ACK_TIMEOUT_W = 8;
  localparam int unsigned TIMER_W = ACK_TIMEOUT_W + 4;

  typedef logic [TRIM_W-1:0] trim_t;
  typedef logic signed [WIDE_W-1:0] wide_t;
  typedef trim_t [NUM_LANES-1:0] channel_trims_t;

  typedef enum logic [2:0] {
    S_IDLE,
    S_SUM,
    S_CENTER,
    S_APPLY,
    S_ARM,
    S_LOAD
  } state_e;

  typedef enum logic [1:0] {
    H_IDLE,
    H_LOAD,
    H_RELEASE
  } handshake_e;

  function automatic trim_t clamp(wide_t value, trim_t low, trim_t high);
    if (value < $signed({2'b00, low})) begin
      return low;
    end else if (value > $signed({2'b00, high})) begin
      return high;
    end
    return TRIM_W'(value);
  endfunction

  function automatic logic outside(wide_t value, trim_t low, trim_t high);
    return value < $signed({2'b00, low}) || value > $signed({2'b00, high});
  endfunction

  // Group settings
  trim_t trim_center, trim_min, trim_max;
  logic [ACK_TIMEOUT_W-1:0] ack_timeout;

  assign trim_center = csr.cal_cfg[GROUP].trim_center;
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
  // DAC still acknowledges, which is safe because no load can be armed that early.
  logic [1:0] ack_sync;

  rsl_sync #(
      .WIDTH(GROUP_CH)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (trim_ack),
      .q    (ack_sync)
  );

  // Requests
  state_e state_q;
  logic   manual_q;
  logic accept, take_manual;

  // An update that arrives while busy is dropped, so the sequencer waits for applied
  assign seq.busy    = (state_q != S_IDLE) || manual_q;
  assign accept      = seq.update && !seq.busy;
  assign take_manual = (state_q == S_IDLE) && manual_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      manual_q <= 1'b0;
    end else begin
      manual_q <= (manual_q && !take_manual) || (csr.commit_applied && seq.cal_idle);
    end
  end

  // Step and clamp
  logic [1:0] affected_next;
  channel_trims_t [1:0] trim_q, stepped_next;
  logic [1:0][NUM_LANES-1:0] step_outside;

  assign affected_next = seq.pair_mode ? 2'b11 : seq.update_ch;

  always_comb begin
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wide_t stepped;
        stepped = $signed({2'b00, trim_q[ch][lane]}) + WIDE_W'($signed(seq.step[ch][lane]));
        stepped_next[ch][lane] = trim_q[ch][lane];
        step_outside[ch][lane] = 1'b0;
        if (affected_next[ch]) begin
          stepped_next[ch][lane] = clamp(stepped, trim_min, trim_max);
          step_outside[ch][lane] = outside(stepped, trim_min, trim_max);
        end
      end
    end
  end

  // Channel sums
  channel_trims_t [1:0] stepped_q;
  logic [1:0][SUM_W-1:0] channel_sum;

  always_comb begin
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      channel_sum[ch] = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        channel_sum[ch] = channel_sum[ch] + SUM_W'(stepped_q[ch][lane]);
      end
    end
  end

  // Re-centering test. The mean is a code or more above CENTER exactly when
  // the sum reaches CENTER*count + count, so no divide is needed.
  logic pair_q;
  logic [1:0][SUM_W-1:0] channel_sum_q;
  logic [1:0] move_down, move_up;

  always_comb begin
    logic [TARGET_W-1:0] total, target, count;
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      if (pair_q) begin
        total  = TARGET_W'(channel_sum_q[0]) + TARGET_W'(channel_sum_q[1]);
        target = TARGET_W'(trim_center) << (LANE_BITS + 1);
        count  = TARGET_W'(GROUP_CH * NUM_LANES);
      end else begin
        total  = TARGET_W'(channel_sum_q[ch]);
        target = TARGET_W'(trim_center) << LANE_BITS;
        count  = TARGET_W'(NUM_LANES);
      end
      move_down[ch] = total >= target + count;
      move_up[ch]   = total + count <= target;
    end
  end

  // Re-centered codes, clamped again
  logic [1:0] move_down_q, move_up_q;
  channel_trims_t [1:0] centered;
  logic [1:0][NUM_LANES-1:0] center_outside;

  always_comb begin
    for (int ch = 0; ch < GROUP_CH; ch++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        wide_t moved;
        moved = $signed({2'b00, stepped_q[ch][lane]});
        if (move_down_q[ch]) begin
          moved = moved - 1'b1;
        end else if (move_up_q[ch]) begin
          moved = moved + 1'b1;
        end
        centered[ch][lane] = clamp(moved, trim_min, trim_max);
        center_outside[ch][lane] = outside(moved, trim_min, trim_max);
      end
    end
  end

  // Load start. The codes are registered on trim_code before the boundary and
  // trim_load is decoded in the boundary cycle itself, because the timebase
  // gives no earlier warning of a boundary once it has been re-phased.
  logic [1:0] affected_q;
  logic [1:0] load_start;
  logic start;
  logic [1:0] channel_idle;

  assign start = (state_q == S_ARM) && csr.frame_boundary && ((ack_sync & affected_q) == '0);
  assign load_start = start ? affected_q : 2'b00;

  // Sequencing
  logic update_q, range_q;
  logic applied_q, evt_range_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q       <= S_IDLE;
      trim_q        <= {(GROUP_CH * NUM_LANES) {TRIM_CENTER}};
      stepped_q     <= {(GROUP_CH * NUM_LANES) {TRIM_CENTER}};
      channel_sum_q <= '0;
      affected_q    <= '0;
      pair_q        <= 1'b0;
      move_down_q   <= '0;
      move_up_q     <= '0;
      update_q      <= 1'b0;
      range_q       <= 1'b0;
      applied_q     <= 1'b0;
      evt_range_q   <= 1'b0;
    end else begin
      applied_q   <= 1'b0;
      evt_range_q <= 1'b0;

      case (state_q)
        S_IDLE: begin
          if (take_manual) begin
            for (int ch = 0; ch < GROUP_CH; ch++) begin
              trim_q[ch] <= csr.trim_code[FIRST_CH+ch];
            end
            affected_q <= 2'b11;
            update_q   <= 1'b0;
            state_q    <= S_ARM;
          end else if (accept) begin
            stepped_q  <= stepped_next;
            affected_q <= affected_next;
            pair_q     <= seq.pair_mode;
            update_q   <= 1'b1;
            range_q    <= |step_outside;
            state_q    <= S_SUM;
          end
        end

        S_SUM: begin
          channel_sum_q <= channel_sum;
          state_q       <= S_CENTER;
        end

        S_CENTER: begin
          move_down_q <= move_down & affected_q;
          move_up_q   <= move_up & affected_q;
          state_q     <= S_APPLY;
        end

        S_APPLY: begin
          for (int ch = 0; ch < GROUP_CH; ch++) begin
            if (affected_q[ch]) begin
              trim_q[ch] <= centered[ch];
            end
          end
          evt_range_q <= range_q || |(center_outside[0] & {NUM_LANES{affected_q[0]}}) ||
              |(center_outside[1] & {NUM_LANES{affected_q[1]}});
          state_q <= S_ARM;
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

  // Per-channel four-phase handshake. A late acknowledge ends its phase after
  // 16*ACK_TIMEOUT cycles, and the codes on the bus stay the active ones.
  logic [1:0] timeout;
  logic evt_timeout_q;

  for (genvar ch = 0; ch < GROUP_CH; ch++) begin : g_channel
    handshake_e handshake_q;
    logic [TIMER_W-1:0] timer_q;
    channel_trims_t trim_active_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        handshake_q <= H_IDLE;
        timer_q     <= '0;
      end else begin
        case (handshake_q)
          H_IDLE: begin
            if (load_start[ch]) begin
              handshake_q <= H_LOAD;
              timer_q     <= TIMER_W'(1);
            end
          end

          H_LOAD: begin
            if (ack_sync[ch] || timer_q >= timer_limit) begin
              handshake_q <= H_RELEASE;
              timer_q     <= '0;
            end else begin
              timer_q <= timer_q + 1'b1;
            end
          end

          H_RELEASE: begin
            if (!ack_sync[ch] || timer_q >= timer_limit) begin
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

    assign channel_idle[ch] = handshake_q == H_IDLE;
    assign timeout[ch] = timer_q >= timer_limit &&
        ((handshake_q == H_LOAD && !ack_sync[ch]) || (handshake_q == H_RELEASE && ack_sync[ch]));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        trim_active_q <= {NUM_LANES{TRIM_CENTER}};
      end else if (load_start[ch]) begin
        trim_active_q <= trim_q[ch];
      end
    end

    assign trim_load[ch] = load_start[ch] || handshake_q == H_LOAD;
    assign trim_code[ch] = trim_q[ch];
    assign csr.trim_active[FIRST_CH+ch] = trim_active_q;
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
  assign csr.evt_cal[GROUP][CAL_IRQ_TRIM_RANGE] = evt_range_q;
  assign csr.evt_cal[GROUP][CAL_IRQ_TRIM_TIMEOUT] = evt_timeout_q;

endmodule
