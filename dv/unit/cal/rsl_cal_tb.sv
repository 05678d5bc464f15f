// Sequencer and qualifier of one group with a result bank and corrections played by the
// testbench, a bandwidth rule engine played by it or the real one, and a trim controller
// played by it or the real one with a trim DAC
module rsl_cal_tb
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 8,
    parameter bit          REAL_TRIM = 1'b0,
    parameter bit          REAL_RULE = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input cal_cfg_t cal_cfg,
    input logic     pair_mode,

    // Result bank writes, address sub-ADC * 8 + quantity
    input logic        bank_write,
    input logic [ 7:0] bank_address,
    input logic [53:0] bank_data,

    // Drift flags of the last squares window, as the statistics engine gives them
    input logic [1:0] drift,

    // Statistics engine played by the test
    output logic       request,
    output logic [1:0] kind,
    output logic [3:0] lag,
    output logic [3:0] window_log2_m10,
    output logic       stats_enable,
    output logic       stats_pair_mode,
    input  logic       stats_busy,
    input  logic       stats_started,
    input  logic       stats_done,
    input  logic       stats_discarded,

    // Bandwidth rule engine played by the test
    output logic                                  rule_clear,
    output logic                                  rule_start,
    output logic                                  rule_set,
    output logic        [        3:0]             rule_lag,
    output logic signed [NUM_LANES-1:0][TAP_W-1:0] rule_taps,
    output logic        [        7:0]             rule_spread,
    input  logic                                  rule_busy,
    input  logic                                  rule_done,
    input  logic                                  rule_step_valid,
    input  logic signed [NUM_LANES-1:0][      1:0] rule_step,
    input  logic                                  rule_read_en,
    input  logic        [$clog2(2*NUM_LANES)-1:0] rule_read_subadc,
    input  logic        [        2:0]             rule_read_quantity,
    output logic signed [       53:0]             rule_read_data,
    output logic                                  engine_busy,
    output logic                                  engine_done,
    output logic                                  engine_step_valid,
    output logic                                  engine_gated,

    // Starting coefficients and trims
    input logic                                    preset,
    input logic                                    manual_offer,
    input logic                                    commit_applied,
    input logic [1:0]                              ch_running,
    input logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] preset_offset,
    input logic [1:0][NUM_LANES-1:0][  GAIN_W-1:0] preset_gain,
    input logic [1:0][NUM_LANES-1:0][  TRIM_W-1:0] preset_trim,
    input logic [1:0][NUM_LANES-1:0][   TAP_W-1:0] preset_tap,
    input logic                                    tap_load,

    // What the sequencer did
    output logic        [          1:0][NUM_LANES-1:0][OFFSET_W-1:0] active_offset,
    output logic        [          1:0][NUM_LANES-1:0][  GAIN_W-1:0] active_gain,
    output logic        [          1:0][NUM_LANES-1:0][   TAP_W-1:0] active_tap,
    output logic        [          1:0][NUM_LANES-1:0][  TRIM_W-1:0] trim_code,
    output logic        [          1:0][NUM_LANES-1:0][OFFSET_W-1:0] offered_offset,
    output logic        [          1:0][NUM_LANES-1:0][  GAIN_W-1:0] offered_gain,
    output logic        [          1:0][NUM_LANES-1:0][   TAP_W-1:0] offered_tap,
    output logic        [          1:0][         15:0]               offer_count,
    output logic        [         15:0]                              trim_update_count,
    output logic                                                     trim_busy,
    output logic        [          1:0]                              trim_load,
    output logic        [         15:0]                              busy_cycles,
    output logic        [         15:0]                              busy_cycles_max,
    output cal_status_t                                              cal_status,
    output logic        [CAL_IRQ_W-1:0]                              evt_cal,
    output logic                                                     evt_window
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned SUBADC_W = $clog2(NUM_SUBADC);
  localparam int unsigned SWAP_DELAY = 6;
  localparam int unsigned TRIM_DELAY = 20;

  rsl_stats_if #(.NUM_LANES(NUM_LANES)) stats ();
  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef_a ();
  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef_b ();
  rsl_trim_if #(.NUM_LANES(NUM_LANES)) trim ();
  rsl_cal_tap_if #(.NUM_LANES(NUM_LANES)) rule ();

  // Qualifier wiring
  logic qual_start, qual_full, qual_band, qual_pair_mode, qual_read_en, qual_busy, qual_done;
  logic [3:0] qual_window_log2_m10;
  logic [15:0] qual_ovr_thresh, qual_tone_c;
  logic [31:0] qual_power_thresh;
  logic [SUBADC_W-1:0] qual_read_subadc;
  logic [2:0] qual_read_quantity;
  logic signed [53:0] qual_read_data;
  logic [1:0][2:0] qual_reasons;
  rsl_cal_arith_if qual_arith ();

  rsl_cal_sequencer #(
      .NUM_LANES(NUM_LANES),
      .GROUP    (0)
  ) u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stats               (stats.seq),
      .coef_a              (coef_a.src),
      .coef_b              (coef_b.src),
      .trim                (trim.seq),
      .rule                (rule.seq),
      .pair_mode           (pair_mode),
      .cal_cfg             (cal_cfg),
      .trim_code           (trim_code),
      .manual_tap          (manual_tap_q),
      .ch_enabled          (2'b11),
      .ch_running          (ch_running),
      .qual_start          (qual_start),
      .qual_full           (qual_full),
      .qual_band           (qual_band),
      .qual_pair_mode      (qual_pair_mode),
      .qual_window_log2_m10(qual_window_log2_m10),
      .qual_ovr_thresh     (qual_ovr_thresh),
      .qual_power_thresh   (qual_power_thresh),
      .qual_tone_c         (qual_tone_c),
      .qual_read_en        (qual_read_en),
      .qual_read_subadc    (qual_read_subadc),
      .qual_read_quantity  (qual_read_quantity),
      .qual_read_data      (qual_read_data),
      .qual_busy           (qual_busy),
      .qual_done           (qual_done),
      .qual_reasons        (qual_reasons),
      .qual_arith          (qual_arith.owner),
      .cal_status          (cal_status),
      .evt_cal             (evt_cal),
      .evt_window          (evt_window)
  );

  rsl_qualifier #(
      .NUM_LANES(NUM_LANES)
  ) u_qualifier (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (qual_start),
      .full             (qual_full),
      .band             (qual_band),
      .pair_mode        (qual_pair_mode),
      .window_log2_m10  (qual_window_log2_m10),
      .qual_ovr_thresh  (qual_ovr_thresh),
      .qual_power_thresh(qual_power_thresh),
      .qual_tone_c      (qual_tone_c),
      .read_en          (qual_read_en),
      .read_subadc      (qual_read_subadc),
      .read_quantity    (qual_read_quantity),
      .read_data        (qual_read_data),
      .drift_busy       (1'b0),
      .drift            (drift),
      .arith            (qual_arith.user),
      .busy             (qual_busy),
      .done             (qual_done),
      .reasons          (qual_reasons)
  );

  // Statistics engine side
  logic [53:0] bank[NUM_SUBADC*8];

  always_ff @(posedge clk) begin
    if (bank_write) begin
      bank[bank_address] <= bank_data;
    end
    if (stats.read_en) begin
      stats.read_data <= bank[{stats.read_subadc, stats.read_quantity}];
    end
  end

  assign request = stats.request;
  assign kind = stats.kind;
  assign lag = stats.lag;

  assign rule_clear = rule.clear;
  assign rule_start = rule.start;
  assign rule_set = rule.set;
  assign rule_lag = rule.lag;
  assign rule_taps = rule.taps;
  assign rule_spread = rule.spread;
  assign rule_read_data = rule.read_data;
  assign engine_busy = rule.busy;
  assign engine_done = rule.done;
  assign engine_step_valid = rule.step_valid;
  assign engine_gated = rule.gated;

  if (REAL_RULE) begin : g_rule
    rsl_cal_bandwidth #(
        .NUM_LANES(NUM_LANES)
    ) u_rule (
        .clk  (clk),
        .rst_n(rst_n),
        .tap  (rule.rule)
    );
  end else begin : g_rule_model
    assign rule.busy = rule_busy;
    assign rule.done = rule_done;
    assign rule.step_valid = rule_step_valid;
    assign rule.step = rule_step;
    assign rule.gated = 1'b0;
    assign rule.read_en = rule_read_en;
    assign rule.read_subadc = rule_read_subadc;
    assign rule.read_quantity = rule_read_quantity;
  end
  assign window_log2_m10 = stats.window_log2_m10;
  assign stats_enable = stats.enable;
  assign stats_pair_mode = stats.pair_mode;
  assign stats.busy = stats_busy;
  assign stats.started = stats_started;
  assign stats.done = stats_done;
  assign stats.discarded = stats_discarded;
  assign stats.finished = stats.take;

  // Corrections: an offer becomes active a few cycles later. A stopped channel
  // has no marker, so it holds its pending set until it runs again. tap_load
  // replaces the active taps alone, which the top level never does, to show
  // when the sequencer reads them.
  logic [1:0][7:0] swap_timer_q;
  logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] pending_offset_q;
  logic [1:0][NUM_LANES-1:0][GAIN_W-1:0] pending_gain_q;
  logic [1:0][NUM_LANES-1:0][TAP_W-1:0] pending_tap_q;
  logic [1:0] offer;

  assign offer = {coef_b.update, coef_a.update} | {2{manual_offer}};

  // Committed manual taps, as the register block holds them
  logic [1:0][NUM_LANES-1:0][TAP_W-1:0] manual_tap_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_timer_q <= '0;
      offer_count  <= '0;
    end else begin
      for (int ch = 0; ch < 2; ch++) begin
        if (offer[ch]) begin
          pending_offset_q[ch] <= manual_offer ? preset_offset[ch] : ch == 0 ? coef_a.offset : coef_b.offset;
          pending_gain_q[ch] <= manual_offer ? preset_gain[ch] : ch == 0 ? coef_a.gain : coef_b.gain;
          pending_tap_q[ch] <= manual_offer ? preset_tap[ch] : ch == 0 ? coef_a.tap : coef_b.tap;
          swap_timer_q[ch] <= 8'(SWAP_DELAY);
          offer_count[ch] <= offer_count[ch] + 1'b1;
        end else if (swap_timer_q[ch] == 8'd1) begin
          if (ch_running[ch]) begin
            active_offset[ch] <= pending_offset_q[ch];
            active_gain[ch]   <= pending_gain_q[ch];
            active_tap[ch]    <= pending_tap_q[ch];
            swap_timer_q[ch]  <= '0;
          end
        end else if (swap_timer_q[ch] != '0) begin
          swap_timer_q[ch] <= swap_timer_q[ch] - 1'b1;
        end
      end
      if (preset) begin
        active_offset <= preset_offset;
        active_gain   <= preset_gain;
      end
      if (preset || tap_load) begin
        active_tap   <= preset_tap;
        manual_tap_q <= preset_tap;
      end
    end
  end

  assign offered_offset = pending_offset_q;
  assign offered_gain = pending_gain_q;
  assign offered_tap = pending_tap_q;

  assign coef_a.active_offset = active_offset[0];
  assign coef_a.active_gain = active_gain[0];
  assign coef_a.active_tap = active_tap[0];
  assign coef_a.pending = swap_timer_q[0] != '0;
  assign coef_a.swapped = swap_timer_q[0] == 8'd1 && ch_running[0];
  assign coef_b.active_offset = active_offset[1];
  assign coef_b.active_gain = active_gain[1];
  assign coef_b.active_tap = active_tap[1];
  assign coef_b.pending = swap_timer_q[1] != '0;
  assign coef_b.swapped = swap_timer_q[1] == 8'd1 && ch_running[1];

  assign trim_busy = trim.busy;

  if (!REAL_TRIM) begin : g_trim_model
    // Trim controller: add the moves, clamp to the range, acknowledge later
    logic [7:0] trim_timer_q;
    logic loaded_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        trim_timer_q <= '0;
        trim_update_count <= '0;
        loaded_q <= 1'b0;
        trim_code <= {NUM_SUBADC{TRIM_CENTER}};
      end else begin
        if (preset) begin
          trim_code <= preset_trim;
        end
        if (trim.update && trim_timer_q == '0) begin
          trim_update_count <= trim_update_count + 1'b1;
          trim_timer_q <= 8'(TRIM_DELAY);
          loaded_q <= 1'b0;
          for (int ch = 0; ch < 2; ch++) begin
            if (trim.pair_mode || trim.update_ch[ch]) begin
              for (int lane = 0; lane < NUM_LANES; lane++) begin
                int value;
                value = int'(trim_code[ch][lane]) + int'($signed(trim.step[ch][lane]));
                if (value < int'(cal_cfg.trim_min)) value = int'(cal_cfg.trim_min);
                if (value > int'(cal_cfg.trim_max)) value = int'(cal_cfg.trim_max);
                trim_code[ch][lane] <= 8'(value);
                if (8'(value) != trim_code[ch][lane]) loaded_q <= 1'b1;
              end
            end
          end
        end else if (trim_timer_q != '0) begin
          trim_timer_q <= trim_timer_q - 1'b1;
        end
      end
    end

    assign trim.busy = trim_timer_q != '0;
    assign trim.applied = trim_timer_q == 8'd1;
    assign trim.loaded = loaded_q;
    assign trim_load = '0;
  end else begin : g_trim_ctrl
    // Real trim controller with a frame every FRAME_CYCLES cycles and a DAC that
    // answers a load after ACK_DELAY cycles
    localparam int unsigned FRAME_CYCLES = 16;
    localparam int unsigned ACK_DELAY = 8;

    rsl_csr_if #(
        .NUM_CH   (2),
        .NUM_LANES(NUM_LANES)
    ) csr ();

    logic [3:0] frame_count_q;
    logic frame_boundary_ahead;
    logic [ACK_DELAY-1:0][1:0] ack_pipe_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        frame_count_q <= '0;
        ack_pipe_q <= '0;
        trim_update_count <= '0;
      end else begin
        frame_count_q <= frame_count_q + 1'b1;
        ack_pipe_q <= {ack_pipe_q[ACK_DELAY-2:0], trim_load};
        if (trim.update && !trim.busy) begin
          trim_update_count <= trim_update_count + 1'b1;
        end
      end
    end

    assign frame_boundary_ahead = frame_count_q == 4'(FRAME_CYCLES - 1);

    always_comb begin
      csr.cal_cfg = '0;
      csr.cal_cfg[0] = cal_cfg;
    end

    assign csr.trim_code = preset_trim;
    assign csr.commit_applied = commit_applied;
    assign csr.frame_boundary = frame_count_q == '0;

    rsl_trim_ctrl #(
        .NUM_LANES(NUM_LANES),
        .GROUP    (0)
    ) u_trim_ctrl (
        .clk                 (clk),
        .rst_n               (rst_n),
        .seq                 (trim.ctrl),
        .csr                 (csr.trim),
        .frame_boundary_ahead(frame_boundary_ahead),
        .trim_load           (trim_load),
        .trim_code           (trim_code),
        .trim_ack            (ack_pipe_q[ACK_DELAY-1])
    );
  end

  // Cycles with the qualifier or the update datapath enabled, per window
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_cycles <= '0;
      busy_cycles_max <= '0;
    end else if (qual_start) begin
      busy_cycles <= '0;
    end else if (qual_busy || u_sequencer.update_active || rule_busy) begin
      busy_cycles <= busy_cycles + 1'b1;
      if (busy_cycles + 1'b1 > busy_cycles_max) begin
        busy_cycles_max <= busy_cycles + 1'b1;
      end
    end
  end

endmodule
