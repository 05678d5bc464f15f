// Configuration registers of the APB register block: alignment registers,
// shadow registers and their committed copy. A commit request stays pending
// until the first cycle with a local frame boundary, which copies every shadow
// at once and pulses commit_applied.
module rsl_apb_config
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8,
    parameter bit PAIR_EN = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input logic write_main,
    input logic write_coef,
    input logic write_tap,
    input logic write_trim,
    input logic write_cal,
    input logic [5:0] write_word,
    input logic [31:0] write_data,
    input logic [31:0] write_mask,
    input logic commit_request,
    output logic commit_pending,
    output logic commit_apply,
    output logic [31:0] align_ctrl,
    output logic [31:0] frame_len,
    output logic [31:0] mframe_len,
    output logic [31:0] release_word,
    output logic [31:0] settle,
    output logic [31:0] search_timeout,
    output logic [31:0] dp_ctrl,
    output logic [31:0] skew_ctrl,
    output logic [31:0] skew_window,
    output logic [NUM_CH-1:0][NUM_LANES-1:0][31:0] coef_shadow,
    output logic [NUM_CH-1:0][NUM_LANES-1:0][TAP_W-1:0] tap_shadow,
    output logic [NUM_CH-1:0][NUM_LANES-1:0][31:0] trim_shadow,
    output logic [(NUM_CH/2)-1:0][15:0][31:0] cal_shadow,
    rsl_csr_if.regs csr
);

  localparam int unsigned NUM_GROUPS = NUM_CH / 2;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned CH_SEL_W = 2;
  localparam int unsigned LANE_SEL_W = 3;
  localparam int unsigned CAL_SEL_W = 4;
  localparam int unsigned NUM_CAL_SHADOW = 11;

  // Calibration shadow words, in address order
  localparam int unsigned CAL_WORD_CTRL = 0;
  localparam int unsigned CAL_WORD_GEAR_OFFSET = 1;
  localparam int unsigned CAL_WORD_GEAR_GAIN = 2;
  localparam int unsigned CAL_WORD_GEAR_SKEW = 3;
  localparam int unsigned CAL_WORD_REVERSALS = 4;
  localparam int unsigned CAL_WORD_QUAL_OVR = 5;
  localparam int unsigned CAL_WORD_QUAL_POWER = 6;
  localparam int unsigned CAL_WORD_QUAL_TONE = 7;
  localparam int unsigned CAL_WORD_TRIM_CTRL = 8;
  localparam int unsigned CAL_WORD_GEAR_TAP = 9;
  localparam int unsigned CAL_WORD_TAP_CTRL = 10;

  // Group offset of each shadow word. CAL_STATUS and CAL_WINDOWS lie between
  // TRIM_CTRL and GEAR_TAP, so a shadow index is not its word offset.
  localparam logic [NUM_CAL_SHADOW-1:0][CAL_SEL_W-1:0] CAL_SHADOW_OFFSET = {
    CAL_TAP_CTRL[5:2],
    CAL_GEAR_TAP[5:2],
    CAL_TRIM_CTRL[5:2],
    CAL_QUAL_TONE[5:2],
    CAL_QUAL_POWER[5:2],
    CAL_QUAL_OVR[5:2],
    CAL_REVERSALS[5:2],
    CAL_GEAR_SKEW[5:2],
    CAL_GEAR_GAIN[5:2],
    CAL_GEAR_OFFSET[5:2],
    CAL_CTRL[5:2]
  };

  // Field positions
  localparam int unsigned ALIGN_CTRL_MODE_LSB = 4;
  localparam int unsigned ALIGN_CTRL_POLICY_BIT = 6;
  localparam int unsigned ALIGN_CTRL_MARGIN_BIT = 7;
  localparam int unsigned ALIGN_CTRL_REF_LSB = 8;
  localparam int unsigned ALIGN_CTRL_MOVE_LSB = 12;
  localparam int unsigned ALIGN_CTRL_CH_LSB = 16;
  localparam int unsigned ALIGN_CTRL_PAIR_LSB = 20;
  localparam int unsigned RELEASE_OCC_MIN_LSB = 16;
  localparam int unsigned RELEASE_OCC_MAX_LSB = 24;
  localparam int unsigned COEF_GAIN_LSB = 16;

  function automatic logic [DATA_W-1:0] merge_write(
      input logic [DATA_W-1:0] old_value, input logic [DATA_W-1:0] data,
      input logic [DATA_W-1:0] byte_mask, input logic [DATA_W-1:0] field_mask);
    merge_write = (old_value & ~(byte_mask & field_mask)) | (data & byte_mask & field_mask);
  endfunction

  // Field masks and reset values
  localparam logic [DATA_W-1:0] CH_ALL = DATA_W'((1 << NUM_CH) - 1);
  localparam logic [DATA_W-1:0] GROUP_ALL = DATA_W'((1 << NUM_GROUPS) - 1);
  localparam logic [DATA_W-1:0] PAIR_MASK = PAIR_EN ? (GROUP_ALL << ALIGN_CTRL_PAIR_LSB) : '0;
  localparam logic [DATA_W-1:0] ALIGN_CTRL_MASK =
      32'h0000_FFFF | (CH_ALL << ALIGN_CTRL_CH_LSB) | PAIR_MASK;
  localparam logic [DATA_W-1:0] ALIGN_CTRL_RESET = 32'h0000_2102 | (CH_ALL << ALIGN_CTRL_CH_LSB);
  localparam logic [DATA_W-1:0] FRAME_LEN_MASK = 32'h0000_FFFF;
  localparam logic [DATA_W-1:0] FRAME_LEN_RESET = 32'd1023;
  localparam logic [DATA_W-1:0] MFRAME_LEN_MASK = 32'h00FF_FFFF;
  localparam logic [DATA_W-1:0] MFRAME_LEN_RESET = 32'd8191;
  localparam logic [DATA_W-1:0] RELEASE_MASK = 32'h1F1F_03FF;
  localparam logic [DATA_W-1:0] RELEASE_RESET = (DATA_W'(OCC_SUSTAIN_MAX) << RELEASE_OCC_MAX_LSB) |
      (DATA_W'(1) << RELEASE_OCC_MIN_LSB) | DATA_W'(8 * NUM_LANES);
  localparam logic [DATA_W-1:0] SETTLE_MASK = 32'hFFFF_FFFF;
  localparam logic [DATA_W-1:0] SETTLE_RESET = 32'h0100_0010;
  localparam logic [DATA_W-1:0] SEARCH_TIMEOUT_MASK = 32'h0000_FFFF;
  localparam logic [DATA_W-1:0] SEARCH_TIMEOUT_RESET = 32'd16;
  localparam logic [DATA_W-1:0] DP_CTRL_MASK = CH_ALL;
  localparam logic [DATA_W-1:0] DP_CTRL_RESET = 32'd0;
  localparam logic [DATA_W-1:0] SKEW_CTRL_MASK = 32'h00FF_FFFF;
  localparam logic [DATA_W-1:0] SKEW_CTRL_RESET = 32'h0010_0100;
  localparam logic [DATA_W-1:0] SKEW_WINDOW_MASK = 32'h0000_FFFF;
  localparam logic [DATA_W-1:0] SKEW_WINDOW_RESET = 32'h0000_FF00;
  localparam skew_cfg_t SKEW_CFG_RESET = {
    SKEW_CTRL_RESET[15:0], SKEW_CTRL_RESET[23:16], SKEW_WINDOW_RESET[7:0], SKEW_WINDOW_RESET[15:8]
  };
  localparam logic [DATA_W-1:0] COEF_MASK = 32'hFFFF_03FF;
  localparam logic [DATA_W-1:0] COEF_RESET = {GAIN_UNITY, 16'h0000};
  localparam logic [DATA_W-1:0] TRIM_MASK = 32'h0000_00FF;
  localparam logic [DATA_W-1:0] TAP_MASK = DATA_W'((1 << TAP_W) - 1);
  localparam logic [DATA_W-1:0] TRIM_RESET = {24'h0, TRIM_CENTER};
  localparam logic [NUM_CAL_SHADOW-1:0][DATA_W-1:0] CAL_MASK = {
    32'h00FF_07FF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'hFFFF_FFFF,
    32'h0000_FFFF,
    32'h000F_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'hFFFF_FFFF,
    32'h000F_FFF3
  };
  localparam logic [NUM_CAL_SHADOW-1:0][DATA_W-1:0] CAL_RESET = {
    32'h0010_0200,
    32'h0102_0408,
    32'h10FF_0080,
    32'h0000_FFDF,
    32'h0000_0100,
    32'h0000_0010,
    32'h0002_0804,
    32'h0102_0408,
    32'h0104_1040,
    32'h0102_0410,
    32'h0007_1000
  };

  // Write strobes
  logic write_align_ctrl;
  logic write_frame_len;
  logic write_mframe_len;
  logic write_release;
  logic write_settle;
  logic write_search_timeout;
  logic write_dp_ctrl;
  logic write_skew_ctrl;
  logic write_skew_window;

  assign write_align_ctrl     = write_main && write_word == REG_ALIGN_CTRL[7:2];
  assign write_frame_len      = write_main && write_word == REG_FRAME_LEN[7:2];
  assign write_mframe_len     = write_main && write_word == REG_MFRAME_LEN[7:2];
  assign write_release        = write_main && write_word == REG_RELEASE[7:2];
  assign write_settle         = write_main && write_word == REG_SETTLE[7:2];
  assign write_search_timeout = write_main && write_word == REG_SEARCH_TIMEOUT[7:2];
  assign write_dp_ctrl        = write_main && write_word == REG_DP_CTRL[7:2];
  assign write_skew_ctrl      = write_main && write_word == REG_SKEW_CTRL[7:2];
  assign write_skew_window    = write_main && write_word == REG_SKEW_WINDOW[7:2];

  // Commit
  logic frame_boundary;
  logic commit_pending_q;

  assign frame_boundary = csr.frame_boundary;
  assign commit_apply   = commit_pending_q && frame_boundary;

  // A request written in the cycle of a copy is not part of that copy and
  // stays pending for the next boundary.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_pending_q <= 1'b0;
    end else begin
      commit_pending_q <= (commit_pending_q && !commit_apply) || commit_request;
    end
  end

  assign csr.commit_applied = commit_apply;

  // Alignment registers
  logic [DATA_W-1:0] align_ctrl_q;
  logic [DATA_W-1:0] frame_len_q;
  logic [DATA_W-1:0] mframe_len_q;
  logic [DATA_W-1:0] release_q;
  logic [DATA_W-1:0] settle_q;
  logic [DATA_W-1:0] search_timeout_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      align_ctrl_q     <= ALIGN_CTRL_RESET;
      frame_len_q      <= FRAME_LEN_RESET;
      mframe_len_q     <= MFRAME_LEN_RESET;
      release_q        <= RELEASE_RESET;
      settle_q         <= SETTLE_RESET;
      search_timeout_q <= SEARCH_TIMEOUT_RESET;
    end else begin
      if (write_align_ctrl) begin
        align_ctrl_q <= merge_write(align_ctrl_q, write_data, write_mask, ALIGN_CTRL_MASK);
      end
      if (write_frame_len) begin
        frame_len_q <= merge_write(frame_len_q, write_data, write_mask, FRAME_LEN_MASK);
      end
      if (write_mframe_len) begin
        mframe_len_q <= merge_write(mframe_len_q, write_data, write_mask, MFRAME_LEN_MASK);
      end
      if (write_release) begin
        release_q <= merge_write(release_q, write_data, write_mask, RELEASE_MASK);
      end
      if (write_settle) begin
        settle_q <= merge_write(settle_q, write_data, write_mask, SETTLE_MASK);
      end
      if (write_search_timeout) begin
        search_timeout_q <=
            merge_write(search_timeout_q, write_data, write_mask, SEARCH_TIMEOUT_MASK);
      end
    end
  end

  align_cfg_t align_cfg;

  always_comb begin
    align_cfg                = '0;
    align_cfg.edges_n        = align_ctrl_q[3:0];
    align_cfg.mode           = sysref_mode_e'(align_ctrl_q[ALIGN_CTRL_MODE_LSB+:2]);
    align_cfg.policy         = lock_policy_e'(align_ctrl_q[ALIGN_CTRL_POLICY_BIT]);
    align_cfg.margin_side    = margin_side_e'(align_ctrl_q[ALIGN_CTRL_MARGIN_BIT]);
    align_cfg.ref_periods    = align_ctrl_q[ALIGN_CTRL_REF_LSB+:4];
    align_cfg.move_confirm   = align_ctrl_q[ALIGN_CTRL_MOVE_LSB+:4];
    align_cfg.ch_enable      = align_ctrl_q[ALIGN_CTRL_CH_LSB+:MAX_CH];
    align_cfg.pair_mode      = align_ctrl_q[ALIGN_CTRL_PAIR_LSB+:MAX_GROUPS];
    align_cfg.frame_len_m1   = frame_len_q[FRAME_W-1:0];
    align_cfg.mframe_len_m1  = mframe_len_q[MFRAME_W-1:0];
    align_cfg.release_point  = release_q[RELEASE_W-1:0];
    align_cfg.occ_min        = release_q[RELEASE_OCC_MIN_LSB+:OCC_W];
    align_cfg.occ_max        = release_q[RELEASE_OCC_MAX_LSB+:OCC_W];
    align_cfg.settle_time    = settle_q[15:0];
    align_cfg.ack_timeout    = settle_q[31:16];
    align_cfg.search_timeout = search_timeout_q[15:0];
  end

  assign csr.align_cfg = align_cfg;

  // Shadow registers
  logic [DATA_W-1:0] dp_ctrl_shadow_q;
  logic [DATA_W-1:0] skew_ctrl_shadow_q;
  logic [DATA_W-1:0] skew_window_shadow_q;
  logic [NUM_CH-1:0][NUM_LANES-1:0][DATA_W-1:0] coef_shadow_q;
  logic [NUM_CH-1:0][NUM_LANES-1:0][TAP_W-1:0] tap_shadow_q;
  logic [NUM_CH-1:0][NUM_LANES-1:0][DATA_W-1:0] trim_shadow_q;
  logic [NUM_GROUPS-1:0][NUM_CAL_SHADOW-1:0][DATA_W-1:0] cal_shadow_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dp_ctrl_shadow_q     <= DP_CTRL_RESET;
      skew_ctrl_shadow_q   <= SKEW_CTRL_RESET;
      skew_window_shadow_q <= SKEW_WINDOW_RESET;
    end else begin
      if (write_dp_ctrl) begin
        dp_ctrl_shadow_q <= merge_write(dp_ctrl_shadow_q, write_data, write_mask, DP_CTRL_MASK);
      end
      if (write_skew_ctrl) begin
        skew_ctrl_shadow_q <=
            merge_write(skew_ctrl_shadow_q, write_data, write_mask, SKEW_CTRL_MASK);
      end
      if (write_skew_window) begin
        skew_window_shadow_q <=
            merge_write(skew_window_shadow_q, write_data, write_mask, SKEW_WINDOW_MASK);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (!rst_n) begin
          coef_shadow_q[ch][lane] <= COEF_RESET;
          tap_shadow_q[ch][lane]  <= '0;
          trim_shadow_q[ch][lane] <= TRIM_RESET;
        end else if (write_word[LANE_SEL_W+:CH_SEL_W] == CH_SEL_W'(ch) &&
                     write_word[LANE_SEL_W-1:0] == LANE_SEL_W'(lane)) begin
          if (write_coef) begin
            coef_shadow_q[ch][lane] <=
                merge_write(coef_shadow_q[ch][lane], write_data, write_mask, COEF_MASK);
          end
          if (write_tap) begin
            tap_shadow_q[ch][lane] <= TAP_W'(
                merge_write(DATA_W'(tap_shadow_q[ch][lane]), write_data, write_mask, TAP_MASK));
          end
          if (write_trim) begin
            trim_shadow_q[ch][lane] <=
                merge_write(trim_shadow_q[ch][lane], write_data, write_mask, TRIM_MASK);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      for (int unsigned word = 0; word < NUM_CAL_SHADOW; word++) begin
        if (!rst_n) begin
          cal_shadow_q[group][word] <= CAL_RESET[word];
        end else if (write_cal && write_word[CAL_SEL_W] == 1'(group) &&
                     write_word[CAL_SEL_W-1:0] == CAL_SHADOW_OFFSET[word]) begin
          cal_shadow_q[group][word] <=
              merge_write(cal_shadow_q[group][word], write_data, write_mask, CAL_MASK[word]);
        end
      end
    end
  end

  // Committed set
  skew_cfg_t skew_cfg_shadow;

  always_comb begin
    skew_cfg_shadow.window_frames = skew_ctrl_shadow_q[15:0];
    skew_cfg_shadow.drift_max     = skew_ctrl_shadow_q[16+:OCC_SAMPLES_W];
    skew_cfg_shadow.occ_low       = skew_window_shadow_q[0+:OCC_SAMPLES_W];
    skew_cfg_shadow.occ_high      = skew_window_shadow_q[8+:OCC_SAMPLES_W];
  end

  logic [NUM_CH-1:0] dp_ctrl_committed_q;
  skew_cfg_t skew_cfg_committed_q;
  logic [NUM_CH-1:0][NUM_LANES-1:0][DATA_W-1:0] coef_committed_q;
  logic [NUM_CH-1:0][NUM_LANES-1:0][TAP_W-1:0] tap_committed_q;
  logic [NUM_CH-1:0][NUM_LANES-1:0][DATA_W-1:0] trim_committed_q;
  logic [NUM_GROUPS-1:0][NUM_CAL_SHADOW-1:0][DATA_W-1:0] cal_committed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dp_ctrl_committed_q  <= DP_CTRL_RESET[NUM_CH-1:0];
      skew_cfg_committed_q <= SKEW_CFG_RESET;
      coef_committed_q     <= {(NUM_CH * NUM_LANES) {COEF_RESET}};
      tap_committed_q      <= '0;
      trim_committed_q     <= {(NUM_CH * NUM_LANES) {TRIM_RESET}};
      cal_committed_q      <= {NUM_GROUPS{CAL_RESET}};
    end else if (commit_apply) begin
      dp_ctrl_committed_q  <= dp_ctrl_shadow_q[NUM_CH-1:0];
      skew_cfg_committed_q <= skew_cfg_shadow;
      coef_committed_q     <= coef_shadow_q;
      tap_committed_q      <= tap_shadow_q;
      trim_committed_q     <= trim_shadow_q;
      cal_committed_q      <= cal_shadow_q;
    end
  end

  // Committed set to the units
  cal_cfg_t [NUM_GROUPS-1:0] cal_cfg;

  always_comb begin
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      cal_cfg[group].enable             = cal_committed_q[group][CAL_WORD_CTRL][0];
      cal_cfg[group].hold               = cal_committed_q[group][CAL_WORD_CTRL][1];
      cal_cfg[group].window_log2_m10    = cal_committed_q[group][CAL_WORD_CTRL][7:4];
      cal_cfg[group].track_interval     = cal_committed_q[group][CAL_WORD_CTRL][15:8];
      cal_cfg[group].offset_en          = cal_committed_q[group][CAL_WORD_CTRL][16];
      cal_cfg[group].gain_en            = cal_committed_q[group][CAL_WORD_CTRL][17];
      cal_cfg[group].skew_en            = cal_committed_q[group][CAL_WORD_CTRL][18];
      cal_cfg[group].tap_en             = cal_committed_q[group][CAL_WORD_CTRL][19];
      cal_cfg[group].gear_offset        = cal_committed_q[group][CAL_WORD_GEAR_OFFSET];
      cal_cfg[group].gear_gain          = cal_committed_q[group][CAL_WORD_GEAR_GAIN];
      cal_cfg[group].gear_skew          = cal_committed_q[group][CAL_WORD_GEAR_SKEW];
      cal_cfg[group].reversals_shift    = cal_committed_q[group][CAL_WORD_REVERSALS][7:0];
      cal_cfg[group].reversals_converge = cal_committed_q[group][CAL_WORD_REVERSALS][15:8];
      cal_cfg[group].skew_average       = cal_committed_q[group][CAL_WORD_REVERSALS][19:16];
      cal_cfg[group].qual_ovr_thresh    = cal_committed_q[group][CAL_WORD_QUAL_OVR][15:0];
      cal_cfg[group].qual_power_thresh  = cal_committed_q[group][CAL_WORD_QUAL_POWER];
      cal_cfg[group].qual_tone_c        = cal_committed_q[group][CAL_WORD_QUAL_TONE][15:0];
      cal_cfg[group].trim_center        = cal_committed_q[group][CAL_WORD_TRIM_CTRL][7:0];
      cal_cfg[group].trim_min           = cal_committed_q[group][CAL_WORD_TRIM_CTRL][15:8];
      cal_cfg[group].trim_max           = cal_committed_q[group][CAL_WORD_TRIM_CTRL][23:16];
      cal_cfg[group].trim_ack_timeout   = cal_committed_q[group][CAL_WORD_TRIM_CTRL][31:24];
      cal_cfg[group].gear_tap           = cal_committed_q[group][CAL_WORD_GEAR_TAP];
      cal_cfg[group].tap_clamp          = cal_committed_q[group][CAL_WORD_TAP_CTRL][10:0];
      cal_cfg[group].tap_spread         = cal_committed_q[group][CAL_WORD_TAP_CTRL][23:16];
    end
  end

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        csr.coef_offset[ch][lane] = coef_committed_q[ch][lane][OFFSET_W-1:0];
        csr.coef_gain[ch][lane]   = coef_committed_q[ch][lane][COEF_GAIN_LSB+:GAIN_W];
        csr.coef_tap[ch][lane]    = tap_committed_q[ch][lane];
        csr.trim_code[ch][lane]   = trim_committed_q[ch][lane][TRIM_W-1:0];
      end
    end
  end

  assign csr.ramp_en    = dp_ctrl_committed_q;
  assign csr.skew_cfg   = skew_cfg_committed_q;
  assign csr.cal_cfg    = cal_cfg;

  assign commit_pending = commit_pending_q;
  assign align_ctrl     = align_ctrl_q;
  assign frame_len      = frame_len_q;
  assign mframe_len     = mframe_len_q;
  assign release_word   = release_q;
  assign settle         = settle_q;
  assign search_timeout = search_timeout_q;
  assign dp_ctrl        = dp_ctrl_shadow_q;
  assign skew_ctrl      = skew_ctrl_shadow_q;
  assign skew_window    = skew_window_shadow_q;
  assign coef_shadow    = coef_shadow_q;
  assign tap_shadow     = tap_shadow_q;
  assign trim_shadow    = trim_shadow_q;

  // Calibration shadows by group offset
  always_comb begin
    cal_shadow = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      for (int unsigned word = 0; word < NUM_CAL_SHADOW; word++) begin
        cal_shadow[group][CAL_SHADOW_OFFSET[word]] = cal_shadow_q[group][word];
      end
    end
  end

endmodule
