// Ingress write side, ADC clock domain.
// Registers each ADC word, stamps frame markers with the F taken from the read
// side's offer, the first-word tag and the ramp pattern, and writes it into the
// elastic buffer behind a Gray pointer.
// In aligned mode it counts words from the restart word and starts writing
// only at the word that holds the start point given by the alignment FSM.
module rsl_ingress_wr
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned WORD_W = NUM_LANES * (SAMPLE_W + 1) + 7
) (
    input  logic                               adc_clk,
    input  logic                               adc_rst_n,
    input  logic                               adc_valid,
    input  logic [NUM_LANES-1:0][SAMPLE_W-1:0] adc_data,
    input  logic [NUM_LANES-1:0]               adc_ovr,
    // Core-domain flops, synchronized here
    input  logic                               flush_req,
    input  logic                               align_mode,
    input  logic                               ramp_en,
    input  logic                               restart_arm,
    input  logic                               start_valid,
    input  logic [ EB_PTR_W-1:0]               rd_gray,
    input  logic                               offer_epoch,
    // Quasi-static, qualified by start_valid or by the offer toggle
    input  logic [  START_W-1:0]               start_point,
    input  logic [  FRAME_W-1:0]               offer_len_m1,
    // Buffer write port
    output logic                               ram_we,
    output logic [ EB_PTR_W-2:0]               ram_waddr,
    output logic [   WORD_W-1:0]               ram_wdata,
    // Status flops, synchronized by the read side
    output logic [ EB_PTR_W-1:0]               wr_gray,
    output logic                               running,
    output logic                               flush_ack,
    output logic                               restarted,
    output logic                               writing,
    output logic                               late,
    output logic                               overflow_toggle,
    output logic                               take_epoch,
    // For the checker
    output logic                               wr_full,
    output logic                               wr_flushed,
    output logic [  FRAME_W+1:0]               take_step
);

  localparam int unsigned LANE_BITS = $clog2(NUM_LANES);
  localparam int unsigned WORD_INDEX_W = START_W - LANE_BITS;
  localparam int unsigned MARK_W = FRAME_W + 2;
  localparam int unsigned OVR_LSB = NUM_LANES * SAMPLE_W;
  localparam int unsigned LANE_LSB = NUM_LANES * (SAMPLE_W + 1);
  localparam int unsigned MARK_BIT = LANE_LSB + 3;
  localparam int unsigned FIRST_BIT = LANE_LSB + 4;
  localparam int unsigned RAMP_BIT = LANE_LSB + 5;
  localparam int unsigned EPOCH_BIT = LANE_LSB + 6;

  typedef enum logic [1:0] {
    WR_FLUSHED    = 2'd0,
    WR_WAIT_START = 2'd1,
    WR_LATE       = 2'd2,
    WR_WRITE      = 2'd3
  } wr_state_e;

  // Crossings from the core
  logic flush_sync;
  logic align_mode_sync;
  logic ramp_en_sync;
  logic restart_arm_sync;
  logic start_valid_sync;
  logic offer_epoch_sync;
  logic [EB_PTR_W-1:0] rd_gray_sync;

  // The flush request resets to 1 so that the write side stays stopped until
  // the core side has seen it and released it.
  rsl_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_sync_flush (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (flush_req),
      .q    (flush_sync)
  );

  rsl_sync #(
      .WIDTH(4)
  ) u_sync_ctrl (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    ({align_mode, ramp_en, restart_arm, start_valid}),
      .q    ({align_mode_sync, ramp_en_sync, restart_arm_sync, start_valid_sync})
  );

  rsl_sync #(
      .WIDTH(1)
  ) u_sync_offer (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (offer_epoch),
      .q    (offer_epoch_sync)
  );

  rsl_sync #(
      .WIDTH(EB_PTR_W)
  ) u_sync_rd_ptr (
      .clk  (adc_clk),
      .rst_n(adc_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_sync)
  );

  // Input register
  logic                               valid_q;
  logic [NUM_LANES-1:0][SAMPLE_W-1:0] data_q;
  logic [NUM_LANES-1:0]               ovr_q;

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      valid_q <= 1'b0;
    end else begin
      valid_q <= adc_valid;
    end
  end

  always_ff @(posedge adc_clk) begin
    data_q <= adc_data;
    ovr_q  <= adc_ovr;
  end

  // Buffer level seen from the write side. Full is compared in Gray code,
  // which needs no decode of the synchronized read pointer.
  logic [EB_PTR_W-1:0] wr_ptr_q;

  assign wr_full = wr_gray == {~rd_gray_sync[EB_PTR_W-1-:2], rd_gray_sync[EB_PTR_W-3:0]};

  // Frame length offer. The offered F holds still until we return the toggle,
  // so we sample it only when the synchronized toggle moves, into a step flop
  // that keeps the crossing path to one adder and the marker arithmetic
  // flop-fed. Each marker is placed with the step and epoch of its own cycle.
  logic signed [MARK_W-1:0] take_step_q;
  logic                     take_epoch_q;
  logic                     take_offer;

  // While flushed we take the offer every cycle, so a reset on either side
  // leaves no stale F. A sample caught mid-change is never used, because the
  // read side holds the flush until the offer comes back and offers nothing
  // new before the write side has left the flush.
  assign take_offer = flush_sync || (offer_epoch_sync != take_epoch_q);

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      take_epoch_q <= 1'b0;
    end else if (take_offer) begin
      take_epoch_q <= offer_epoch_sync;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (take_offer) begin
      take_step_q <= MARK_W'(offer_len_m1) + MARK_W'(1) - MARK_W'(NUM_LANES);
    end
  end

  assign take_epoch = take_epoch_q;
  assign take_step  = take_step_q;

  // Frame and start-point arithmetic
  logic signed [MARK_W-1:0] next_mark_q;
  logic signed [MARK_W-1:0] next_mark_minus;
  logic signed [MARK_W-1:0] next_mark_wrap;
  logic                     mark_due;

  assign next_mark_minus = next_mark_q - MARK_W'(NUM_LANES);
  assign next_mark_wrap = next_mark_q + take_step_q;
  assign mark_due = next_mark_minus < 0;

  // Restart tracking. It runs through a flush because the FSM flushes in the
  // cycle of the request, and the gap and restart word can arrive before the
  // flush handshake is over. It follows the arm alone, not the aligned mode,
  // because a channel that was lost stays in free mode until that flush.
  // The FSM arms us well ahead of the request, so we wait for a valid word
  // first: a gap still running at the arm belongs to an earlier request or
  // to our own reset, and only the next one counts.
  typedef enum logic [1:0] {
    RESTART_IDLE  = 2'd0,
    RESTART_ARMED = 2'd1,
    RESTART_GAP   = 2'd2,
    RESTART_COUNT = 2'd3
  } restart_state_e;

  restart_state_e                    restart_q;
  restart_state_e                    restart_next;
  logic           [WORD_INDEX_W-1:0] word_index_q;
  logic           [WORD_INDEX_W-1:0] word_index_next;

  always_comb begin
    restart_next    = restart_q;
    word_index_next = word_index_q;
    if (!restart_arm_sync) begin
      restart_next    = RESTART_IDLE;
      word_index_next = '0;
    end else begin
      unique case (restart_q)
        RESTART_IDLE, RESTART_ARMED: begin
          restart_next = valid_q ? RESTART_GAP : RESTART_ARMED;
        end
        RESTART_GAP: begin
          if (!valid_q) begin
            restart_next    = RESTART_COUNT;
            word_index_next = '0;
          end
        end
        RESTART_COUNT: begin
          if (valid_q) begin
            word_index_next = word_index_q + 1'b1;
          end
        end
      endcase
    end
  end

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      restart_q    <= RESTART_IDLE;
      word_index_q <= '0;
      restarted    <= 1'b0;
    end else begin
      restart_q <= restart_next;
      word_index_q <= word_index_next;
      restarted    <= align_mode_sync && restart_arm_sync &&
          (restarted || ((restart_q == RESTART_COUNT) && valid_q));
    end
  end

  // Start point hand-over. The start word is compared with the word count
  // one word early, so the write enable sees only a flop.
  logic [WORD_INDEX_W-1:0] start_word_q;
  logic [WORD_INDEX_W-1:0] start_word_next;
  logic [   LANE_BITS-1:0] start_lane_q;
  logic                    start_taken_q;
  logic                    start_taken_next;
  logic                    start_match_q;
  logic                    counting;
  logic                    start_hit;
  logic                    start_hit_next;
  logic                    start_passed;

  assign start_taken_next = align_mode_sync && start_valid_sync;
  assign start_word_next = start_taken_q ? start_word_q : start_point[START_W-1:LANE_BITS];
  assign start_hit_next   = start_taken_next && (restart_next == RESTART_COUNT) &&
      (word_index_next == start_word_next);

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      start_taken_q <= 1'b0;
      start_match_q <= 1'b0;
    end else begin
      start_taken_q <= start_taken_next;
      start_match_q <= word_index_next == start_word_next;
    end
  end

  always_ff @(posedge adc_clk) begin
    if (!start_taken_q) begin
      start_word_q <= start_point[START_W-1:LANE_BITS];
      start_lane_q <= start_point[LANE_BITS-1:0];
    end
  end

  assign counting = start_taken_q && (restart_q == RESTART_COUNT);
  assign start_hit = counting && start_match_q;
  assign start_passed = counting && (word_index_q > start_word_q);

  // Write sequencing
  wr_state_e                state_q;
  wr_state_e                state_next;
  logic                     first_q;
  logic                     first_next;
  logic signed [MARK_W-1:0] next_mark_next;
  logic                     late_next;
  logic                     start_now;
  logic                     free_now;
  logic                     free_start;

  assign free_now   = !align_mode_sync && (state_q inside {WR_WAIT_START, WR_LATE});
  assign free_start = (state_q == WR_FLUSHED) && !align_mode_sync;
  assign start_now  = (state_q == WR_WAIT_START) && align_mode_sync && valid_q && start_hit;

  always_comb begin
    state_next     = state_q;
    first_next     = first_q;
    next_mark_next = next_mark_q;
    late_next      = late;
    if (flush_sync) begin
      state_next     = WR_FLUSHED;
      first_next     = 1'b0;
      next_mark_next = '0;
      late_next      = 1'b0;
    end else if (free_now) begin
      state_next     = WR_WRITE;
      first_next     = 1'b1;
      next_mark_next = '0;
      late_next      = 1'b0;
    end else begin
      unique case (state_q)
        WR_FLUSHED: begin
          if (align_mode_sync) begin
            state_next = WR_WAIT_START;
          end else begin
            state_next     = WR_WRITE;
            first_next     = !valid_q;
            next_mark_next = valid_q ? next_mark_wrap : '0;
          end
        end
        WR_WAIT_START: begin
          if (start_now) begin
            state_next     = WR_WRITE;
            next_mark_next = MARK_W'(start_lane_q) + take_step_q;
          end else if (start_passed) begin
            state_next = WR_LATE;
            late_next  = 1'b1;
          end
        end
        WR_LATE: begin
        end
        WR_WRITE: begin
          if (valid_q) begin
            first_next     = 1'b0;
            next_mark_next = mark_due ? next_mark_wrap : next_mark_minus;
          end
        end
        default: begin
          state_next = WR_FLUSHED;
        end
      endcase
    end
  end

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      state_q     <= WR_FLUSHED;
      first_q     <= 1'b0;
      next_mark_q <= '0;
      late        <= 1'b0;
    end else begin
      state_q     <= state_next;
      first_q     <= first_next;
      next_mark_q <= next_mark_next;
      late        <= late_next;
    end
  end

  // Write enables for the next word, one per mode. Only the synchronized
  // flush, mode and read pointer are left for the write cycle, because their
  // next values are not safe to look at.
  logic write_free_q;
  logic write_aligned_q;
  logic accept;

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      write_free_q    <= 1'b0;
      write_aligned_q <= 1'b0;
    end else begin
      write_free_q <= adc_valid && (state_next inside {WR_FLUSHED, WR_WRITE});
      write_aligned_q <= adc_valid && ((state_next == WR_WRITE) ||
          ((state_next == WR_WAIT_START) && start_hit_next));
    end
  end

  assign accept = !flush_sync && (align_mode_sync ? write_aligned_q : write_free_q);

  // Ramp pattern, counted over every valid word since the last reset or flush
  logic [SAMPLE_W-1:0] ramp_base_q;

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n || flush_sync) begin
      ramp_base_q <= '0;
    end else if (valid_q) begin
      ramp_base_q <= ramp_base_q + SAMPLE_W'(NUM_LANES);
    end
  end

  // Word assembly
  logic                 word_mark;
  logic [LANE_BITS-1:0] word_lane;
  logic [   WORD_W-1:0] word;

  always_comb begin
    if (start_now) begin
      word_mark = 1'b1;
      word_lane = start_lane_q;
    end else begin
      word_mark = mark_due;
      word_lane = next_mark_q[LANE_BITS-1:0];
    end

    word = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      word[lane*SAMPLE_W+:SAMPLE_W] = ramp_en_sync ? ramp_base_q + SAMPLE_W'(lane) : data_q[lane];
      word[OVR_LSB+lane] = ramp_en_sync ? 1'b0 : ovr_q[lane];
    end
    word[LANE_LSB+:3] = 3'(word_lane);
    word[MARK_BIT]    = word_mark;
    word[FIRST_BIT]   = first_q || start_now || free_start;
    word[RAMP_BIT]    = ramp_en_sync;
    word[EPOCH_BIT]   = take_epoch_q;
  end

  // Buffer write and pointer
  logic [EB_PTR_W-1:0] wr_ptr_next;

  assign ram_we = accept && !wr_full;
  assign ram_waddr = wr_ptr_q[EB_PTR_W-2:0];
  assign ram_wdata = word;
  assign wr_ptr_next = wr_ptr_q + EB_PTR_W'(ram_we);

  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      wr_ptr_q        <= '0;
      wr_gray         <= '0;
      overflow_toggle <= 1'b0;
      writing         <= 1'b0;
    end else begin
      wr_ptr_q <= wr_ptr_next;
      wr_gray  <= wr_ptr_next ^ (wr_ptr_next >> 1);
      if (accept && wr_full) begin
        overflow_toggle <= !overflow_toggle;
      end
      if (flush_sync) begin
        writing <= 1'b0;
      end else if (ram_we) begin
        writing <= 1'b1;
      end
    end
  end

  // Status
  always_ff @(posedge adc_clk) begin
    if (!adc_rst_n) begin
      running   <= 1'b0;
      flush_ack <= 1'b1;
    end else begin
      running   <= 1'b1;
      flush_ack <= flush_sync;
    end
  end

  assign wr_flushed = flush_sync;

endmodule
