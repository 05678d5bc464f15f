// Statistics engine of calibration group GROUP, channels 2g and 2g+1. A request
// arms one window of the requested kind and length on each taking channel, which
// starts at a marker on that channel (on channel 2g for both in pair mode) and
// runs every beat through one lane per sub-ADC. A taking channel that misses a
// beat or loses its take bit drops out alone. The results stay in the lane
// accumulators, which the sequencer reads one value at a time until the next
// window starts. After a squares window the drift unit reads them as well. A
// bandwidth window of lag m is an adjacent window whose second product takes the
// sample m places later, picked per lane from the last few beats of its channel.
module rsl_stats_engine
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    // Names the group in checker messages only
    // verilator lint_off UNUSEDPARAM
    parameter int unsigned GROUP = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic               clk,
    input logic               rst_n,
          rsl_beat_if.rx      beat_a,
          rsl_beat_if.rx      beat_b,
          rsl_coef_if.mon     coef_a,
          rsl_coef_if.mon     coef_b,
          rsl_stats_if.engine stats
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned RESULT_W = stats.RESULT_W;
  localparam int unsigned SQ_W = 52;
  // SSQ shares this accumulator and reaches 2^52 when every sample is -32768
  localparam int unsigned ADJ_W = 53;
  localparam int unsigned SUM_W = 38;
  localparam int unsigned RAMP_W = 44;
  localparam int unsigned OVR_W = 21;
  localparam int unsigned PRODUCT_VALUE_W = 51;
  localparam int unsigned WEIGHT_W = 16;

  localparam logic [3:0] MAX_LOG2_M10 = 4'd10;

  // A bandwidth window reads BEYOND_BEATS beats past the beat that holds its last
  // sample, 3 with four lanes and 2 with eight. A lane picks its partner
  // PARTNER_DELAY cycles after its take, when the newest of them is at the tap.
  localparam int unsigned BEYOND_BEATS = (NUM_LANES - 1 + MAX_LAG) / NUM_LANES;
  localparam int unsigned PARTNER_DELAY = BEYOND_BEATS - 1;

  // Cycles from the end of the last take until every accumulator and carry is settled
  localparam int unsigned DRAIN_CYCLES = 7;
  localparam int unsigned DRAIN_W = $clog2(DRAIN_CYCLES);

  typedef enum logic [1:0] {
    IDLE,
    ACTIVE,
    DRAIN
  } state_e;

  state_e                                                 state_q;
  logic        [   DRAIN_W-1:0]                           drain_count_q;
  logic        [           1:0]                           kind_q;
  logic        [     LAG_W-1:0]                           lag_q;
  logic        [           1:0]                           kind_taken;
  logic                                                   pair_q;
  logic                                                   opened_q;
  logic                                                   request_hold_q;
  logic                                                   started_q;
  logic                                                   done_q;
  logic                                                   discarded_q;
  logic        [           1:0]                           take_q;
  logic        [           1:0]                           dropped_q;
  logic        [           1:0]                           drop_now;
  logic        [           1:0]                           channel_done;
  logic        [           1:0]                           window_abandon;
  logic                                                   all_dropped;
  logic        [           3:0]                           window_log2_m10;
  logic        [           3:0]                           window_log2_m10_q;
  logic                                                   drift_start;
  logic                                                   accept;
  logic                                                   cancel;
  logic                                                   discard;
  logic                                                   abandon;
  logic                                                   all_finished;
  logic                                                   drain_end;
  logic                                                   qual_mode;
  logic                                                   adjacent_mode;
  logic                                                   bandwidth_mode;
  logic        [           1:0]                           tail_beats;

  // Per channel window control, index 0 is channel 2g
  logic        [           1:0]                           window_arm;
  logic        [           1:0]                           window_valid;
  logic        [           1:0]                           window_mark;
  logic        [           1:0][          2:0]            window_mark_lane;
  logic        [           1:0]                           window_pending;
  logic        [           1:0]                           window_start;
  logic        [           1:0]                           window_capture;
  logic        [           1:0][NUM_LANES-1:0]            window_take;
  logic        [           1:0][NUM_LANES-1:0]            window_late;
  logic        [           1:0][ WEIGHT_W-1:0]            window_weight_now;
  logic        [           1:0][ WEIGHT_W-1:0]            window_weight_prev;
  logic        [           1:0]                           window_step_end_now;
  logic        [           1:0]                           window_step_end_prev;
  logic        [           1:0]                           window_finished;
  logic        [           1:0]                           window_missing;

  // Beats
  logic        [           1:0][NUM_LANES-1:0][OUT_W-1:0] tap_sample;
  logic        [           1:0][NUM_LANES-1:0][OUT_W-1:0] hold_sample_q;
  logic        [           1:0][NUM_LANES-1:0]            hold_ovr_q;
  logic        [           1:0]                           hold_capture;
  logic        [           1:0]                           channel_clear;

  // Lanes in storage order ch*L + lane
  logic        [NUM_SUBADC-1:0]                           lane_take;
  logic        [NUM_SUBADC-1:0]                           lane_clear;
  logic        [NUM_SUBADC-1:0][     SQ_W-1:0]            lane_sq;
  logic        [NUM_SUBADC-1:0][    ADJ_W-1:0]            lane_adj;
  logic        [NUM_SUBADC-1:0][    SUM_W-1:0]            lane_sum;
  logic        [NUM_SUBADC-1:0][   RAMP_W-1:0]            lane_ramp;
  logic        [NUM_SUBADC-1:0][    OVR_W-1:0]            lane_ovr;

  // Observed by the bound checker only
  // verilator lint_off UNUSEDSIGNAL
  logic        [           1:0]                           window_consume;
  logic        [           1:0]                           window_waiting;
  logic        [NUM_SUBADC-1:0]                           lane_update;
  logic        [NUM_SUBADC-1:0]                           lane_active;
  logic        [NUM_SUBADC-1:0]                           lane_square_update;
  logic        [NUM_SUBADC-1:0]                           lane_square_active;
  // verilator lint_on UNUSEDSIGNAL

  // Read port
  logic        [      SQ_W-1:0]                           read_sq;
  logic        [     ADJ_W-1:0]                           read_adj;
  logic        [     SUM_W-1:0]                           read_sum;
  logic        [     OVR_W-1:0]                           read_ovr;
  logic signed [  RESULT_W-1:0]                           read_value;
  logic signed [  RESULT_W-1:0]                           read_data_q;

  assign qual_mode = kind_q == KIND_QUAL;
  assign bandwidth_mode = kind_q == KIND_BANDWIDTH;
  assign adjacent_mode = kind_q == KIND_ADJACENT || bandwidth_mode;

  // Taking channels. In pair mode channel 2g's control runs the pair.
  always_comb begin
    for (int c = 0; c < 2; c++) begin
      drop_now[c] = state_q == ACTIVE && take_q[c] && !dropped_q[c] && !window_finished[c] &&
          (window_missing[c] || !stats.take[c]);
      channel_done[c] = !take_q[c] || dropped_q[c] || window_finished[c];
    end
    all_dropped = (!take_q[0] || dropped_q[0] || drop_now[0]) &&
        (!take_q[1] || dropped_q[1] || drop_now[1]);
  end

  // Request and window state
  // The drift test reads the lanes of the last squares window, so no window may
  // clear them before it ends. That only delays a window requested at once after
  // a dropped one, because the qualifier outlasts the drift test.
  assign accept = state_q == IDLE && !stats.drift_busy && stats.enable && stats.request && !request_hold_q;
  assign cancel = state_q == ACTIVE && !opened_q && !stats.request;
  assign discard = state_q == ACTIVE && stats.enable && all_dropped;
  assign all_finished = channel_done[0] && channel_done[1] && !all_dropped;
  assign drain_end = state_q == DRAIN && drain_count_q == DRAIN_W'(DRAIN_CYCLES - 1);
  assign abandon = !stats.enable || cancel || discard || drain_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      drain_count_q <= '0;
      opened_q <= 1'b0;
      request_hold_q <= 1'b0;
      started_q <= 1'b0;
      done_q <= 1'b0;
      discarded_q <= 1'b0;
    end else begin
      started_q   <= (|window_start) && !opened_q;
      discarded_q <= discard;

      if (started_q) begin
        request_hold_q <= 1'b1;
      end

      // Done falls in the cycle the accumulators clear, so the bank is stable while it is high
      if ((|window_start) && !opened_q) begin
        done_q <= 1'b0;
      end else if (drain_end && stats.enable) begin
        done_q <= 1'b1;
      end

      if (!stats.request) begin
        request_hold_q <= 1'b0;
      end

      if (|window_start) begin
        opened_q <= 1'b1;
      end

      unique case (state_q)
        IDLE: begin
          opened_q <= 1'b0;
          if (accept) begin
            state_q <= ACTIVE;
          end
        end
        ACTIVE: begin
          if (abandon) begin
            state_q <= IDLE;
          end else if (all_finished) begin
            state_q <= DRAIN;
            drain_count_q <= '0;
          end
        end
        DRAIN: begin
          drain_count_q <= drain_count_q + 1'b1;
          if (abandon) begin
            state_q <= IDLE;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  // A window length code above 10 runs the longest window, w = 20
  assign window_log2_m10 = stats.window_log2_m10 > MAX_LOG2_M10 ? MAX_LOG2_M10 :
      stats.window_log2_m10;

  // Pair mode has no bandwidth window, and a request for one runs as an adjacent window
  assign kind_taken = stats.kind == KIND_BANDWIDTH && stats.pair_mode ? KIND_ADJACENT : stats.kind;
  assign tail_beats = kind_taken == KIND_BANDWIDTH ? 2'(PARTNER_DELAY) : 2'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      kind_q <= KIND_QUAL;
      lag_q <= '0;
      pair_q <= 1'b0;
      window_log2_m10_q <= '0;
    end else if (accept) begin
      kind_q <= kind_taken;
      lag_q <= stats.lag;
      pair_q <= stats.pair_mode;
      window_log2_m10_q <= window_log2_m10;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q    <= '0;
      dropped_q <= '0;
    end else if (accept) begin
      take_q    <= {stats.take[1] && !stats.pair_mode, stats.take[0]};
      dropped_q <= '0;
    end else begin
      dropped_q <= dropped_q | drop_now;
    end
  end

  assign stats.busy = state_q != IDLE || stats.drift_busy;
  assign stats.started = started_q;
  assign stats.done = done_q;
  assign stats.discarded = discarded_q;
  assign stats.finished = take_q & ~dropped_q;

  // Window control. In pair mode channel 2g's control runs both channels, and a
  // beat counts only when both channels deliver it. A beat formed in the other
  // mode counts as missing, because its tap terms follow the other sample order.
  assign window_arm[0] = accept && stats.take[0];
  assign window_arm[1] = accept && !stats.pair_mode && stats.take[1];
  assign window_valid[0] = beat_a.valid && beat_a.pair == pair_q && (!pair_q || beat_b.valid);
  assign window_valid[1] = beat_b.valid && !beat_b.pair;
  assign window_mark[0] = beat_a.mark;
  assign window_mark[1] = beat_b.mark;
  assign window_mark_lane[0] = beat_a.mark_lane;
  assign window_mark_lane[1] = beat_b.mark_lane;
  assign window_pending[0] = coef_a.pending || (pair_q && coef_b.pending);
  assign window_pending[1] = coef_b.pending;

  assign window_abandon = {2{abandon}} | drop_now;

  for (genvar c = 0; c < 2; c++) begin : g_window
    rsl_stats_window #(
        .NUM_LANES(NUM_LANES)
    ) u_window (
        .clk            (clk),
        .rst_n          (rst_n),
        .arm            (window_arm[c]),
        .abandon        (window_abandon[c]),
        .window_log2_m10(window_log2_m10),
        .tail_beats     (tail_beats),
        .beat_valid     (window_valid[c]),
        .beat_mark      (window_mark[c]),
        .beat_mark_lane (window_mark_lane[c]),
        .coef_pending   (window_pending[c]),
        .start          (window_start[c]),
        .capture        (window_capture[c]),
        .consume        (window_consume[c]),
        .take           (window_take[c]),
        .late           (window_late[c]),
        .weight_now     (window_weight_now[c]),
        .weight_prev    (window_weight_prev[c]),
        .step_end_now   (window_step_end_now[c]),
        .step_end_prev  (window_step_end_prev[c]),
        .waiting        (window_waiting[c]),
        .finished       (window_finished[c]),
        .missing        (window_missing[c])
    );
  end

  // Beat one behind the tap
  assign tap_sample[0] = beat_a.sample;
  assign tap_sample[1] = beat_b.sample;
  assign hold_capture[0] = window_capture[0];
  assign hold_capture[1] = pair_q ? window_capture[0] : window_capture[1];
  assign channel_clear[0] = window_start[0];
  assign channel_clear[1] = pair_q ? window_start[0] : window_start[1];

  always_ff @(posedge clk) begin
    if (hold_capture[0]) begin
      hold_sample_q[0] <= beat_a.sample;
      hold_ovr_q[0] <= beat_a.ovr;
    end
    if (hold_capture[1]) begin
      hold_sample_q[1] <= beat_b.sample;
      hold_ovr_q[1] <= beat_b.ovr;
    end
  end

  // Partner beats, newest first, loaded in bandwidth windows only
  logic [1:0][PARTNER_DELAY-1:0][NUM_LANES-1:0][OUT_W-1:0] history_q;
  logic [1:0][MAX_LAG-1:0] lag_select_q;
  logic [MAX_LAG-1:0] lag_decoded;
  logic [NUM_SUBADC-1:0][OUT_W-1:0] lane_partner;

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (hold_capture[c] && bandwidth_mode) begin
        history_q[c][0] <= hold_sample_q[c];
        for (int d = 1; d < PARTNER_DELAY; d++) begin
          history_q[c][d] <= history_q[c][d-1];
        end
      end
    end
  end

  // Lag select, one-hot on the partner offset. It is set while the channel runs a
  // bandwidth window and clear otherwise, so the partner multiplexers stay at zero
  // and do not follow the live beats at the tap between windows.
  always_comb begin
    for (int o = 0; o < MAX_LAG; o++) begin
      lag_decoded[o] = 32'(lag_q) == o + 1;
    end
  end

  always_ff @(posedge clk) begin
    for (int c = 0; c < 2; c++) begin
      if (!rst_n || window_abandon[c] || window_finished[c]) begin
        lag_select_q[c] <= '0;
      end else if (channel_clear[c] && bandwidth_mode) begin
        lag_select_q[c] <= lag_decoded;
      end
    end
  end

  // Lanes
  for (genvar c = 0; c < 2; c++) begin : g_channel
    for (genvar k = 0; k < NUM_LANES; k++) begin : g_lane
      localparam int unsigned INDEX = c * NUM_LANES + k;
      localparam int unsigned NEXT_LANE = (k + 1) % NUM_LANES;
      localparam bit WRAPS = k == NUM_LANES - 1;

      logic [   OUT_W-1:0] follower;
      logic [   OUT_W-1:0] follower_own;
      logic [   OUT_W-1:0] follower_pair;
      logic [WEIGHT_W-1:0] weight;
      logic                step_end;
      logic                control;
      logic                pair_lane_q;
      logic [         1:0] now_select;
      logic [         1:0] prev_select;

      // Pair mode copy of this lane, loaded while the lane is idle as the window kind is
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          pair_lane_q <= 1'b0;
        end else if (!lane_active[INDEX]) begin
          pair_lane_q <= pair_q;
        end
      end

      // Next sample in sample order, A0 B0 A1 B1 in pair mode
      assign follower_own = WRAPS ? tap_sample[c][0] : hold_sample_q[c][NEXT_LANE];
      if (c == 0) begin : g_pair_a
        assign follower_pair = hold_sample_q[1][k];
      end else begin : g_pair_b
        assign follower_pair = WRAPS ? tap_sample[0][0] : hold_sample_q[0][NEXT_LANE];
      end
      assign follower = pair_lane_q ? follower_pair : follower_own;

      assign control = pair_lane_q ? 1'b0 : 1'(c);
      assign lane_take[INDEX] = window_take[control][k];
      assign lane_clear[INDEX] = channel_clear[c];

      // Partner among the next MAX_LAG samples in channel order. The lane takes beat b,
      // and PARTNER_DELAY cycles later beat b + PARTNER_DELAY + 1 is at the tap, the one
      // before it in hold_sample_q and the older ones in history_q.
      logic [MAX_LAG-1:0][OUT_W-1:0] candidate;

      for (genvar o = 1; o <= MAX_LAG; o++) begin : g_offset
        localparam int unsigned BEAT = (k + o) / NUM_LANES;
        localparam int unsigned SOURCE_LANE = (k + o) % NUM_LANES;

        if (BEAT > PARTNER_DELAY) begin : g_tap
          assign candidate[o-1] = tap_sample[c][SOURCE_LANE];
        end else if (BEAT == PARTNER_DELAY) begin : g_hold
          assign candidate[o-1] = hold_sample_q[c][SOURCE_LANE];
        end else begin : g_history
          assign candidate[o-1] = history_q[c][PARTNER_DELAY-1-BEAT][SOURCE_LANE];
        end
      end

      always_comb begin
        lane_partner[INDEX] = '0;
        for (int o = 0; o < MAX_LAG; o++) begin
          lane_partner[INDEX] = lane_partner[INDEX] | ({OUT_W{lag_select_q[c][o]}} & candidate[o]);
        end
      end

      // Taper weight of the window that runs this lane. The window gives the weight of
      // the beat at the tap, and the lane registers it with the sample at the take.
      always_comb begin
        weight   = '0;
        step_end = 1'b0;
        for (int w = 0; w < 2; w++) begin
          now_select[w] = 1'(w) == control && !window_late[w][k];
          prev_select[w] = 1'(w) == control && window_late[w][k];
          weight = weight | ({WEIGHT_W{now_select[w]}} & window_weight_now[w]) |
              ({WEIGHT_W{prev_select[w]}} & window_weight_prev[w]);
          step_end = step_end | (now_select[w] & window_step_end_now[w]) |
              (prev_select[w] & window_step_end_prev[w]);
        end
      end

      rsl_stats_lane #(
          .SAMPLE_W     (OUT_W),
          .WEIGHT_W     (WEIGHT_W),
          .SQ_W         (SQ_W),
          .ADJ_W        (ADJ_W),
          .SUM_W        (SUM_W),
          .RAMP_W       (RAMP_W),
          .OVR_W        (OVR_W),
          .PARTNER_DELAY(PARTNER_DELAY)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .qual_mode    (qual_mode),
          .adjacent_mode(adjacent_mode),
          .partner_mode (bandwidth_mode),
          .take         (lane_take[INDEX]),
          .flush        (abandon),
          .sample       (hold_sample_q[c][k]),
          .follower     (follower),
          .successor    (tap_sample[c][k]),
          .partner      (lane_partner[INDEX]),
          .overrange    (hold_ovr_q[c][k]),
          .weight       (weight),
          .step_end     (step_end),
          .clear        (lane_clear[INDEX]),
          .acc_sq       (lane_sq[INDEX]),
          .acc_adj      (lane_adj[INDEX]),
          .acc_sum      (lane_sum[INDEX]),
          .acc_ramp     (lane_ramp[INDEX]),
          .acc_ovr      (lane_ovr[INDEX]),
          .acc_update   (lane_update[INDEX]),
          .square_update(lane_square_update[INDEX]),
          .square_active(lane_square_active[INDEX]),
          .active       (lane_active[INDEX])
      );
    end
  end

  // Drift test, started in the cycle done rises after a squares window
  assign drift_start = drain_end && stats.enable && kind_q == KIND_SQUARES;

  rsl_stats_drift #(
      .NUM_LANES(NUM_LANES),
      .SUM_W    (SUM_W),
      .RAMP_W   (RAMP_W),
      .SQ_W     (SQ_W)
  ) u_drift (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (drift_start),
      .pair_mode      (pair_q),
      .window_log2_m10(window_log2_m10_q),
      .lane_sum       (lane_sum),
      .lane_ramp      (lane_ramp),
      .lane_sq        (lane_sq),
      .busy           (stats.drift_busy),
      .drift          (stats.drift)
  );

  // Result read, sub-ADC first and then the quantity's extension
  assign read_sq  = lane_sq[stats.read_subadc];
  assign read_adj = lane_adj[stats.read_subadc];
  assign read_sum = lane_sum[stats.read_subadc];
  assign read_ovr = lane_ovr[stats.read_subadc];

  always_comb begin
    unique case (stats.read_quantity)
      stats.QUANTITY_SUM, stats.QUANTITY_PS: read_value = RESULT_W'($signed(read_sum));
      stats.QUANTITY_SQ: read_value = RESULT_W'($signed(read_sq[PRODUCT_VALUE_W-1:0]));
      stats.QUANTITY_ADJ, stats.QUANTITY_ALT:
      read_value = RESULT_W'($signed(read_adj[PRODUCT_VALUE_W-1:0]));
      stats.QUANTITY_DSQ: read_value = RESULT_W'(read_sq);
      stats.QUANTITY_SSQ: read_value = RESULT_W'(read_adj);
      stats.QUANTITY_OVR: read_value = RESULT_W'(read_ovr);
      default: read_value = '0;
    endcase
  end

  always_ff @(posedge clk) begin
    if (stats.read_en) begin
      read_data_q <= read_value;
    end
  end

  assign stats.read_data = read_data_q;

endmodule
