// rsl_top for the testbenches, built from the synthesized small netlist. The
// netlist module is renamed to rsl_top_netlist when it is copied into the build.
module rsl_top #(
    parameter int unsigned NUM_CH = 2,
    parameter int unsigned NUM_LANES = 4,
    parameter bit PAIR_EN = 1'b0
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic [               NUM_CH-1:0] adc_clk,
    input  logic [               NUM_CH-1:0] adc_rst_n,
    input  logic [               NUM_CH-1:0] adc_valid,
    input  logic [ NUM_CH*NUM_LANES*12-1:0]  adc_data,
    input  logic [     NUM_CH*NUM_LANES-1:0] adc_ovr,
    input  logic [            NUM_LANES-1:0] sysref_phase,
    input  logic [            NUM_LANES-1:0] sysref_early,
    input  logic [            NUM_LANES-1:0] sysref_late,
    output logic                             div_reset_req,
    input  logic                             div_reset_ack,
    output logic [               NUM_CH-1:0] trim_load,
    output logic [  NUM_CH*NUM_LANES*8-1:0]  trim_code,
    input  logic [               NUM_CH-1:0] trim_ack,
    output logic [             NUM_CH/2-1:0] afe_pair_mode,
    output logic [ NUM_CH*NUM_LANES*16-1:0]  m_axis_tdata,
    output logic [            NUM_CH*32-1:0] m_axis_tuser,
    output logic [               NUM_CH-1:0] m_axis_tvalid,
    input  logic [               NUM_CH-1:0] m_axis_tready,
    input  logic [                     15:0] paddr,
    input  logic                             psel,
    input  logic                             penable,
    input  logic                             pwrite,
    input  logic [                     31:0] pwdata,
    input  logic [                      3:0] pstrb,
    input  logic [                      2:0] pprot,
    output logic                             pready,
    output logic [                     31:0] prdata,
    output logic                             pslverr,
    output logic                             irq
);

  // Only the small build is synthesized for the gate-level runs
  initial begin
    if (NUM_CH != 2 || NUM_LANES != 4 || PAIR_EN != 1'b0) begin
      $fatal(1, "rsl_top: the gate-level netlist is the small build");
    end
  end

  rsl_top_netlist u_netlist (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_clk      (adc_clk),
      .adc_rst_n    (adc_rst_n),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .adc_ovr      (adc_ovr),
      .sysref_phase (sysref_phase),
      .sysref_early (sysref_early),
      .sysref_late  (sysref_late),
      .div_reset_req(div_reset_req),
      .div_reset_ack(div_reset_ack),
      .trim_load    (trim_load),
      .trim_code    (trim_code),
      .trim_ack     (trim_ack),
      .afe_pair_mode(afe_pair_mode),
      .m_axis_tdata (m_axis_tdata),
      .m_axis_tuser (m_axis_tuser),
      .m_axis_tvalid(m_axis_tvalid),
      .m_axis_tready(m_axis_tready),
      .paddr        (paddr),
      .psel         (psel),
      .penable      (penable),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .irq          (irq)
  );

endmodule
