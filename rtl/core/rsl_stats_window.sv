// Window timing of one channel, or of the pair in pair mode. After arming it waits
// for a marker beat that left the correction with no coefficient set pending, then
// feeds 2^w samples of every lane to the lanes, one beat behind the tap so that the
// following beat is at hand. Lanes below the marker lane start one beat late and
// take the taper weight of the beat before. A bandwidth window reads tail_beats more
// beats after the following one, for the partner samples, and takes nothing from
// them. A beat missing while running ends the window with missing.
module rsl_stats_window #(
    parameter int unsigned NUM_LANES = 8,
    parameter int unsigned WEIGHT_W  = 16
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 arm,
    input  logic                 abandon,
    input  logic [          3:0] window_log2_m10,
    input  logic [          1:0] tail_beats,
    input  logic                 beat_valid,
    input  logic                 beat_mark,
    input  logic [          2:0] beat_mark_lane,
    input  logic                 coef_pending,
    output logic                 start,
    output logic                 capture,
    output logic                 consume,
    output logic [NUM_LANES-1:0] take,
    output logic [NUM_LANES-1:0] late,
    output logic [ WEIGHT_W-1:0] weight_now,
    output logic [ WEIGHT_W-1:0] weight_prev,
    output logic                 step_end_now,
    output logic                 step_end_prev,
    output logic                 waiting,
    output logic                 finished,
    output logic                 missing
);

  localparam int unsigned TAPER_LOG2 = 10;
  localparam int unsigned MAX_LOG2 = 20;
  localparam int unsigned POSITION_W = MAX_LOG2 + 1;

  // The correction is five stages deep and drops pending two cycles after the
  // swap beat enters it, so pending delayed by three cycles belongs to the beat at
  // the tap. Arming waits out the five beats already in flight, which may predate
  // an offer made with the request.
  localparam int unsigned PENDING_DELAY = 3;
  localparam int unsigned ARM_CYCLES = 5;
  localparam int unsigned ARM_W = $clog2(ARM_CYCLES);

  typedef enum logic [2:0] {
    IDLE,
    ARMING,
    WAITING,
    RUNNING,
    FINISHED
  } state_e;

  state_e                     state_q;
  logic   [        ARM_W-1:0] arm_count_q;
  logic   [PENDING_DELAY-1:0] pending_q;
  logic   [              3:0] shift_q;
  logic   [   POSITION_W-1:0] position_q;
  logic   [   POSITION_W-1:0] length_q;
  logic   [   POSITION_W-1:0] end_q;
  logic   [   POSITION_W-1:0] last_q;
  logic   [    NUM_LANES-1:0] late_q;
  logic                       tail_q;
  logic                       first_beat;
  logic                       extra_beat;
  logic                       last_beat;
  logic   [   TAPER_LOG2-1:0] taper_index;
  logic   [   TAPER_LOG2-1:0] next_index_q;
  logic   [   TAPER_LOG2-2:0] taper_address;
  logic   [   POSITION_W-1:0] start_length;

  // Pending as seen by the beat at the tap
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= {pending_q[PENDING_DELAY-2:0], coef_pending};
    end
  end

  assign start = state_q == WAITING && !abandon && beat_valid && beat_mark &&
      !pending_q[PENDING_DELAY-1];
  assign consume = state_q == RUNNING && !abandon && beat_valid;
  assign missing = state_q == RUNNING && !beat_valid;
  assign first_beat = position_q == '0;
  assign extra_beat = position_q == length_q;
  assign last_beat = position_q == last_q;
  assign capture = start || (consume && !last_beat);
  assign start_length = POSITION_W'(1) << (TAPER_LOG2 + 32'(window_log2_m10));

  // State
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= IDLE;
      arm_count_q <= '0;
    end else if (abandon) begin
      state_q <= IDLE;
    end else begin
      unique case (state_q)
        IDLE, FINISHED: begin
          if (arm) begin
            state_q <= ARMING;
            arm_count_q <= '0;
          end
        end
        ARMING: begin
          arm_count_q <= arm_count_q + 1'b1;
          if (arm_count_q == ARM_W'(ARM_CYCLES - 1)) begin
            state_q <= WAITING;
          end
        end
        WAITING: begin
          if (start) begin
            state_q <= RUNNING;
          end
        end
        RUNNING: begin
          if (missing) begin
            state_q <= IDLE;
          end else if (consume && last_beat) begin
            state_q <= FINISHED;
          end
        end
        default: state_q <= IDLE;
      endcase
    end
  end

  // Window length and position. The length is a power of two of at least 1024, so
  // the tail is ORed in rather than added.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shift_q    <= '0;
      length_q   <= '0;
      end_q      <= '0;
      position_q <= '0;
      late_q     <= '0;
      last_q     <= '0;
      tail_q     <= 1'b0;
    end else begin
      if (arm) begin
        shift_q  <= window_log2_m10;
        length_q <= start_length;
        end_q    <= start_length | POSITION_W'(tail_beats);
      end
      if (start) begin
        position_q <= '0;
        late_q <= ~({NUM_LANES{1'b1}} << beat_mark_lane);
        last_q <= end_q - POSITION_W'(beat_mark_lane == '0);
        tail_q <= 1'b0;
      end else if (consume) begin
        position_q <= position_q + 1'b1;
        if (extra_beat) begin
          tail_q <= 1'b1;
        end
      end
    end
  end

  // A lane below the marker lane holds sample n - 1 in beat n, so it starts one
  // beat late and runs one beat past the others.
  for (genvar k = 0; k < NUM_LANES; k++) begin : g_take
    assign take[k] = consume && !tail_q && (late_q[k] ? !first_beat : !extra_beat);
  end

  assign late = late_q;

  // Taper weight, mirrored about entry 511.5. The table is read one beat ahead, at
  // the start and then for the position after the current one, so that weight_now
  // belongs to the beat at the tap and the lanes can register it with the sample.
  // The index of that next position is itself kept in a flop, a beat earlier
  // still, because the position adder and the shifter in front of the table
  // missed the clock after placement.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (start) begin
      next_index_q <= TAPER_LOG2'(POSITION_W'(1) >> shift_q);
    end else if (consume) begin
      next_index_q <= TAPER_LOG2'((position_q + POSITION_W'(2)) >> shift_q);
    end
  end

  assign taper_index = start ? '0 : next_index_q;
  assign taper_address = taper_index[TAPER_LOG2-1] ? ~taper_index[TAPER_LOG2-2:0] :
      taper_index[TAPER_LOG2-2:0];

  rsl_taper_rom u_taper (
      .clk    (clk),
      .enable (start || consume),
      .address(taper_address),
      .weight (weight_now)
  );

  always_ff @(posedge clk) begin
    if (consume) begin
      weight_prev <= weight_now;
    end
  end

  // Last sample of a taper step, for the ramp accumulators
  logic [TAPER_LOG2-1:0] step_mask;

  assign step_mask = ~({TAPER_LOG2{1'b1}} << shift_q);
  assign step_end_now = (position_q[TAPER_LOG2-1:0] & step_mask) == step_mask;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step_end_prev <= 1'b0;
    end else if (consume) begin
      step_end_prev <= step_end_now;
    end
  end

  assign waiting  = state_q == ARMING || state_q == WAITING;
  assign finished = state_q == FINISHED;

endmodule
