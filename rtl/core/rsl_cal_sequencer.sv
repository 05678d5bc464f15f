// Calibration sequencer of one group (channels 2*GROUP and 2*GROUP+1). The group
// runs IDLE, RUN and HOLD, and within RUN each reference set is in ACQUIRE or
// TRACK on its own. Windows are requested for the running sets in the rotation
// qualifier, squares, adjacent, and after each window the bank goes to the
// qualifier and then to the update datapath for the sets that finished it. Once
// the gain and skew loops are at their last gear, the bandwidth rule engine runs
// after each adjacent window and a bandwidth window follows it. New offsets,
// gains and taps are offered to the two corrections and trim moves go to the
// trim controller before the next window may start.
module rsl_cal_sequencer
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES  = 8,
    // Names the group at the top level only, the logic is the same for every group
    // verilator lint_off UNUSEDPARAM
    parameter  int unsigned GROUP      = 0,
    // verilator lint_on UNUSEDPARAM
    localparam int unsigned SUBADC_W   = $clog2(2 * NUM_LANES),
    localparam int unsigned QUANTITY_W = 3,
    localparam int unsigned RESULT_W   = 54
) (
    input logic clk,
    input logic rst_n,

    rsl_stats_if.seq stats,
    rsl_coef_if.src coef_a,
    rsl_coef_if.src coef_b,
    rsl_trim_if.seq trim,
    rsl_cal_tap_if.seq rule,

    // Group configuration and the codes the trim controller holds
    input logic                                      pair_mode,
    input cal_cfg_t                                  cal_cfg,
    input logic     [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code,

    // Committed manual taps, which the loops load with the coefficients
    input logic [1:0][NUM_LANES-1:0][TAP_W-1:0] manual_tap,

    // Channels enabled in the applied CH_ENABLE and write sides running
    input logic [1:0] ch_enabled,
    input logic [1:0] ch_running,

    // Qualifier
    output logic                                        qual_start,
    output logic                                        qual_full,
    output logic                                        qual_band,
    output logic                                        qual_pair_mode,
    output logic                  [           3:0]      qual_window_log2_m10,
    output logic                  [          15:0]      qual_ovr_thresh,
    output logic                  [          31:0]      qual_power_thresh,
    output logic                  [          15:0]      qual_tone_c,
    input  logic                                        qual_read_en,
    input  logic                  [  SUBADC_W-1:0]      qual_read_subadc,
    input  logic                  [QUANTITY_W-1:0]      qual_read_quantity,
    output logic signed           [  RESULT_W-1:0]      qual_read_data,
    input  logic                                        qual_busy,
    input  logic                                        qual_done,
    input  logic                  [           1:0][2:0] qual_reasons,
           rsl_cal_arith_if.owner                       qual_arith,

    // Status and events
    output cal_status_t                 cal_status,
    output logic        [CAL_IRQ_W-1:0] evt_cal,
    output logic                        evt_window
);

  // Signed trim step width of the trim interface
  localparam int unsigned STEP_W = 5;

  // Shared adder at the update's width, multiplier wide enough for both users
  localparam int unsigned ARITH_WIDE_W = 84;
  localparam int unsigned ARITH_MULT_A_W = 20;
  localparam int unsigned ARITH_MULT_B_W = 27;

  localparam int unsigned SETTLE_CYCLES = 256;
  localparam int unsigned SETTLE_W = 9;
  localparam int unsigned GAP_W = 21;
  localparam int unsigned MIN_INTERVAL = 16;
  localparam int unsigned GAP_EXTRA = 512;
  localparam int unsigned GAP_EXTRA_TAP = 1536;

  // Window length codes above 10 run the longest window, 2^20 samples
  localparam logic [3:0] MAX_LOG2_M10 = 4'd10;

  localparam logic [LAG_W-1:0] ADJACENT_LAG = LAG_W'(1);

  // Windows finished in ACQUIRE after which a set is late
  localparam int unsigned LATE_WINDOWS = 512;

  typedef enum logic [3:0] {
    W_OFF,
    W_WAIT,
    W_REQUEST,
    W_RUN,
    W_QUALIFY,
    W_UPDATE_START,
    W_UPDATE_WAIT,
    W_RULE,
    W_RULE_WAIT,
    W_FINISH,
    W_TRIM,
    W_TRIM_WAIT
  } window_e;

  typedef enum logic [1:0] {
    G_IDLE,
    G_RUN,
    G_HOLD
  } group_e;

  // Group state, with ACQUIRE and TRACK kept per set
  group_e group_q;
  logic enable_q, pair_q;
  logic running;

  assign running = group_q == G_RUN;

  // Group control from the live registers
  logic enable_rise, pair_change, hold_enter, hold_leave;

  assign enable_rise = cal_cfg.enable && !enable_q;
  assign pair_change = cal_cfg.enable && enable_q && pair_mode != pair_q && group_q != G_IDLE;
  assign hold_enter = cal_cfg.enable && enable_q && !pair_change && cal_cfg.hold && running;
  assign hold_leave = cal_cfg.enable && enable_q && !pair_change && !cal_cfg.hold &&
      group_q == G_HOLD;

  // Sets that are enabled and running, set 1 is absent in pair mode
  logic [1:0] set_enabled, set_running;

  assign set_enabled = pair_q ? {1'b0, &ch_enabled} : ch_enabled;
  assign set_running = pair_q ? {1'b0, &(ch_enabled & ch_running)} : ch_enabled & ch_running;

  // Window state
  window_e window_q;
  logic [1:0] kind_q;
  cal_cfg_t window_cfg_q;
  logic window_pair_q;
  logic set_q;
  logic [1:0] taking_q;
  logic [1:0] finished_q;

  // Loop state per reference set
  logic [1:0] stopped_q;
  logic [1:0] squares_valid, set_track, converge_now;
  logic tracking_rate, frozen;

  // Timers
  logic [SETTLE_W-1:0] settle_q;
  logic [7:0] gap_rounds_q;
  logic [GAP_W-1:0] gap_cycles_q;
  logic gap_done;

  assign gap_done = gap_rounds_q == '0;

  // Update datapath
  logic update_restart, update_drop_average;
  logic update_start, update_abort, update_active, update_done, clear_changes;
  logic run_offset, run_gain, run_skew;
  logic update_read_en;
  logic [SUBADC_W-1:0] update_read_subadc;
  logic [QUANTITY_W-1:0] update_read_quantity;
  logic [1:0][NUM_LANES-1:0][OFFSET_W-1:0] offset;
  logic [1:0][NUM_LANES-1:0][GAIN_W-1:0] gain;
  logic [1:0][NUM_LANES-1:0][TAP_W-1:0] tap;
  logic [1:0] update_init, coef_changed, skew_updated;
  logic [1:0][NUM_LANES-1:0][STEP_W-1:0] trim_step;
  logic [1:0][3:0][1:0] gear;
  logic [1:0] set_converged;
  logic run_tap, tap_range;

  // Sets of the window and their verdicts
  logic last_set;
  logic [1:0] set_used;
  logic [1:0] set_pass;
  logic all_verdicts_frozen;
  logic any_frozen;

  assign last_set = window_pair_q || set_q || !finished_q[1];
  assign set_used = window_pair_q ? 2'b01 : 2'b11;

  assign run_offset = (kind_q == KIND_SQUARES || kind_q == KIND_ADJACENT) && set_pass[set_q] &&
      window_cfg_q.offset_en;
  assign run_gain = kind_q == KIND_ADJACENT && set_pass[set_q] && squares_valid[set_q] &&
      window_cfg_q.gain_en;
  assign run_skew = kind_q == KIND_ADJACENT && set_pass[set_q] && squares_valid[set_q] &&
      window_cfg_q.skew_en;

  // Bandwidth loop of the window in hand
  logic loop_due;
  logic [1:0] rule_take;
  logic bandwidth_next_q;
  logic long_gap, long_gap_q;
  logic step_valid_q;
  logic [NUM_LANES-1:0][1:0] step_q;
  logic [LAG_W-1:0] lag;

  assign run_tap = kind_q == KIND_BANDWIDTH && rule_take[set_q] && step_valid_q;

  rsl_cal_arith_if #(
      .WIDE_W  (ARITH_WIDE_W),
      .MULT_A_W(ARITH_MULT_A_W),
      .MULT_B_W(ARITH_MULT_B_W)
  ) update_arith ();

  rsl_cal_update #(
      .NUM_LANES(NUM_LANES)
  ) u_update (
      .clk          (clk),
      .rst_n        (rst_n),
      .init         (update_init),
      .restart      (update_restart),
      .clear_taps   (rule.clear),
      .drop_average (update_drop_average),
      .active_offset({coef_b.active_offset, coef_a.active_offset}),
      .active_gain  ({coef_b.active_gain, coef_a.active_gain}),
      .manual_tap   (manual_tap),
      .start        (update_start),
      .abort        (update_abort),
      .set          (set_q),
      .pair_mode    (window_pair_q),
      .shifting     (!set_track[set_q]),
      .run_offset   (run_offset),
      .run_gain     (run_gain),
      .run_skew     (run_skew),
      .run_tap      (run_tap),
      .tap_step     (step_q),
      .cfg          (window_cfg_q),
      .clear_changes(clear_changes),
      .trim_code    (trim_code),
      .read_en      (update_read_en),
      .read_subadc  (update_read_subadc),
      .read_quantity(update_read_quantity),
      .arith        (update_arith.user),
      .read_data    (stats.read_data),
      .active       (update_active),
      .done         (update_done),
      .offset       (offset),
      .gain         (gain),
      .tap          (tap),
      .coef_changed (coef_changed),
      .tap_range    (tap_range),
      .trim_step    (trim_step),
      .skew_updated (skew_updated),
      .gear         (gear),
      .converged    (set_converged)
  );

  // Enable of the update logic, qualifier included, for the duty-cycle count. The
  // rule engine adds its own busy time.
  logic update_en;

  assign update_en = update_active || qual_busy;

  // Result bank, shared with the qualifier and the rule engine. The three never
  // run at once.
  always_comb begin
    if (rule.busy) begin
      stats.read_en = rule.read_en;
      stats.read_subadc = rule.read_subadc;
      stats.read_quantity = rule.read_quantity;
    end else if (qual_busy) begin
      stats.read_en = qual_read_en;
      stats.read_subadc = qual_read_subadc;
      stats.read_quantity = qual_read_quantity;
    end else begin
      stats.read_en = update_read_en;
      stats.read_subadc = update_read_subadc;
      stats.read_quantity = update_read_quantity;
    end
  end

  assign qual_read_data = stats.read_data;
  assign rule.read_data = stats.read_data;

  // Shared adder and multiplier. The qualifier owns them while its busy flop is
  // set, and the update only starts after the qualifier's done.
  rsl_cal_share #(
      .WIDE_W  (ARITH_WIDE_W),
      .MULT_A_W(ARITH_MULT_A_W),
      .MULT_B_W(ARITH_MULT_B_W)
  ) u_share (
      .clk       (clk),
      .rst_n     (rst_n),
      .first_owns(qual_busy),
      .first     (qual_arith),
      .second    (update_arith.owner)
  );

  // Window requests. A set that stops while its window runs drops out of it.
  assign stats.enable = running;
  assign stats.request = window_q == W_REQUEST;
  assign stats.kind = kind_q;
  assign stats.lag = lag;
  assign stats.window_log2_m10 = window_cfg_q.window_log2_m10;
  assign stats.pair_mode = window_pair_q;
  assign stats.take = taking_q & set_running;

  // Qualifier request
  assign qual_start = window_q == W_RUN && running && !pair_change && stats.done && !stats.discarded;
  assign qual_full = kind_q == KIND_QUAL;
  assign qual_band = kind_q == KIND_SQUARES;
  assign qual_pair_mode = window_pair_q;
  assign qual_window_log2_m10 = window_cfg_q.window_log2_m10;
  assign qual_ovr_thresh = window_cfg_q.qual_ovr_thresh;
  assign qual_power_thresh = window_cfg_q.qual_power_thresh;
  assign qual_tone_c = window_cfg_q.qual_tone_c;

  // Start conditions of the next window
  logic may_start;

  assign may_start = running && !stats.busy && !trim.busy && !rule.busy && settle_q == '0 &&
      gap_done && set_running != '0;

  // Window being processed, and whether ENABLE or the pair mode has dropped it
  logic processing;
  logic drop_q, dropping;

  assign processing = window_q == W_QUALIFY || window_q == W_UPDATE_START ||
      window_q == W_UPDATE_WAIT || window_q == W_RULE || window_q == W_RULE_WAIT ||
      window_q == W_FINISH;
  assign dropping = drop_q || !cal_cfg.enable || pair_change;

  // Update requests. A dropped window stops the update at once, so that no gear,
  // count, coefficient, trim or partial sum moves after ENABLE falls or the pair
  // mode changes. Results that come in as ENABLE falls start no loop either.
  logic results_taken;

  assign results_taken = qual_start && !dropping;
  assign update_start  = window_q == W_UPDATE_START && !dropping;
  assign update_abort  = dropping;
  assign clear_changes = results_taken;

  // The loops restart as the next window finishes, and each channel loads the set
  // its correction used in the first window that its own set finishes.
  logic restart_due_q;
  logic [1:0] load_due_q, load_ready;

  assign load_ready = window_pair_q ? {2{stats.finished[0]}} : stats.finished;
  assign update_init = {2{results_taken}} & load_due_q & load_ready;
  assign update_restart = restart_due_q && results_taken;

  // Leaving HOLD clears the verdicts and rotation once any window in hand is done
  logic requalify_q, requalify;

  assign requalify = (requalify_q || hold_leave) && !processing;
  assign update_drop_average = requalify && !dropping;

  // Tracking interval and gap length of the window just finished
  logic [7:0] interval;
  logic [GAP_W-1:0] gap_period;

  assign interval = window_cfg_q.track_interval < 8'(MIN_INTERVAL) ? 8'(MIN_INTERVAL) :
      window_cfg_q.track_interval;
  assign gap_period = (GAP_W'(1) << (5'd10 + 5'(window_cfg_q.window_log2_m10))) +
      (long_gap ? GAP_W'(GAP_EXTRA_TAP) : GAP_W'(GAP_EXTRA));

  // The rule engine may keep the update enable high for longer in an adjacent
  // window that makes the loop due and in a bandwidth window, so their gap is
  // longer. The count cycle loads the gap before the flag is registered.
  assign long_gap = window_q == W_FINISH ? kind_q == KIND_BANDWIDTH || bandwidth_next_q :
      long_gap_q;

  // Rule engine. Its state and the tap gears restart with the other gears, when
  // HOLD clears and whenever a window start reads TAP_EN clear. A start in the
  // cycle of a pair-mode change leaves the clear to the restart that follows,
  // so the loop state stays put in that cycle.
  logic window_start;

  assign window_start = window_q == W_WAIT && may_start && !pair_change;

  assign rule.clear = update_restart || update_drop_average || (window_start && !cal_cfg.tap_en);
  assign rule.start = window_q == W_RULE && rule_take[set_q] && !rule.busy && !dropping;
  assign rule.set = set_q;
  assign rule.lag = kind_q == KIND_BANDWIDTH ? lag : ADJACENT_LAG;
  assign rule.taps = tap[set_q];
  assign rule.spread = window_cfg_q.tap_spread;

  rsl_cal_lags #(
      .NUM_LANES(NUM_LANES)
  ) u_lags (
      .clk    (clk),
      .rst_n  (rst_n),
      .clear  (rule.clear),
      .advance(window_q == W_FINISH && !dropping && kind_q == KIND_BANDWIDTH),
      .lag    (lag)
  );

  // Sets that lose their verdict and squares window. A set that stopped is cleared
  // between windows, even when it ran again in the meantime. A taking set is
  // cleared when its window is discarded or ends without it.
  logic between_windows;
  logic window_dropped;
  logic [1:0] forget;

  assign between_windows = window_q == W_OFF || window_q == W_WAIT;
  assign window_dropped = (window_q == W_REQUEST || window_q == W_RUN) && running &&
      stats.discarded;
  assign forget = ({2{between_windows}} & (stopped_q | ~set_running)) |
      ({2{window_dropped}} & taking_q) | ({2{qual_start}} & taking_q & ~stats.finished);

  // Loop state of the two sets, and the status word
  rsl_cal_sets #(
      .LATE_WINDOWS(LATE_WINDOWS)
  ) u_sets (
      .clk                (clk),
      .rst_n              (rst_n),
      .enable             (cal_cfg.enable),
      .restart            (enable_rise || pair_change),
      .requalify          (requalify && cal_cfg.enable),
      .running            (running),
      .holding            (group_q == G_HOLD),
      .pair_mode          (pair_q),
      .tap_en             (cal_cfg.tap_en),
      .gears_reset        (restart_due_q),
      .set_enabled        (set_enabled),
      .set_running        (set_running),
      .window_tap_en      (window_cfg_q.tap_en),
      .window_gain_en     (window_cfg_q.gain_en),
      .window_skew_en     (window_cfg_q.skew_en),
      .window_pair        (window_pair_q),
      .kind               (kind_q),
      .set_used           (set_used),
      .finished           (finished_q),
      .forget             (forget),
      .qualified          (window_q == W_QUALIFY && qual_done && !dropping),
      .qual_reasons       (qual_reasons),
      .counted            (window_q == W_FINISH && !dropping),
      .gear               (gear),
      .set_converged      (set_converged),
      .set_pass           (set_pass),
      .squares_valid      (squares_valid),
      .set_track          (set_track),
      .converge_now       (converge_now),
      .tracking_rate      (tracking_rate),
      .all_verdicts_frozen(all_verdicts_frozen),
      .any_frozen         (any_frozen),
      .frozen             (frozen),
      .loop_due           (loop_due),
      .rule_take          (rule_take),
      .cal_status         (cal_status)
  );

  // Sequencing
  logic [1:0] coef_offer_q;
  logic [CAL_IRQ_W-1:0] evt_q;
  logic evt_window_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_q          <= G_IDLE;
      enable_q         <= 1'b0;
      pair_q           <= 1'b0;
      window_q         <= W_OFF;
      kind_q           <= KIND_QUAL;
      window_cfg_q     <= '0;
      window_pair_q    <= 1'b0;
      set_q            <= 1'b0;
      taking_q         <= '0;
      finished_q       <= '0;
      stopped_q        <= '0;
      settle_q         <= '0;
      gap_rounds_q     <= '0;
      gap_cycles_q     <= '0;
      coef_offer_q     <= '0;
      evt_q            <= '0;
      evt_window_q     <= 1'b0;
      drop_q           <= 1'b0;
      restart_due_q    <= 1'b0;
      load_due_q       <= '0;
      requalify_q      <= 1'b0;
      bandwidth_next_q <= 1'b0;
      long_gap_q       <= 1'b0;
      step_valid_q     <= 1'b0;
      step_q           <= '0;
    end else begin
      enable_q      <= cal_cfg.enable;
      pair_q        <= pair_mode;
      coef_offer_q  <= '0;
      evt_q         <= '0;
      evt_window_q  <= 1'b0;

      // Deferred restarts
      restart_due_q <= (restart_due_q && !results_taken) || enable_rise || pair_change;
      load_due_q    <= (load_due_q & ~update_init) | {2{enable_rise || pair_change}};
      requalify_q   <= (requalify_q || hold_leave) && !requalify;
      if (processing || window_q == W_RUN) begin
        drop_q <= dropping && window_q != W_FINISH;
      end else begin
        drop_q <= 1'b0;
      end

      // Timers. The commit that sets ENABLE also loads the manual trims, so the
      // settle wait starts with ENABLE and restarts while any load we did not
      // ask for is in flight.
      if (enable_rise || (trim.busy && window_q != W_TRIM_WAIT)) begin
        settle_q <= SETTLE_W'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      if (!gap_done) begin
        if (gap_cycles_q == GAP_W'(1)) begin
          gap_rounds_q <= gap_rounds_q - 1'b1;
          gap_cycles_q <= gap_period;
        end else begin
          gap_cycles_q <= gap_cycles_q - 1'b1;
        end
      end

      // Sets that stopped since the last window
      stopped_q <= stopped_q | (set_used & ~set_running);
      if (between_windows) begin
        stopped_q <= '0;
      end

      case (window_q)
        W_OFF: begin
          if (running) begin
            window_q <= W_WAIT;
          end
        end

        W_WAIT: begin
          if (!running) begin
            window_q <= W_OFF;
          end else if (may_start) begin
            window_cfg_q <= cal_cfg;
            if (kind_q == KIND_BANDWIDTH && !cal_cfg.tap_en) begin
              kind_q <= KIND_QUAL;
            end
            if (cal_cfg.window_log2_m10 > MAX_LOG2_M10) begin
              window_cfg_q.window_log2_m10 <= MAX_LOG2_M10;
            end
            window_pair_q <= pair_mode;
            taking_q      <= set_running;
            window_q      <= W_REQUEST;
          end
        end

        W_REQUEST, W_RUN: begin
          if (!running) begin
            window_q <= W_OFF;
          end else if (stats.discarded) begin
            window_q <= W_WAIT;
          end else if (window_q == W_REQUEST && stats.started) begin
            window_q <= W_RUN;
          end else if (window_q == W_RUN && stats.done) begin
            finished_q <= stats.finished & set_used;
            window_q   <= W_QUALIFY;
          end
        end

        W_QUALIFY: begin
          if (qual_done && dropping) begin
            window_q <= W_FINISH;
          end else if (qual_done) begin
            set_q    <= !finished_q[0];
            window_q <= kind_q == KIND_BANDWIDTH ? W_RULE : W_UPDATE_START;
          end
        end

        W_UPDATE_START: begin
          window_q <= dropping ? W_FINISH : W_UPDATE_WAIT;
        end

        W_UPDATE_WAIT: begin
          if (dropping) begin
            window_q <= W_FINISH;
          end else if (update_done) begin
            if (!last_set) begin
              set_q    <= 1'b1;
              window_q <= kind_q == KIND_BANDWIDTH ? W_RULE : W_UPDATE_START;
            end else if (kind_q == KIND_ADJACENT && loop_due) begin
              bandwidth_next_q <= 1'b1;
              set_q            <= !rule_take[0];
              window_q         <= W_RULE;
            end else begin
              window_q <= W_FINISH;
            end
          end
        end

        // The rule runs the adjacent window's share for each ready set that
        // updated from it, or a bandwidth window for each ready set that may
        // step. A set that takes no part is passed over.
        W_RULE: begin
          if (dropping) begin
            window_q <= W_FINISH;
          end else if (!rule_take[set_q]) begin
            step_valid_q <= 1'b0;
            if (kind_q == KIND_BANDWIDTH) begin
              window_q <= W_UPDATE_START;
            end else if (!set_q && rule_take[1]) begin
              set_q <= 1'b1;
            end else begin
              window_q <= W_FINISH;
            end
          end else if (!rule.busy) begin
            window_q <= W_RULE_WAIT;
          end
        end

        W_RULE_WAIT: begin
          if (dropping) begin
            window_q <= W_FINISH;
          end else if (rule.done) begin
            step_valid_q <= rule.step_valid;
            step_q       <= rule.step;
            if (kind_q == KIND_BANDWIDTH) begin
              window_q <= W_UPDATE_START;
            end else if (!set_q && rule_take[1]) begin
              set_q    <= 1'b1;
              window_q <= W_RULE;
            end else begin
              window_q <= W_FINISH;
            end
          end
        end

        // A window dropped while it was processed leaves no trace
        W_FINISH: begin
          if (dropping) begin
            bandwidth_next_q <= 1'b0;
            window_q <= running ? W_WAIT : W_OFF;
          end else begin
            evt_window_q              <= 1'b1;
            evt_q[CAL_IRQ_FREEZE_ON]  <= any_frozen && !frozen;
            evt_q[CAL_IRQ_FREEZE_OFF] <= !any_frozen && frozen;
            evt_q[CAL_IRQ_CONVERGED]  <= converge_now != '0;
            evt_q[CAL_IRQ_TAP_RANGE]  <= tap_range;

            long_gap_q                <= long_gap;
            bandwidth_next_q          <= 1'b0;
            if (kind_q == KIND_ADJACENT && bandwidth_next_q) begin
              kind_q <= KIND_BANDWIDTH;
            end else if (kind_q == KIND_ADJACENT || kind_q == KIND_BANDWIDTH ||
                         (kind_q == KIND_QUAL && all_verdicts_frozen)) begin
              kind_q <= KIND_QUAL;
            end else begin
              kind_q <= kind_q + 1'b1;
            end

            if (tracking_rate) begin
              gap_rounds_q <= interval - 1'b1;
              gap_cycles_q <= gap_period;
            end

            coef_offer_q <= coef_changed;
            if (skew_updated != '0) begin
              window_q <= W_TRIM;
            end else begin
              window_q <= running ? W_WAIT : W_OFF;
            end
          end
        end

        // The update is withdrawn when ENABLE falls, because the commit that
        // clears it loads the manual trims. A load already taken completes, and
        // its applied pulse is ignored once we have left.
        W_TRIM: begin
          if (!cal_cfg.enable) begin
            window_q <= W_OFF;
          end else if (!trim.busy) begin
            window_q <= W_TRIM_WAIT;
          end
        end

        W_TRIM_WAIT: begin
          if (!cal_cfg.enable) begin
            window_q <= W_OFF;
          end else if (trim.applied) begin
            if (trim.loaded) begin
              settle_q <= SETTLE_W'(SETTLE_CYCLES);
            end
            window_q <= running ? W_WAIT : W_OFF;
          end
        end

        default: begin
          window_q <= W_OFF;
        end
      endcase

      // Register control acts at once and takes precedence over the window
      if (!cal_cfg.enable) begin
        group_q <= G_IDLE;
      end else if (enable_rise) begin
        group_q      <= cal_cfg.hold ? G_HOLD : G_RUN;
        requalify_q  <= 1'b0;
        kind_q       <= KIND_QUAL;
        gap_rounds_q <= '0;
      end else if (pair_change) begin
        kind_q       <= KIND_QUAL;
        gap_rounds_q <= '0;
        requalify_q  <= 1'b0;
        if (window_q == W_REQUEST || window_q == W_RUN) begin
          window_q <= W_WAIT;
        end
      end else if (hold_enter) begin
        group_q <= G_HOLD;
      end else if (hold_leave) begin
        group_q <= G_RUN;
      end

      if (requalify && cal_cfg.enable && !enable_rise && !pair_change) begin
        kind_q       <= KIND_QUAL;
        gap_rounds_q <= '0;
      end
    end
  end

  // Offers and trim moves
  assign coef_a.update = coef_offer_q[0] && group_q != G_IDLE;
  assign coef_a.offset = offset[0];
  assign coef_a.gain = gain[0];
  assign coef_a.tap = tap[0];
  assign coef_b.update = coef_offer_q[1] && group_q != G_IDLE;
  assign coef_b.offset = offset[1];
  assign coef_b.gain = gain[1];
  assign coef_b.tap = tap[1];

  assign trim.update = window_q == W_TRIM && cal_cfg.enable;
  assign trim.update_ch = skew_updated;
  assign trim.pair_mode = window_pair_q;
  assign trim.step = trim_step;

  assign evt_cal = evt_q;
  assign evt_window = evt_window_q;

endmodule
