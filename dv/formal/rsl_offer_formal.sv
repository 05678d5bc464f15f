// Formal harness of the coefficient offers of rsl_cal_sequencer. The update
// datapath is left out as a black box, so its results are free, and so are
// the statistics, qualifier and trim controller answers.
module rsl_offer_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 4
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   pair_mode,
    input cal_cfg_t                               cal_cfg,
    input logic     [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,
    input logic                                   qual_read_en,
    input logic     [$clog2(2*NUM_LANES)-1:0]     qual_read_subadc,
    input logic     [2:0]                         qual_read_quantity,
    input logic                                   qual_busy,
    input logic                                   qual_done,
    input logic     [1:0][2:0]                    qual_reasons
);

  rsl_stats_if #(.NUM_LANES(NUM_LANES)) stats ();
  rsl_coef_if #(.NUM_LANES(NUM_LANES)) coef[2] ();
  rsl_trim_if #(.NUM_LANES(NUM_LANES)) trim ();
  rsl_cal_tap_if #(.NUM_LANES(NUM_LANES)) rule ();
  rsl_cal_arith_if qual_arith ();

  logic                 qual_start;
  logic                 qual_full;
  logic                 qual_pair_mode;
  logic [3:0]           qual_window_log2_m10;
  logic [15:0]          qual_ovr_thresh;
  logic [31:0]          qual_power_thresh;
  logic [15:0]          qual_tone_c;
  logic signed [53:0]   qual_read_data;
  cal_status_t          cal_status;
  logic [CAL_IRQ_W-1:0] evt_cal;
  logic                 evt_window;

  rsl_cal_sequencer #(
      .NUM_LANES(NUM_LANES)
  ) u_sequencer (
      .clk                 (clk),
      .rst_n               (rst_n),
      .stats               (stats.seq),
      .coef_a              (coef[0].src),
      .coef_b              (coef[1].src),
      .trim                (trim.seq),
      .rule                (rule.seq),
      .pair_mode           (pair_mode),
      .cal_cfg             (cal_cfg),
      .trim_code           (trim_code),
      .qual_start          (qual_start),
      .qual_full           (qual_full),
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

  // Environment: a reset first, then ENABLE and HOLD change at any cycle
  logic init_q = 1'b1;
  logic enable_q;

  always_ff @(posedge clk) begin
    init_q   <= 1'b0;
    enable_q <= rst_n && cal_cfg.enable;
  end

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // The top level passes the sequencer's offers while ENABLE is set and the
  // register block's otherwise. The sequencer may offer only while it owns the
  // correction, or in the cycle ENABLE falls, in which the interface
  // specification gives the offer to the register block's commit.
  always_comb begin
    if (!init_q && rst_n) begin
      if (coef[0].update || coef[1].update) assert (cal_cfg.enable || enable_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      cover (coef[0].update && cal_cfg.enable);
      cover (coef[1].update && !cal_cfg.enable);
    end
  end

endmodule
