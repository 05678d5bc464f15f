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
  // start as many edges later. Edges at time zero are skipped, because random
  // initial values can give single flops a false edge there. A checker is
  // never synthesized, so it may start from a declared value.
  /* verilator lint_off PROCASSINIT */
  logic       reset_seen = 1'b0;
  logic [2:0] past_valid = '0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) begin
    if (!rst_n && $time > 0) reset_seen <= 1'b1;
    past_valid <= {past_valid[1:0], reset_seen};
  end

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
    a_min_le_max :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skew_stat[ch].min <= skew_stat[ch].max)
    else $error("published minimum above maximum");

    // Markers are at least two beats apart, so one window ends per two cycles at most
    a_drift_pulse :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid[0]) evt_drift[ch] |=> !evt_drift[ch])
    else $error("drift alarm longer than one cycle");

    a_drift_after_marker :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid[2]) evt_drift[ch] |-> $past(
        rd_mark_pop[ch], 3
    ))
    else $error("drift alarm without a marker three cycles earlier");

    // A channel left out of CH_ENABLE or latched free never takes a reference
    a_lock_ref_aligned :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid[2]) $past(
        rst_n
    ) && !$stable(
        skew_stat[ch].lock_ref
    ) |-> $past(
        rd_aligned[ch], 2
    ))
    else $error("LOCK_REF taken on a read side not released in aligned mode");
  end

endmodule
