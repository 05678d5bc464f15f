// Assertions of the bandwidth rule's back half
module rsl_cal_bw_back_chk
  import rsl_bw_back_pkg::*;
#(
    parameter int unsigned JOB_W = 6
) (
    input logic clk,
    input logic rst_n,

    input logic               busy,
    input logic               issue_valid,
    input logic               return_valid,
    input logic   [JOB_W-1:0] return_job,
    input phase_e             return_phase,
    input logic               wide_operate,
    input logic               state_write,
    input logic               done
);

  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  logic paired_phase;

  assign paired_phase = return_phase inside {B_GATE, B_TERMS, B_PARTS};

  // The wide sums pair the products of slots 0 and 1, and 2 and 3, of one mode
  a_pair_back_to_back :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      return_valid && paired_phase && !return_job[0] |=>
      return_valid && return_job == $past(
      return_job
  ) + JOB_W'(1) && return_phase == $past(
      return_phase
  ));

  a_issue_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
      (issue_valid || wide_operate) |-> busy);

  a_write_with_done :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) state_write |-> done);

endmodule
