// Simulated-time marks for long gate-level runs, a second root next to rsl_top
`timescale 1ps / 1ps
module rsl_gate_progress;
  localparam longint MARK_PS = 500_000;

  initial begin
    forever begin
      #(MARK_PS);
      $display("gate progress: %0d ns simulated", $time / 1000);
    end
  end
endmodule
