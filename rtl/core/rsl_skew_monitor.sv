// Skew monitor.
// Takes each channel's buffer occupancy, in samples, at every popped frame
// marker and keeps the minimum and maximum over WINDOW_FRAMES markers. At the
// end of a window it publishes them and raises a drift alarm if they leave
// OCC_LOW..OCC_HIGH or, after lock, move more than DRIFT_MAX from LOCK_REF.
// Only a read side that the FSM released in aligned mode takes a reference.
module rsl_skew_monitor
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 4
) (
    input logic clk,
    input logic rst_n,

    rsl_align_if.monitor mon,
    rsl_csr_if.skew      csr
);

  skew_cfg_t skew_cfg;

  assign skew_cfg = csr.skew_cfg;

  localparam int unsigned OCC_SIGNED_W = OCC_SAMPLES_W + 1;
  localparam int unsigned WINDOW_W = $bits(skew_cfg.window_frames);

  typedef logic [OCC_SAMPLES_W-1:0] occ_t;
  typedef logic signed [OCC_SIGNED_W-1:0] occ_diff_t;

  // Shared settings
  logic [WINDOW_W-1:0] window_last_q;
  occ_t                drift_max_q;
  occ_t                occ_low_q;
  occ_t                occ_high_q;
  logic                lock_event_q;
  logic                aligned_q;

  // A window of 0 frames behaves as a window of 1
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_last_q <= '0;
      drift_max_q   <= '0;
      occ_low_q     <= '0;
      occ_high_q    <= '1;
      lock_event_q  <= 1'b0;
      aligned_q     <= 1'b0;
    end else begin
      window_last_q <= (skew_cfg.window_frames == '0) ? '0 : skew_cfg.window_frames - 1'b1;
      drift_max_q   <= skew_cfg.drift_max;
      occ_low_q     <= skew_cfg.occ_low;
      occ_high_q    <= skew_cfg.occ_high;
      lock_event_q  <= mon.lock_event;
      aligned_q     <= mon.aligned;
    end
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch

    // Input register
    logic sample_valid_q;
    occ_t sample_q;
    logic released_q;
    logic run_aligned_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        sample_valid_q <= 1'b0;
        sample_q       <= '0;
        released_q     <= 1'b0;
        run_aligned_q  <= 1'b0;
      end else begin
        sample_valid_q <= mon.rd_mark_pop[ch];
        sample_q       <= mon.rd_occ_samples[ch];
        released_q     <= mon.rd_released[ch];
        run_aligned_q  <= mon.rd_aligned[ch];
      end
    end

    // Running window and lock reference
    logic [WINDOW_W-1:0] count_q;
    occ_t                run_min_q;
    occ_t                run_max_q;
    occ_t                next_min;
    occ_t                next_max;
    logic                window_end;
    occ_t                last_q;
    occ_t                lock_ref_q;
    logic                lock_armed_q;
    logic                lock_valid_q;

    assign next_min   = (count_q == '0 || sample_q < run_min_q) ? sample_q : run_min_q;
    assign next_max   = (count_q == '0 || sample_q > run_max_q) ? sample_q : run_max_q;
    assign window_end = sample_valid_q && (count_q >= window_last_q);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        count_q      <= '0;
        run_min_q    <= '0;
        run_max_q    <= '0;
        last_q       <= '0;
        lock_ref_q   <= '0;
        lock_armed_q <= 1'b0;
        lock_valid_q <= 1'b0;
      end else begin
        // A stopped read side starts a new window
        if (!released_q) begin
          count_q <= '0;
        end else if (sample_valid_q) begin
          run_min_q <= next_min;
          run_max_q <= next_max;
          last_q    <= sample_q;
          count_q   <= window_end ? '0 : count_q + 1'b1;
        end

        if (lock_event_q) begin
          lock_armed_q <= 1'b1;
          lock_valid_q <= 1'b0;
        end else if (lock_armed_q && sample_valid_q && run_aligned_q) begin
          lock_armed_q <= 1'b0;
          lock_valid_q <= 1'b1;
          lock_ref_q   <= sample_q;
        end else if (!aligned_q || !run_aligned_q) begin
          lock_valid_q <= 1'b0;
        end
      end
    end

    // Publish and take differences
    logic      publish_q;
    occ_t      stat_min_q;
    occ_t      stat_max_q;
    occ_diff_t below_ref_q;
    occ_diff_t above_ref_q;
    logic      check_ref_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        publish_q   <= 1'b0;
        stat_min_q  <= '0;
        stat_max_q  <= '0;
        below_ref_q <= '0;
        above_ref_q <= '0;
        check_ref_q <= 1'b0;
      end else begin
        publish_q <= window_end && released_q;
        if (window_end && released_q) begin
          stat_min_q  <= next_min;
          stat_max_q  <= next_max;
          below_ref_q <= OCC_SIGNED_W'(lock_ref_q) - OCC_SIGNED_W'(next_min);
          above_ref_q <= OCC_SIGNED_W'(next_max) - OCC_SIGNED_W'(lock_ref_q);
          check_ref_q <= lock_valid_q;
        end
      end
    end

    // Alarm compare
    logic drift_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        drift_q <= 1'b0;
      end else begin
        drift_q <= publish_q && ((stat_min_q < occ_low_q) || (stat_max_q > occ_high_q) ||
            (check_ref_q && ((below_ref_q > OCC_SIGNED_W'(drift_max_q)) ||
                             (above_ref_q > OCC_SIGNED_W'(drift_max_q)))));
      end
    end

    assign csr.skew_stat[ch].min      = stat_min_q;
    assign csr.skew_stat[ch].max      = stat_max_q;
    assign csr.skew_stat[ch].lock_ref = lock_ref_q;
    assign csr.skew_stat[ch].last     = last_q;
    assign csr.evt_drift[ch]          = drift_q;
  end

endmodule
