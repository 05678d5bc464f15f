// Attach the back half checker
bind rsl_cal_bw_back rsl_cal_bw_back_chk #(
    .JOB_W(JOB_W)
) u_back_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .busy        (busy),
    .issue_valid (issue_valid),
    .return_valid(return_valid),
    .return_job  (return_job),
    .return_phase(return_phase),
    .wide_operate(wide_operate),
    .state_write (state_write),
    .done        (done)
);
