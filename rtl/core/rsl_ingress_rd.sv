// Ingress read side, core clock domain.
// Runs the flush handshake with the write side, holds the buffer until it is
// released (by the FSM in aligned mode, by itself at half depth in free mode)
// and then pops one word per cycle onto the beat interface. It keeps the
// sample index and frame position of the data and flags slips. F reaches the
// write side as an acknowledged offer, and each frame is checked with the F
// its first marker was placed with.
module rsl_ingress_rd
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned WORD_W = NUM_LANES * (SAMPLE_W + 1) + 7
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    // Alignment FSM, this channel
    input  logic                                   align_mode,
    input  logic                                   ch_enable,
    input  logic                                   flush,
    input  logic                                   restart_arm,
    input  logic                                   start_valid,
    input  logic                                   release_pulse,
    input  logic                                   aligned,
    input  logic                                   ramp_en,
    input  logic [      FRAME_W-1:0]               frame_len_m1,
    input  logic [     MFRAME_W-1:0]               mframe_len_m1,
    // Write-side flops, synchronized here
    input  logic [     EB_PTR_W-1:0]               wr_gray,
    input  logic                                   wr_running_raw,
    input  logic                                   wr_flush_ack_raw,
    input  logic                                   wr_restarted_raw,
    input  logic                                   wr_writing_raw,
    input  logic                                   wr_late_raw,
    input  logic                                   wr_overflow_toggle_raw,
    input  logic                                   take_epoch_raw,
    // Core flops that cross to the write side
    output logic                                   flush_req,
    output logic                                   align_mode_req,
    output logic                                   ramp_en_req,
    output logic                                   restart_arm_req,
    output logic                                   start_valid_req,
    output logic [     EB_PTR_W-1:0]               rd_gray,
    output logic [      FRAME_W-1:0]               offer_len_m1,
    output logic                                   offer_epoch,
    // Buffer read port
    output logic [     EB_PTR_W-2:0]               ram_raddr,
    input  logic [       WORD_W-1:0]               ram_rdata,
    // Status to the FSM and the skew monitor
    output logic                                   wr_running,
    output logic                                   wr_flushed,
    output logic                                   wr_restarted,
    output logic                                   wr_writing,
    output logic                                   wr_late,
    output logic                                   rd_released,
    output logic                                   rd_aligned,
    output logic                                   rd_head_first,
    output logic [        OCC_W-1:0]               rd_occupancy,
    output logic                                   rd_mark_pop,
    output logic [OCC_SAMPLES_W-1:0]               rd_occ_samples,
    output logic                                   evt_slip,
    output logic                                   evt_overflow,
    output logic                                   evt_underflow,
    output logic                                   evt_lost,
    // Beat out
    output logic                                   beat_valid,
    output logic [    NUM_LANES-1:0][SAMPLE_W-1:0] beat_sample,
    output logic [    NUM_LANES-1:0]               beat_ovr,
    output logic                                   beat_mark,
    output logic [              2:0]               beat_mark_lane,
    output logic                                   beat_first,
    output logic                                   beat_ramp,
    output logic [      INDEX_W-1:0]               beat_index,
    output logic                                   beat_mframe_end,
    output logic                                   beat_aligned,
    // For the checker
    output logic                                   rd_pop,
    output logic                                   rd_release_now,
    output logic                                   rd_equalize,
    output logic                                   rd_offer_acked,
    output logic                                   rd_flushing,
    output logic                                   rd_streaming,
    output logic                                   rd_mark_epoch_new,
    output logic                                   rd_epoch,
    output logic [      FRAME_W+1:0]               rd_offer_step,
    output logic [      FRAME_W+1:0]               rd_step
);

  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam int unsigned MARK_W = FRAME_W + 2;
  localparam int unsigned INDEX_CALC_W = INDEX_W + 1;
  localparam int unsigned OVR_LSB = NUM_LANES * SAMPLE_W;
  localparam int unsigned LANE_LSB = NUM_LANES * (SAMPLE_W + 1);
  localparam int unsigned MARK_BIT = LANE_LSB + 3;
  localparam int unsigned FIRST_BIT = LANE_LSB + 4;
  localparam int unsigned RAMP_BIT = LANE_LSB + 5;
  localparam int unsigned EPOCH_BIT = LANE_LSB + 6;
  localparam logic [OCC_W-1:0] FREE_RELEASE_WORDS = OCC_W'(EB_DEPTH / 2);
  localparam logic [OCC_W-1:0] FULL_WORDS = OCC_W'(EB_DEPTH);
  localparam int unsigned SETTLE_CYCLES = 2;
  // A flush raised again before the previous acknowledge has fallen cannot
  // trust that acknowledge, so it waits until the write side has seen the new
  // request (three ADC cycles at most) and its pointer has crossed (three core
  // cycles) before it takes the write pointer.
  localparam int unsigned STALE_SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(STALE_SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    RD_FLUSH   = 3'd0,
    RD_DRAINED = 3'd1,
    RD_RESUME  = 3'd2,
    RD_WAIT    = 3'd3,
    RD_RUN     = 3'd4
  } rd_state_e;

  // Crossings from the write side
  logic [EB_PTR_W-1:0] wr_gray_sync;
  logic                running_sync;
  logic                flush_ack_sync;
  logic                overflow_toggle_sync;
  logic                take_epoch_sync;

  rsl_sync #(
      .WIDTH(EB_PTR_W)
  ) u_sync_wr_ptr (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (wr_gray),
      .q    (wr_gray_sync)
  );

  rsl_sync #(
      .WIDTH(6)
  ) u_sync_status (
      .clk(clk),
      .rst_n(rst_n),
      .d({
        wr_running_raw,
        wr_flush_ack_raw,
        wr_restarted_raw,
        wr_writing_raw,
        wr_late_raw,
        wr_overflow_toggle_raw
      }),
      .q({running_sync, flush_ack_sync, wr_restarted, wr_writing, wr_late, overflow_toggle_sync})
  );

  rsl_sync #(
      .WIDTH(1)
  ) u_sync_take (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (take_epoch_raw),
      .q    (take_epoch_sync)
  );

  assign wr_running = running_sync;

  // Occupancy
  logic [EB_PTR_W-1:0] wr_ptr_bin;
  logic [EB_PTR_W-1:0] rd_ptr_q;
  logic [   OCC_W-1:0] occupancy;

  always_comb begin
    wr_ptr_bin[EB_PTR_W-1] = wr_gray_sync[EB_PTR_W-1];
    for (int bit_index = EB_PTR_W - 2; bit_index >= 0; bit_index--) begin
      wr_ptr_bin[bit_index] = wr_ptr_bin[bit_index+1] ^ wr_gray_sync[bit_index];
    end
  end

  assign occupancy = OCC_W'(wr_ptr_bin - rd_ptr_q);
  assign rd_occupancy = occupancy;
  assign ram_raddr = rd_ptr_q[EB_PTR_W-2:0];

  // Mode. After an underflow or a lost write side the channel runs free until
  // the FSM flushes it again, because no release pulse will come for it.
  logic free_latch_q;
  logic mode_aligned;
  logic release_aligned_q;

  assign mode_aligned = align_mode && ch_enable && !free_latch_q;

  // Handshake and release
  rd_state_e                state_q;
  logic      [SETTLE_W-1:0] settle_q;
  logic      [SETTLE_W-1:0] settle_target;
  logic                     stale_ack_q;
  logic                     running_q;
  logic                     lost;
  logic                     want_flush;
  logic                     release_free;
  logic                     release_aligned;
  logic                     underflow;
  logic                     pop;

  assign lost = running_q && !running_sync;
  assign want_flush = flush || !running_sync;
  assign release_free = !mode_aligned && (occupancy >= FREE_RELEASE_WORDS) &&
      (occupancy <= FULL_WORDS);
  assign release_aligned = mode_aligned && release_pulse;
  assign rd_release_now = (state_q == RD_WAIT) && !want_flush && (release_free || release_aligned);
  assign underflow = ((state_q == RD_RUN) || rd_release_now) && !want_flush && (occupancy == '0);
  assign pop = ((state_q == RD_RUN) || rd_release_now) && !want_flush &&
      (occupancy != '0) && (occupancy <= FULL_WORDS);
  assign rd_pop = pop;
  assign settle_target = stale_ack_q ? SETTLE_W'(STALE_SETTLE_CYCLES) : SETTLE_W'(SETTLE_CYCLES);
  assign rd_equalize = (state_q == RD_DRAINED) ||
      ((state_q == RD_FLUSH) && flush_ack_sync && (settle_q == settle_target));

  // Frame length offer. F crosses only as offer_len_m1, which a running
  // channel holds still until the write side has returned the toggle and a
  // marker of the offer has been popped, so the epoch bit of a buffered marker
  // names either the frames we check or the offer. While we flush, the write
  // side takes the offer every cycle and its words are thrown away, so we
  // offer and follow the offer without waiting for the toggle. The flush
  // falls at least a cycle after the last offer, which leaves the write side
  // a stable bus for its last take. Waiting for the toggle there would hold
  // the first word after an ADC reset, whose write side returns the toggle
  // from reset. Nothing is offered in RD_RESUME, because the write side may
  // still be taking the offer every cycle of its flush.
  logic                     offer_acked;
  logic                     offer_settled;
  logic                     offer_new;
  logic                     flushing;
  logic                     mark_epoch_new;
  logic signed [MARK_W-1:0] offer_step_q;
  logic signed [MARK_W-1:0] rd_step_q;
  logic                     rd_epoch_q;

  assign flushing = state_q inside {RD_FLUSH, RD_DRAINED};
  assign offer_acked = take_epoch_sync == offer_epoch;
  assign offer_settled = frame_len_m1 == offer_len_m1;
  assign offer_new = !offer_settled && (flushing ||
      ((state_q inside {RD_WAIT, RD_RUN}) && offer_acked && (rd_epoch_q == offer_epoch)));
  assign mark_epoch_new = pop && ram_rdata[MARK_BIT] && (ram_rdata[EPOCH_BIT] != rd_epoch_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      offer_len_m1 <= frame_len_m1;
      offer_epoch  <= 1'b0;
      offer_step_q <= MARK_W'(frame_len_m1) + MARK_W'(1) - MARK_W'(NUM_LANES);
      rd_epoch_q   <= 1'b0;
      rd_step_q    <= MARK_W'(frame_len_m1) + MARK_W'(1) - MARK_W'(NUM_LANES);
    end else begin
      if (offer_new) begin
        offer_len_m1 <= frame_len_m1;
        offer_epoch  <= !offer_epoch;
        offer_step_q <= MARK_W'(frame_len_m1) + MARK_W'(1) - MARK_W'(NUM_LANES);
      end

      // A flushed buffer holds no marker, so we follow the offer at once. The
      // first markers after the flush can still carry the epoch before the
      // offer, because the toggle crosses later than the bus, and they switch
      // us to the same step again.
      if (flushing) begin
        rd_epoch_q <= offer_epoch;
        rd_step_q  <= offer_step_q;
      end else if (mark_epoch_new) begin
        rd_epoch_q <= !rd_epoch_q;
        rd_step_q  <= offer_step_q;
      end
    end
  end

  assign rd_offer_acked = offer_acked;
  assign rd_flushing = flushing;
  assign rd_streaming = state_q inside {RD_WAIT, RD_RUN};
  assign rd_mark_epoch_new = mark_epoch_new;
  assign rd_epoch = rd_epoch_q;
  assign rd_offer_step = offer_step_q;
  assign rd_step = rd_step_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= RD_FLUSH;
      settle_q          <= '0;
      stale_ack_q       <= 1'b0;
      rd_ptr_q          <= '0;
      running_q         <= 1'b0;
      free_latch_q      <= 1'b0;
      release_aligned_q <= 1'b0;
    end else begin
      running_q <= running_sync;

      // Only a release by the FSM ties the index to the reference. A channel
      // left out of CH_ENABLE, or latched free, releases itself.
      if (rd_release_now) begin
        release_aligned_q <= release_aligned;
      end else if (state_q != RD_RUN) begin
        release_aligned_q <= 1'b0;
      end

      if (flush || !align_mode) begin
        free_latch_q <= 1'b0;
      end else if (lost || underflow) begin
        free_latch_q <= 1'b1;
      end

      if (rd_equalize) begin
        rd_ptr_q <= wr_ptr_bin;
      end else if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end

      unique case (state_q)
        RD_FLUSH: begin
          // Wait for the stop acknowledge, then let the pointer crossing settle
          if (!flush_ack_sync && !stale_ack_q) begin
            settle_q <= '0;
          end else if (settle_q != settle_target) begin
            settle_q <= settle_q + 1'b1;
          end else if (flush_ack_sync) begin
            state_q <= RD_DRAINED;
          end
        end
        RD_DRAINED: begin
          if (!want_flush && offer_settled) begin
            state_q <= RD_RESUME;
          end
        end
        RD_RESUME: begin
          if (!running_sync) begin
            state_q <= RD_FLUSH;
            stale_ack_q <= flush_ack_sync;
          end else if (!flush_ack_sync) begin
            state_q <= RD_WAIT;
          end
        end
        RD_WAIT: begin
          if (want_flush || underflow) begin
            state_q <= RD_FLUSH;
          end else if (rd_release_now) begin
            state_q <= RD_RUN;
          end
        end
        RD_RUN: begin
          if (want_flush || underflow) begin
            state_q <= RD_FLUSH;
          end
        end
        default: begin
          state_q <= RD_FLUSH;
        end
      endcase

      if (state_q != RD_FLUSH) begin
        settle_q <= '0;
      end

      if (state_q == RD_DRAINED) begin
        stale_ack_q <= 1'b0;
      end
    end
  end

  // Head-word tag, registered to keep the read mux out of the FSM. A word is
  // in the buffer before the occupancy counts it, so the copy is exact while
  // the occupancy is not zero. The word after a popped one is never tagged.
  logic head_first_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_first_q <= 1'b0;
    end else begin
      head_first_q <= ram_rdata[FIRST_BIT] && !pop;
    end
  end

  assign rd_head_first = head_first_q;

  assign rd_released = (state_q == RD_RUN);
  assign rd_aligned = rd_released && release_aligned_q && mode_aligned;
  assign wr_flushed = (state_q == RD_DRAINED) && flush && offer_settled;

  // Flops toward the write side
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_req       <= 1'b1;
      align_mode_req  <= 1'b0;
      ramp_en_req     <= 1'b0;
      restart_arm_req <= 1'b0;
      start_valid_req <= 1'b0;
      rd_gray         <= '0;
    end else begin
      // Requests rise in any flushing state and fall only once drained
      flush_req       <= (state_q == RD_FLUSH) ||
          ((state_q == RD_DRAINED) && (want_flush || !offer_settled)) ||
          ((state_q inside {RD_WAIT, RD_RUN}) && (want_flush || underflow)) ||
          ((state_q == RD_RESUME) && !running_sync);
      align_mode_req <= mode_aligned;
      ramp_en_req <= ramp_en;
      restart_arm_req <= restart_arm;
      start_valid_req <= start_valid;
      if (rd_equalize) begin
        rd_gray <= wr_ptr_bin ^ (wr_ptr_bin >> 1);
      end else if (pop) begin
        rd_gray <= (rd_ptr_q + 1'b1) ^ ((rd_ptr_q + 1'b1) >> 1);
      end
    end
  end

  // Quasi-static arithmetic constants
  logic        [     INDEX_W-1:0] index_wrap_step_q;
  logic signed [INDEX_CALC_W-1:0] index_ahead_step_q;
  logic signed [INDEX_CALC_W-1:0] index_ahead_wrap_step_q;
  logic        [   NUM_LANES-1:0] load_wrap_q;
  logic        [INDEX_CALC_W-1:0] mframe_len;
  logic                           index_wrap_q;
  logic                           take_mframe_len;

  assign mframe_len = INDEX_CALC_W'(mframe_len_m1) + 1'b1;

  // A channel that no request flushes can see P change under a running index.
  // Its index steps keep the old P until the pop that wraps the index, so the
  // index finishes that multiframe and counts modulo the new P from 0 on.
  assign take_mframe_len = (state_q != RD_RUN) || (pop && index_wrap_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      index_wrap_step_q       <= '0;
      index_ahead_step_q      <= '0;
      index_ahead_wrap_step_q <= '0;
      load_wrap_q             <= '0;
    end else begin
      if (take_mframe_len) begin
        index_wrap_step_q <= INDEX_W'(NUM_LANES) - INDEX_W'(mframe_len);
        index_ahead_step_q <= INDEX_CALC_W'(2 * NUM_LANES) - mframe_len;
        index_ahead_wrap_step_q <= INDEX_CALC_W'(2 * NUM_LANES) - (mframe_len << 1);
      end
      // Wrap at the first pop after a load, per head lane
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane == 0) begin
          load_wrap_q[lane] <= INDEX_CALC_W'(NUM_LANES) >= mframe_len;
        end else begin
          load_wrap_q[lane] <= INDEX_CALC_W'({
            mframe_len_m1[MFRAME_W-1:LANE_BITS], LANE_BITS'(NUM_LANES - lane)
          }) + INDEX_CALC_W'(NUM_LANES) >= mframe_len;
        end
      end
    end
  end

  // Beat index. The wrap of each pop is decided one pop ahead, so the sums go
  // straight into the index flop through a 2:1 mux.
  logic [   LANE_BITS-1:0] head_lane;
  logic [     INDEX_W-1:0] index_load;
  logic                    load_wrap;
  logic [     INDEX_W-1:0] index_plus;
  logic [     INDEX_W-1:0] index_wrapped;
  logic [INDEX_CALC_W-1:0] index_ahead;
  logic [INDEX_CALC_W-1:0] index_ahead_wrapped;
  logic                    head_q;

  // P is a multiple of L, so P - lane is (P/L - 1) in the upper bits and
  // L - lane in the lane bits, with no adder.
  assign head_lane = ram_rdata[LANE_LSB+:LANE_BITS];
  always_comb begin
    if (!ram_rdata[MARK_BIT] || (head_lane == '0)) begin
      index_load = '0;
      load_wrap  = load_wrap_q[0];
    end else begin
      index_load = INDEX_W'({
        mframe_len_m1[MFRAME_W-1:LANE_BITS], LANE_BITS'(NUM_LANES - 32'(head_lane))
      });
      load_wrap = load_wrap_q[head_lane];
    end
  end

  assign index_plus = beat_index + INDEX_W'(NUM_LANES);
  assign index_wrapped = beat_index + index_wrap_step_q;
  assign index_ahead = INDEX_CALC_W'(beat_index) + index_ahead_step_q;
  assign index_ahead_wrapped = INDEX_CALC_W'(beat_index) + index_ahead_wrap_step_q;
  assign beat_mframe_end = index_wrap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      beat_valid   <= 1'b0;
      beat_index   <= '0;
      index_wrap_q <= 1'b0;
      head_q       <= 1'b0;
    end else begin
      beat_valid <= pop;
      if (pop) begin
        head_q <= rd_release_now;
        if (rd_release_now) begin
          beat_index   <= index_load;
          index_wrap_q <= load_wrap;
        end else if (index_wrap_q) begin
          beat_index   <= index_wrapped;
          index_wrap_q <= !index_ahead_wrapped[INDEX_CALC_W-1];
        end else begin
          beat_index   <= index_plus;
          index_wrap_q <= !index_ahead[INDEX_CALC_W-1];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        beat_sample[lane] <= ram_rdata[lane*SAMPLE_W+:SAMPLE_W];
        beat_ovr[lane]    <= ram_rdata[OVR_LSB+lane];
      end
      beat_mark      <= ram_rdata[MARK_BIT];
      beat_mark_lane <= ram_rdata[LANE_LSB+:3];
      beat_first     <= ram_rdata[FIRST_BIT];
      beat_ramp      <= ram_rdata[RAMP_BIT];
      beat_aligned   <= aligned && (rd_release_now ? release_aligned : rd_aligned);
    end
  end

  // Occupancy at marker pops, for the skew monitor
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_mark_pop    <= 1'b0;
      rd_occ_samples <= '0;
    end else begin
      rd_mark_pop <= pop && ram_rdata[MARK_BIT];
      if (pop && ram_rdata[MARK_BIT]) begin
        rd_occ_samples <= OCC_SAMPLES_W'(occupancy) << LANE_BITS;
      end
    end
  end

  // Frame check on the registered beat. After a mismatch we follow the marker
  // that arrived, so one disturbance gives one slip.
  logic signed [MARK_W-1:0] expect_q;
  logic signed [MARK_W-1:0] expect_minus;
  logic                     expect_due;
  logic                     slip;

  assign expect_minus = expect_q - MARK_W'(NUM_LANES);
  assign expect_due = expect_minus < 0;
  assign slip = beat_valid && !head_q &&
      ((expect_due != beat_mark) ||
       (beat_mark && (3'(expect_q[LANE_BITS-1:0]) != beat_mark_lane)));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_q <= '0;
      evt_slip <= 1'b0;
    end else begin
      evt_slip <= slip;
      if (beat_valid) begin
        if (beat_mark || head_q) begin
          expect_q <= MARK_W'(beat_mark ? beat_mark_lane : 3'd0) + rd_step_q;
        end else if (expect_due) begin
          expect_q <= expect_q + rd_step_q;
        end else begin
          expect_q <= expect_minus;
        end
      end
    end
  end

  // Events. Overflow toggles are taken one cycle late and only while the
  // write side runs, so the toggle flop clearing in an ADC reset is not
  // mistaken for an overflow.
  logic overflow_toggle_q;
  logic overflow_toggle_qq;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      overflow_toggle_q  <= 1'b0;
      overflow_toggle_qq <= 1'b0;
      evt_overflow       <= 1'b0;
      evt_underflow      <= 1'b0;
      evt_lost           <= 1'b0;
    end else begin
      overflow_toggle_q <= overflow_toggle_sync;
      overflow_toggle_qq <= overflow_toggle_q;
      evt_overflow       <= (overflow_toggle_q != overflow_toggle_qq) && running_sync && running_q &&
          (state_q inside {RD_WAIT, RD_RUN});
      evt_underflow <= underflow;
      evt_lost <= lost;
    end
  end

endmodule
