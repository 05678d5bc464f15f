// Attach the qualifier cover points
bind rsl_qualifier rsl_qualifier_chk #(
    .WIDE_W(WIDE_W)
) u_qualifier_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .even_result(phase_q == PH_TEST && count_q == T_EVEN_RESULT),
    .odd_result (phase_q == PH_TEST && count_q == T_ODD_RESULT),
    .result     (wide_result),
    .margin     (margin_q),
    .power      (WIDE_W'(power_q)),
    .rest       (WIDE_W'(rest_q)),
    .even_term  (WIDE_W'(dsq_q)),
    .odd_term   (WIDE_W'(ssq_q) - WIDE_W'(dc_q))
);
