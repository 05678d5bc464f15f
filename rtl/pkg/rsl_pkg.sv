// Shared definitions of Roselite-TIADC
package rsl_pkg;

  // Build limits
  localparam int unsigned MAX_CH = 4;
  localparam int unsigned MAX_LANES = 8;
  localparam int unsigned MAX_GROUPS = MAX_CH / 2;

  // Number formats
  localparam int unsigned SAMPLE_W = 12;
  localparam int unsigned OUT_W = 16;
  localparam int unsigned OFFSET_W = 10;
  localparam int unsigned GAIN_W = 16;
  localparam int unsigned TRIM_W = 8;
  localparam int unsigned TAP_W = 12;  // s_k, code / 2^18
  localparam int unsigned TAP_H_W = 14;  // h_k, the tap folded with the gain
  localparam int unsigned TAP_D_W = 14;  // second difference of raw samples
  localparam logic [GAIN_W-1:0] GAIN_UNITY = 16'd16384;
  localparam logic [TRIM_W-1:0] TRIM_CENTER = 8'd128;

  // Timebase and index widths
  localparam int unsigned FRAME_W = 16;  // F-1 field
  localparam int unsigned MFRAME_W = 24;  // P-1 field
  localparam int unsigned INDEX_W = 25;  // TUSER index field, bit 24 used in pair mode only
  localparam int unsigned START_W = 29;  // write-side start point, m*P+1 at most
  localparam int unsigned RELEASE_W = 10;  // R in samples
  localparam int unsigned OCC_W = 5;  // buffer occupancy in words, 0 to 16
  localparam int unsigned OCC_SAMPLES_W = 8;  // buffer occupancy in samples

  // Elastic buffer
  localparam int unsigned EB_DEPTH = 16;
  localparam int unsigned EB_PTR_W = 5;  // one wrap bit above the 4-bit address

  // Highest occupancy at release that the buffer holds once it runs. The write
  // side tests for full against a read pointer that is two synchronizer cycles
  // old, so it sees up to four words more than the read side reports (three at
  // most clock phases). At 11 the write side sees 15 words at most and has
  // nearly a clock period of phase drift in hand before it drops a word.
  localparam logic [OCC_W-1:0] OCC_SUSTAIN_MAX = OCC_W'(11);

  // Output stream
  localparam int unsigned TUSER_W = 32;
  localparam int unsigned TUSER_INDEX_LSB = 0;
  localparam int unsigned TUSER_LANE_LSB = 25;
  localparam int unsigned TUSER_LANE_W = 4;
  localparam int unsigned TUSER_SOF_BIT = 29;
  localparam int unsigned TUSER_ALIGNED_BIT = 30;
  localparam int unsigned TUSER_OVR_BIT = 31;

  // Result bank of a calibration group, index ch*L + lane
  localparam int unsigned MAX_SUBADC = 2 * MAX_LANES;
  localparam int unsigned MAX_SUBADC_W = $clog2(MAX_SUBADC);

  // Statistics window kinds
  localparam int unsigned KIND_W = 2;
  localparam logic [KIND_W-1:0] KIND_QUAL = 2'd0;
  localparam logic [KIND_W-1:0] KIND_SQUARES = 2'd1;
  localparam logic [KIND_W-1:0] KIND_ADJACENT = 2'd2;
  localparam logic [KIND_W-1:0] KIND_BANDWIDTH = 2'd3;

  // Highest gear of every calibration loop
  localparam logic [1:0] LAST_GEAR = 2'd3;

  // Partner lag of a bandwidth window in channel samples
  localparam int unsigned LAG_W = 4;
  localparam int unsigned MIN_LAG = 2;
  localparam int unsigned MAX_LAG = 12;

  // Bank index of member k of a reference set. In pair mode the members run in
  // sample order, so member k is lane k/2 of channel k%2. The lane count is a
  // power of two, and callers pass their constant NUM_LANES so the masks fold.
  function automatic logic [MAX_SUBADC_W-1:0] storage(
      int unsigned num_lanes, logic [MAX_SUBADC_W-1:0] member, logic pair, logic set);
    logic [MAX_SUBADC_W-1:0] lane_mask;
    logic [MAX_SUBADC_W-1:0] channel_bit;
    lane_mask   = MAX_SUBADC_W'(num_lanes - 1);
    channel_bit = MAX_SUBADC_W'(num_lanes);
    if (pair) begin
      return ((member >> 1) & lane_mask) | (member[0] ? channel_bit : '0);
    end
    return (member & lane_mask) | (set ? channel_bit : '0);
  endfunction

  // Bank entries of a reference set, every entry in pair mode
  function automatic logic [MAX_SUBADC-1:0] set_members(int unsigned num_lanes, logic pair,
                                                        logic set);
    logic [MAX_SUBADC-1:0] members;
    for (int i = 0; i < MAX_SUBADC; i++) begin
      members[i] = pair || ((i >= num_lanes) == set);
    end
    return members;
  endfunction

  // Identification
  localparam logic [31:0] RSL_ID = 32'h5253_4C01;

  // SYSREF modes and lock policy
  typedef enum logic [1:0] {
    SYSREF_PERIODIC = 2'd0,
    SYSREF_GAPPED   = 2'd1,
    SYSREF_ONE_SHOT = 2'd2
  } sysref_mode_e;

  typedef enum logic {
    POLICY_ALARM  = 1'b0,
    POLICY_RELOCK = 1'b1
  } lock_policy_e;

  typedef enum logic {
    MARGIN_LATE  = 1'b0,
    MARGIN_EARLY = 1'b1
  } margin_side_e;

  // Alignment states, as reported in ALIGN_STATUS
  typedef enum logic [3:0] {
    ALIGN_IDLE     = 4'd0,
    ALIGN_SEARCH   = 4'd1,
    ALIGN_DIVRESET = 4'd2,
    ALIGN_SETTLE   = 4'd3,
    ALIGN_START    = 4'd4,
    ALIGN_RELEASE  = 4'd5,
    ALIGN_LOCKED   = 4'd6,
    ALIGN_ERROR    = 4'd7
  } align_state_e;

  // Causes of the ERROR state
  typedef enum logic [3:0] {
    CAUSE_NONE           = 4'd0,
    CAUSE_CONFIG         = 4'd1,
    CAUSE_SEARCH_TIMEOUT = 4'd2,
    CAUSE_ACK_TIMEOUT    = 4'd3,
    CAUSE_START_LATE     = 4'd4,
    CAUSE_HEAD_WORD      = 4'd5,
    CAUSE_OCCUPANCY      = 4'd6,
    CAUSE_LOCK_LOST      = 4'd7
  } align_cause_e;

  // Calibration states
  typedef enum logic [1:0] {
    CAL_IDLE    = 2'd0,
    CAL_ACQUIRE = 2'd1,
    CAL_TRACK   = 2'd2,
    CAL_HOLD    = 2'd3
  } cal_state_e;

  // Register map, byte addresses
  localparam logic [15:0] REG_ID = 16'h0000;
  localparam logic [15:0] REG_BUILD = 16'h0004;
  localparam logic [15:0] REG_CMD = 16'h0008;
  localparam logic [15:0] REG_STATUS = 16'h000C;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_CH_IRQ_STATUS = 16'h0018;
  localparam logic [15:0] REG_CH_IRQ_ENABLE = 16'h001C;
  localparam logic [15:0] REG_CAL_IRQ_STATUS = 16'h0020;
  localparam logic [15:0] REG_CAL_IRQ_ENABLE = 16'h0024;

  localparam logic [15:0] REG_ALIGN_CTRL = 16'h0040;
  localparam logic [15:0] REG_FRAME_LEN = 16'h0044;
  localparam logic [15:0] REG_MFRAME_LEN = 16'h0048;
  localparam logic [15:0] REG_RELEASE = 16'h004C;
  localparam logic [15:0] REG_SETTLE = 16'h0050;
  localparam logic [15:0] REG_SEARCH_TIMEOUT = 16'h0054;
  localparam logic [15:0] REG_ALIGN_STATUS = 16'h0060;
  localparam logic [15:0] REG_SYSREF_STATUS = 16'h0064;
  localparam logic [15:0] REG_LOCK_COUNT = 16'h0068;

  localparam logic [15:0] REG_DP_CTRL = 16'h0080;
  localparam logic [15:0] REG_SKEW_CTRL = 16'h0084;
  localparam logic [15:0] REG_SKEW_WINDOW = 16'h0088;
  localparam logic [15:0] REG_SKEW_STAT_BASE = 16'h00A0;  // + 4*c
  localparam logic [15:0] REG_DROP_COUNT_BASE = 16'h00C0;  // + 4*c
  localparam logic [15:0] REG_COEF_BASE = 16'h0100;  // + 4*(8*c + lane)
  localparam logic [15:0] REG_TAP_BASE = 16'h0180;  // + 4*(8*c + lane)
  localparam logic [15:0] REG_COEF_ACTIVE_BASE = 16'h0200;  // + 4*(8*c + lane)
  localparam logic [15:0] REG_TAP_ACTIVE_BASE = 16'h0280;  // + 4*(8*c + lane)
  localparam logic [15:0] REG_TRIM_BASE = 16'h0300;  // + 4*(8*c + lane)
  localparam logic [15:0] REG_TRIM_ACTIVE_BASE = 16'h0380;  // + 4*(8*c + lane)
  localparam logic [15:0] REG_CAL_BASE = 16'h0400;  // + 0x40*g

  // Calibration group offsets
  localparam logic [5:0] CAL_CTRL = 6'h00;
  localparam logic [5:0] CAL_GEAR_OFFSET = 6'h04;
  localparam logic [5:0] CAL_GEAR_GAIN = 6'h08;
  localparam logic [5:0] CAL_GEAR_SKEW = 6'h0C;
  localparam logic [5:0] CAL_REVERSALS = 6'h10;
  localparam logic [5:0] CAL_QUAL_OVR = 6'h14;
  localparam logic [5:0] CAL_QUAL_POWER = 6'h18;
  localparam logic [5:0] CAL_QUAL_TONE = 6'h1C;
  localparam logic [5:0] CAL_TRIM_CTRL = 6'h20;
  localparam logic [5:0] CAL_STATUS = 6'h24;
  localparam logic [5:0] CAL_WINDOWS = 6'h28;
  localparam logic [5:0] CAL_GEAR_TAP = 6'h2C;
  localparam logic [5:0] CAL_TAP_CTRL = 6'h30;

  // Command bits in CMD
  localparam int unsigned CMD_COMMIT = 0;
  localparam int unsigned CMD_ALIGN_START = 1;
  localparam int unsigned CMD_ALIGN_STOP = 2;
  localparam int unsigned CMD_RELOCK = 3;
  localparam int unsigned CMD_SYSREF_ARM = 4;

  // Global interrupt bits
  localparam int unsigned IRQ_COMMIT_DONE = 0;
  localparam int unsigned IRQ_LOCKED = 1;
  localparam int unsigned IRQ_ALIGN_ERROR = 2;
  localparam int unsigned IRQ_PHASE_MOVE = 3;
  localparam int unsigned IRQ_MARGIN = 4;
  localparam int unsigned IRQ_PERIOD_ERROR = 5;
  localparam int unsigned IRQ_GAP = 6;
  localparam int unsigned IRQ_CONFIG_ERROR = 7;
  localparam int unsigned IRQ_LOCK_LOST = 8;
  localparam int unsigned IRQ_GLOBAL_W = 9;

  // Per-channel interrupt bits, at 8*c + bit in CH_IRQ_STATUS
  localparam int unsigned CH_IRQ_SLIP = 0;
  localparam int unsigned CH_IRQ_OVERFLOW = 1;
  localparam int unsigned CH_IRQ_UNDERFLOW = 2;
  localparam int unsigned CH_IRQ_LOST = 3;
  localparam int unsigned CH_IRQ_DROP = 4;
  localparam int unsigned CH_IRQ_DRIFT = 5;
  localparam int unsigned CH_IRQ_W = 6;

  // Per-group interrupt bits, at 8*g + bit in CAL_IRQ_STATUS
  localparam int unsigned CAL_IRQ_CONVERGED = 0;
  localparam int unsigned CAL_IRQ_FREEZE_ON = 1;
  localparam int unsigned CAL_IRQ_FREEZE_OFF = 2;
  localparam int unsigned CAL_IRQ_TRIM_RANGE = 3;
  localparam int unsigned CAL_IRQ_TRIM_TIMEOUT = 4;
  localparam int unsigned CAL_IRQ_TAP_RANGE = 5;
  localparam int unsigned CAL_IRQ_W = 6;

  // Freeze reason bits of CAL_STATUS, also the qualifier's verdict bits
  localparam int unsigned FREEZE_REASON_W = 3;
  localparam int unsigned FREEZE_OVERLOAD = 0;
  localparam int unsigned FREEZE_POWER = 1;
  localparam int unsigned FREEZE_TONE = 2;

  // Alignment configuration, taken by the FSM at an alignment start
  typedef struct packed {
    logic [3:0]            edges_n;
    sysref_mode_e          mode;
    lock_policy_e          policy;
    margin_side_e          margin_side;
    logic [3:0]            ref_periods;
    logic [3:0]            move_confirm;
    logic [MAX_CH-1:0]     ch_enable;
    logic [MAX_GROUPS-1:0] pair_mode;
    logic [FRAME_W-1:0]    frame_len_m1;
    logic [MFRAME_W-1:0]   mframe_len_m1;
    logic [RELEASE_W-1:0]  release_point;
    logic [OCC_W-1:0]      occ_min;
    logic [OCC_W-1:0]      occ_max;
    logic [15:0]           settle_time;
    logic [15:0]           ack_timeout;
    logic [15:0]           search_timeout;
  } align_cfg_t;

  // Skew monitor configuration, shadowed
  typedef struct packed {
    logic [15:0]              window_frames;
    logic [OCC_SAMPLES_W-1:0] drift_max;
    logic [OCC_SAMPLES_W-1:0] occ_low;
    logic [OCC_SAMPLES_W-1:0] occ_high;
  } skew_cfg_t;

  // Per-channel skew monitor readout
  typedef struct packed {
    logic [OCC_SAMPLES_W-1:0] last;
    logic [OCC_SAMPLES_W-1:0] lock_ref;
    logic [OCC_SAMPLES_W-1:0] max;
    logic [OCC_SAMPLES_W-1:0] min;
  } skew_stat_t;

  // Alignment status, as read in ALIGN_STATUS
  typedef struct packed {
    align_state_e state;
    align_cause_e cause;
    logic         locked;
    logic         aligned;
    logic [2:0]   ref_lane;
    logic [3:0]   edge_count;
    logic [3:0]   divreset_tries;
  } align_status_t;

  // SYSREF capture status, as read in SYSREF_STATUS
  typedef struct packed {
    logic [2:0] last_lane_nominal;
    logic [2:0] last_lane_resolved;
    logic [1:0] last_delta;          // resolved minus nominal, two's complement
    logic       last_margin;
    logic       armed;
  } sysref_status_t;

  // Calibration group configuration, shadowed
  typedef struct packed {
    logic        enable;
    logic        hold;
    logic [3:0]  window_log2_m10;
    logic [7:0]  track_interval;
    logic        offset_en;
    logic        gain_en;
    logic        skew_en;
    logic        tap_en;
    logic [31:0] gear_offset;
    logic [31:0] gear_gain;
    logic [31:0] gear_skew;
    logic [7:0]  reversals_shift;
    logic [7:0]  reversals_converge;
    logic [3:0]  skew_average;
    logic [15:0] qual_ovr_thresh;
    logic [31:0] qual_power_thresh;
    logic [15:0] qual_tone_c;
    logic [7:0]  trim_center;
    logic [7:0]  trim_min;
    logic [7:0]  trim_max;
    logic [7:0]  trim_ack_timeout;
    logic [31:0] gear_tap;
    logic [10:0] tap_clamp;
    logic [7:0]  tap_spread;
  } cal_cfg_t;

  // Calibration group status
  typedef struct packed {
    cal_state_e                 state;
    logic [1:0]                 gear_offset;
    logic [1:0]                 gear_gain;
    logic [1:0]                 gear_skew;
    logic                       frozen;
    logic [FREEZE_REASON_W-1:0] freeze_reason;
    logic                       converged;
    logic [1:0]                 set_track;
    logic [1:0]                 set_running;
    logic [1:0]                 set_late;
    logic [1:0]                 gear_tap;
    logic [31:0]                windows;
  } cal_status_t;

endpackage
