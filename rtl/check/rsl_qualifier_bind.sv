// Attach the qualifier cover points
bind rsl_qualifier rsl_qualifier_chk u_qualifier_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .even_result(phase_q == PH_TEST && count_q == T_EVEN_RESULT),
    .odd_result (phase_q == PH_TEST && count_q == T_ODD_RESULT),
    .result     (wide_result),
    .margin     (margin_q),
    .power      (power_q),
    .rest       (rest_q)
);
