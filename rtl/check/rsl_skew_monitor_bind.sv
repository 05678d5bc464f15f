// Attach the skew monitor checker
bind rsl_skew_monitor rsl_skew_monitor_chk #(
    .NUM_CH(NUM_CH)
) u_skew_monitor_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .skew_stat  (csr.skew_stat),
    .evt_drift  (csr.evt_drift),
    .rd_mark_pop(mon.rd_mark_pop),
    .rd_aligned (mon.rd_aligned)
);
