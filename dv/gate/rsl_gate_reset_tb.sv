// Reset of the synthesized small build from unknown flop state
`timescale 1ps / 1ps
module rsl_gate_reset_tb;
  localparam int NUM_CH = 2;
  localparam int NUM_LANES = 4;
  localparam int PERIOD = 1740;
  localparam int RESET_CYCLES = 8;
  localparam int CHECK_CYCLES = 256;

  logic                            clk = 1'b0;
  logic                            rst_n = 1'b0;
  logic [NUM_CH-1:0]               adc_clk = '0;
  logic [NUM_CH-1:0]               adc_rst_n = '0;
  logic [NUM_CH-1:0]               adc_valid = '0;
  logic [NUM_CH*NUM_LANES*12-1:0]  adc_data = '0;
  logic [NUM_CH*NUM_LANES-1:0]     adc_ovr = '0;
  logic [NUM_LANES-1:0]            sysref_phase = '0;
  logic [NUM_LANES-1:0]            sysref_early = '0;
  logic [NUM_LANES-1:0]            sysref_late = '0;
  logic                            div_reset_req;
  logic                            div_reset_ack = 1'b0;
  logic [NUM_CH-1:0]               trim_load;
  logic [NUM_CH*NUM_LANES*8-1:0]   trim_code;
  logic [NUM_CH-1:0]               trim_ack = '0;
  logic [NUM_CH/2-1:0]             afe_pair_mode;
  logic [NUM_CH*NUM_LANES*16-1:0]  m_axis_tdata;
  logic [NUM_CH*32-1:0]            m_axis_tuser;
  logic [NUM_CH-1:0]               m_axis_tvalid;
  logic [NUM_CH-1:0]               m_axis_tready = '1;
  logic [15:0]                     paddr = '0;
  logic                            psel = 1'b0;
  logic                            penable = 1'b0;
  logic                            pwrite = 1'b0;
  logic [31:0]                     pwdata = '0;
  logic [3:0]                      pstrb = '0;
  logic [2:0]                      pprot = '0;
  logic                            pready;
  logic [31:0]                     prdata;
  logic                            pslverr;
  logic                            irq;

  rsl_top u_top (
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

  // Clocks, each ADC clock at its own phase
  always #(PERIOD / 2) clk = ~clk;

  initial begin
    #(PERIOD / 3);
    forever #(PERIOD / 2) adc_clk[0] = ~adc_clk[0];
  end

  initial begin
    #(PERIOD / 5);
    forever #(PERIOD / 2) adc_clk[1] = ~adc_clk[1];
  end

  // Control outputs, one bit each
  function automatic logic [6:0] unknown_outputs();
    unknown_outputs = {
      $isunknown(div_reset_req),
      $isunknown(trim_load),
      $isunknown(afe_pair_mode),
      $isunknown(m_axis_tvalid),
      $isunknown(pready),
      $isunknown(pslverr),
      $isunknown(irq)
    };
  endfunction

  function automatic string output_name(int index);
    case (index)
      0: output_name = "div_reset_req";
      1: output_name = "trim_load";
      2: output_name = "afe_pair_mode";
      3: output_name = "m_axis_tvalid";
      4: output_name = "pready";
      5: output_name = "pslverr";
      default: output_name = "irq";
    endcase
  endfunction

  logic [6:0] unknown_seen = '0;
  logic [6:0] unknown_now;

  initial begin
    // Flops start unknown, so the outputs must be unknown before the first edge
    #(PERIOD / 8);
    $display("unknown control outputs before the first clock edge: %b", unknown_outputs());

    // The ADC resets end with the core reset, four cycles of each clock at least
    repeat (RESET_CYCLES) @(posedge clk);
    #(PERIOD / 4);
    rst_n = 1'b1;
    adc_rst_n = '1;
    $display("reset released at %0t ps, state of the control outputs:", $time);

    for (int cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      unknown_now = unknown_outputs();
      unknown_seen |= unknown_now;
      for (int output_index = 0; output_index < 7; output_index++) begin
        if (unknown_now[6-output_index] && cycle < 4) begin
          $display("  cycle %0d after reset: %s unknown", cycle, output_name(output_index));
        end
      end
    end

    for (int output_index = 0; output_index < 7; output_index++) begin
      $display("%-14s %s", output_name(output_index), unknown_seen[6-output_index] ? "UNKNOWN after reset" : "known");
    end
    if (unknown_seen != '0) begin
      $display("gate reset: FAIL");
      $fatal(1);
    end
    $display("gate reset: PASS, every control output known for %0d cycles after reset", CHECK_CYCLES);
    $finish;
  end

endmodule
