// Assertions for the skew monitor
module rsl_skew_monitor_chk
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 4
) (
    input logic                    clk,
    input logic                    rst_n,
    input skew_stat_t [NUM_CH-1:0] skew_stat,
    input logic       [NUM_CH-1:0] evt_drift,
    input logic       [NUM_CH-1:0] rd_mark_pop,
    input logic       [NUM_CH-1:0] rd_aligned
);

  // Checks start after a reset at a real clock edge, and those that look back
  // start as many edges later
  logic reset_seen;
  logic past_valid;
  logic past3_valid;

  rsl_chk_start #(
      .DELAY(0)
  ) u_reset_seen (
      .clk   (clk),
      .rst_n (rst_n),
      .active(reset_seen)
  );

  rsl_chk_start u_past_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  rsl_chk_start #(
      .DELAY(3)
  ) u_past3_valid (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past3_valid)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_min_le_max :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skew_stat[ch].min <= skew_stat[ch].max)
    else $error("published minimum above maximum");

    // Markers are at least two beats apart, so one window ends per two cycles at most
    a_drift_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid) evt_drift[ch] |=> !evt_drift[ch])
    else $error("drift alarm longer than one cycle");

    a_drift_after_marker :
    assert property (@(posedge clk) disable iff (!rst_n || !past3_valid) evt_drift[ch] |-> $past(
        rd_mark_pop[ch], 3
    ))
    else $error("drift alarm without a marker three cycles earlier");

    // A channel left out of CH_ENABLE or latched free never takes a reference
    a_lock_ref_aligned :
    assert property (@(posedge clk) disable iff (!rst_n || !past3_valid) $past(
        rst_n
    ) && !$stable(
        skew_stat[ch].lock_ref
    ) |-> $past(
        rd_aligned[ch], 2
    ))
    else $error("LOCK_REF taken on a read side not released in aligned mode");
  end

endmodule
