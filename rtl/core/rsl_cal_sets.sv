// Loop state of the two reference sets of a calibration group. We keep each
// set's verdict, overload and band flags, its ACQUIRE or TRACK state and its
// count of windows in ACQUIRE, and judge from them which sets pass a window,
// which are frozen or late and when the bandwidth loop is due. The group
// status word is built here from the same state.
module rsl_cal_sets
  import rsl_pkg::*;
#(
    parameter int unsigned LATE_WINDOWS = 512
) (
    input logic clk,
    input logic rst_n,

    // Group control
    input logic enable,  // read by the bound checker only
    input logic restart,
    input logic requalify,
    input logic running,
    input logic holding,
    input logic pair_mode,
    input logic tap_en,
    input logic gears_reset,
    input logic [1:0] set_enabled,
    input logic [1:0] set_running,

    // Window in hand
    input logic            window_tap_en,
    input logic            window_gain_en,
    input logic            window_skew_en,
    input logic            window_pair,
    input logic [1:0]      kind,
    input logic [1:0]      set_used,
    input logic [1:0]      finished,
    input logic [1:0]      forget,
    input logic            qualified,
    input logic [1:0][2:0] qual_reasons,
    input logic            counted,

    // Update datapath
    input logic [1:0][3:0][1:0] gear,
    input logic [1:0]           set_converged,

    output logic        [1:0] set_pass,
    output logic        [1:0] squares_valid,
    output logic        [1:0] set_track,
    output logic        [1:0] converge_now,
    output logic              tracking_rate,
    output logic              all_verdicts_frozen,
    output logic              any_frozen,
    output logic              frozen,
    output logic              loop_due,
    output logic        [1:0] rule_take,
    output cal_status_t       cal_status
);

  localparam int unsigned LATE_W = $clog2(LATE_WINDOWS + 1);

  // Loop state per reference set
  logic [1:0] verdict_valid_q;
  logic [1:0][2:0] verdict_q;
  logic [1:0] overloaded_q;
  logic [1:0] band_failed_q;
  logic [1:0] squares_valid_q;
  logic [1:0] set_track_q;
  logic [1:0][LATE_W-1:0] acquire_count_q;
  logic [1:0] set_late;
  logic frozen_q;

  for (genvar s = 0; s < 2; s++) begin : g_late
    assign set_late[s] = !set_track_q[s] && acquire_count_q[s] == LATE_W'(LATE_WINDOWS);
  end

  assign squares_valid = squares_valid_q;
  assign set_track = set_track_q;
  assign frozen = frozen_q;

  // Verdicts of the sets that finished the window
  always_comb begin
    all_verdicts_frozen = 1'b1;
    any_frozen = 1'b0;
    for (int s = 0; s < 2; s++) begin
      set_pass[s] = finished[s] && verdict_valid_q[s] && verdict_q[s] == '0 && !overloaded_q[s] &&
          !band_failed_q[s];
      if (finished[s] && (!verdict_valid_q[s] || verdict_q[s] == '0)) begin
        all_verdicts_frozen = 1'b0;
      end
      if (set_used[s] && set_running[s] &&
          ((verdict_valid_q[s] && verdict_q[s] != '0) || overloaded_q[s] || band_failed_q[s])) begin
        any_frozen = 1'b1;
      end
    end
  end

  // Bandwidth loop readiness. After an adjacent window, lateness is judged as the
  // count cycle will leave it.
  logic loop_on;
  logic [1:0] set_frozen, set_ready, late_judged;

  assign loop_on = window_tap_en && !window_pair;

  always_comb begin
    loop_due = 1'b0;
    for (int s = 0; s < 2; s++) begin
      set_frozen[s] = (verdict_valid_q[s] && verdict_q[s] != '0) || overloaded_q[s] ||
          band_failed_q[s];
      set_ready[s] = set_used[s] && set_running[s] && !set_frozen[s] && !late_judged[s] &&
          (!window_gain_en || gear[s][1] == LAST_GEAR) &&
          (!window_skew_en || gear[s][2] == LAST_GEAR);
      rule_take[s] = set_pass[s] && set_ready[s];
      if (set_ready[s]) begin
        loop_due = loop_on;
      end
    end
    for (int s = 0; s < 2; s++) begin
      if (set_used[s] && set_running[s] && !set_frozen[s] && !late_judged[s] && !set_ready[s]) begin
        loop_due = 1'b0;
      end
    end
  end

  // Finish of a window. The gap follows when every set that finished the window
  // is in TRACK, late, or frozen by its verdict or the band test.
  logic [1:0] late_now;

  always_comb begin
    tracking_rate = finished != '0;
    for (int s = 0; s < 2; s++) begin
      converge_now[s] = finished[s] && !set_track_q[s] && set_converged[s];
      late_now[s] = finished[s] && !set_track_q[s] &&
          acquire_count_q[s] >= LATE_W'(LATE_WINDOWS - 1);
      if (finished[s] && !(set_track_q[s] || converge_now[s] || late_now[s] ||
                           (verdict_valid_q[s] && verdict_q[s] != '0) ||
                           band_failed_q[s])) begin
        tracking_rate = 1'b0;
      end
    end
  end

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      late_judged[s] = kind == KIND_ADJACENT ? (set_late[s] || late_now[s]) && !converge_now[s] :
          set_late[s];
    end
  end

  // Set state. The group restart and leaving HOLD come last and take precedence
  // over the window's results.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict_valid_q <= '0;
      verdict_q       <= '0;
      overloaded_q    <= '0;
      band_failed_q   <= '0;
      squares_valid_q <= '0;
      set_track_q     <= '0;
      acquire_count_q <= '0;
      frozen_q        <= 1'b0;
    end else begin
      verdict_valid_q <= verdict_valid_q & ~forget;
      overloaded_q    <= overloaded_q & ~forget;
      squares_valid_q <= squares_valid_q & ~forget;

      if (qualified) begin
        for (int s = 0; s < 2; s++) begin
          if (finished[s] && kind == KIND_QUAL) begin
            verdict_valid_q[s] <= 1'b1;
            verdict_q[s]       <= qual_reasons[s];
            overloaded_q[s]    <= 1'b0;
            squares_valid_q[s] <= 1'b0;
          end else if (finished[s]) begin
            overloaded_q[s] <= qual_reasons[s][FREEZE_OVERLOAD];
            if (kind == KIND_SQUARES) begin
              band_failed_q[s] <= qual_reasons[s][FREEZE_TONE];
              squares_valid_q[s] <= verdict_valid_q[s] && verdict_q[s] == '0 &&
                  !qual_reasons[s][FREEZE_OVERLOAD] && !qual_reasons[s][FREEZE_TONE];
            end
          end
        end
      end

      if (counted) begin
        frozen_q <= any_frozen;
        for (int s = 0; s < 2; s++) begin
          if (converge_now[s]) begin
            set_track_q[s] <= 1'b1;
          end
          if (finished[s] && !set_track_q[s] && acquire_count_q[s] != LATE_W'(LATE_WINDOWS)) begin
            acquire_count_q[s] <= acquire_count_q[s] + 1'b1;
          end
        end
      end

      if (restart) begin
        set_track_q     <= '0;
        acquire_count_q <= '0;
      end
      if (restart || requalify) begin
        verdict_valid_q <= '0;
        overloaded_q    <= '0;
        band_failed_q   <= '0;
        squares_valid_q <= '0;
      end
    end
  end

  // Status: TRACK and CONVERGED over the enabled sets and gears over the running
  // ones, each falling back to every set when none qualifies. FREEZE_REASON is
  // over the running sets only. Gears read 0 until the group restart is made,
  // which restarts the gears of both sets.
  logic [1:0] present;
  logic [1:0] status_sets, gear_sets;
  logic converged;

  assign present = pair_mode ? 2'b01 : 2'b11;
  assign status_sets = set_enabled != '0 ? set_enabled : present;
  assign gear_sets = set_running != '0 ? set_running : present;
  assign converged = (set_track_q & status_sets) == status_sets;

  always_comb begin
    cal_status = '0;
    if (running) begin
      cal_status.state = converged ? CAL_TRACK : CAL_ACQUIRE;
    end else if (holding) begin
      cal_status.state = CAL_HOLD;
    end else begin
      cal_status.state = CAL_IDLE;
    end
    cal_status.frozen = frozen_q;
    cal_status.converged = converged;
    cal_status.set_track = set_track_q & present;
    cal_status.set_running = set_running;
    cal_status.set_late = set_late & present;
    cal_status.gear_offset = LAST_GEAR;
    cal_status.gear_gain = LAST_GEAR;
    cal_status.gear_skew = LAST_GEAR;
    cal_status.gear_tap = LAST_GEAR;
    for (int s = 0; s < 2; s++) begin
      if (gear_sets[s]) begin
        if (gear[s][3] < cal_status.gear_tap) cal_status.gear_tap = gear[s][3];
        if (gear[s][0] < cal_status.gear_offset) cal_status.gear_offset = gear[s][0];
        if (gear[s][1] < cal_status.gear_gain) cal_status.gear_gain = gear[s][1];
        if (gear[s][2] < cal_status.gear_skew) cal_status.gear_skew = gear[s][2];
      end
      if (set_running[s]) begin
        if (verdict_valid_q[s]) cal_status.freeze_reason = cal_status.freeze_reason | verdict_q[s];
        if (overloaded_q[s]) cal_status.freeze_reason[FREEZE_OVERLOAD] = 1'b1;
        if (band_failed_q[s]) cal_status.freeze_reason[FREEZE_TONE] = 1'b1;
      end
    end
    if (gears_reset) begin
      cal_status.gear_offset = 2'd0;
      cal_status.gear_gain   = 2'd0;
      cal_status.gear_skew   = 2'd0;
      cal_status.gear_tap    = 2'd0;
    end
    if (pair_mode || !tap_en) begin
      cal_status.gear_tap = 2'd0;
    end
  end

endmodule
