// Four rsl_top chips on one sample grid, with instant-number ADC words and per-beat index checks
`define RSL_CHIP_PORTS(X) \
  input  logic                  c``X``_clk, \
  input  logic                  c``X``_rst_n, \
  input  logic                  c``X``_adc_clk0, \
  input  logic                  c``X``_adc_clk1, \
  input  logic                  c``X``_adc_clk2, \
  input  logic                  c``X``_adc_clk3, \
  input  logic [NUM_CH-1:0]     c``X``_adc_rst_n, \
  input  logic [NUM_LANES-1:0]  c``X``_sysref_phase, \
  input  logic [NUM_LANES-1:0]  c``X``_sysref_early, \
  input  logic [NUM_LANES-1:0]  c``X``_sysref_late, \
  output logic                  c``X``_div_reset_req, \
  input  logic                  c``X``_div_reset_ack, \
  output logic [NUM_CH-1:0]     c``X``_trim_load, \
  output logic [GROUPS-1:0]     c``X``_afe_pair_mode, \
  output logic [NUM_CH*NUM_LANES*16-1:0] c``X``_m_axis_tdata, \
  output logic [NUM_CH*32-1:0]  c``X``_m_axis_tuser, \
  output logic [NUM_CH-1:0]     c``X``_m_axis_tvalid, \
  input  logic [NUM_CH-1:0]     c``X``_m_axis_tready, \
  input  logic [15:0]           c``X``_paddr, \
  input  logic                  c``X``_psel, \
  input  logic                  c``X``_penable, \
  input  logic                  c``X``_pwrite, \
  input  logic [31:0]           c``X``_pwdata, \
  input  logic [3:0]            c``X``_pstrb, \
  input  logic [2:0]            c``X``_pprot, \
  output logic                  c``X``_pready, \
  output logic [31:0]           c``X``_prdata, \
  output logic                  c``X``_pslverr, \
  output logic                  c``X``_irq, \
  input  logic [NUM_CH*4-1:0]   c``X``_src_phase, \
  input  logic [NUM_CH*32-1:0]  c``X``_src_latency, \
  input  logic                  c``X``_src_hold, \
  input  logic [63:0]           c``X``_src_valid_from, \
  input  logic                  c``X``_chk_enable, \
  input  logic [NUM_CH*32-1:0]  c``X``_chk_key, \
  input  logic [NUM_CH*32-1:0]  c``X``_chk_modulus, \
  input  logic [31:0]           c``X``_chk_period, \
  input  logic [31:0]           c``X``_chk_frame, \
  input  logic [NUM_CH-1:0]     c``X``_chk_pair, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_beats, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_key_errors, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_data_errors, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_order_errors, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_sof_errors, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_unaligned, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_idle, \
  output logic [NUM_CH*64-1:0]  c``X``_chk_first_fs, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_first_tuser, \
  output logic [NUM_CH*16-1:0]  c``X``_chk_first_value, \
  output logic [NUM_CH*64-1:0]  c``X``_chk_bad_fs, \
  output logic [NUM_CH*32-1:0]  c``X``_chk_bad_key

`define RSL_CHIP_BIND(X) \
  assign clk[X] = c``X``_clk; \
  assign rst_n[X] = c``X``_rst_n; \
  assign adc_clk[X] = NUM_CH'({c``X``_adc_clk3, c``X``_adc_clk2, c``X``_adc_clk1, c``X``_adc_clk0}); \
  assign adc_rst_n[X] = c``X``_adc_rst_n; \
  assign sysref_phase[X] = c``X``_sysref_phase; \
  assign sysref_early[X] = c``X``_sysref_early; \
  assign sysref_late[X] = c``X``_sysref_late; \
  assign c``X``_div_reset_req = div_reset_req[X]; \
  assign div_reset_ack[X] = c``X``_div_reset_ack; \
  assign c``X``_trim_load = trim_load[X]; \
  assign c``X``_afe_pair_mode = afe_pair_mode[X]; \
  assign c``X``_m_axis_tdata = tdata[X]; \
  assign c``X``_m_axis_tuser = tuser[X]; \
  assign c``X``_m_axis_tvalid = tvalid[X]; \
  assign tready[X] = c``X``_m_axis_tready; \
  assign paddr[X] = c``X``_paddr; \
  assign psel[X] = c``X``_psel; \
  assign penable[X] = c``X``_penable; \
  assign pwrite[X] = c``X``_pwrite; \
  assign pwdata[X] = c``X``_pwdata; \
  assign pstrb[X] = c``X``_pstrb; \
  assign pprot[X] = c``X``_pprot; \
  assign c``X``_pready = pready[X]; \
  assign c``X``_prdata = prdata[X]; \
  assign c``X``_pslverr = pslverr[X]; \
  assign c``X``_irq = irq[X]; \
  assign src_phase[X] = c``X``_src_phase; \
  assign src_latency[X] = c``X``_src_latency; \
  assign src_hold[X] = c``X``_src_hold; \
  assign src_valid_from[X] = c``X``_src_valid_from; \
  assign chk_enable[X] = c``X``_chk_enable; \
  assign chk_key[X] = c``X``_chk_key; \
  assign chk_modulus[X] = c``X``_chk_modulus; \
  assign chk_period[X] = c``X``_chk_period; \
  assign chk_frame[X] = c``X``_chk_frame; \
  assign chk_pair[X] = c``X``_chk_pair; \
  assign c``X``_chk_beats = chk_beats[X]; \
  assign c``X``_chk_key_errors = chk_key_errors[X]; \
  assign c``X``_chk_data_errors = chk_data_errors[X]; \
  assign c``X``_chk_order_errors = chk_order_errors[X]; \
  assign c``X``_chk_sof_errors = chk_sof_errors[X]; \
  assign c``X``_chk_unaligned = chk_unaligned[X]; \
  assign c``X``_chk_idle = chk_idle[X]; \
  assign c``X``_chk_first_fs = chk_first_fs[X]; \
  assign c``X``_chk_first_tuser = chk_first_tuser[X]; \
  assign c``X``_chk_first_value = chk_first_value[X]; \
  assign c``X``_chk_bad_fs = chk_bad_fs[X]; \
  assign c``X``_chk_bad_key = chk_bad_key[X]

// A netlist is synthesized for one parameter set, and four copies of it do not fit in memory,
// so RSL_NETLIST keeps chip 0 only and instantiates rsl_top without parameters.
module rsl_chip4_tb #(
  parameter int unsigned NUM_CH    = 2,
  parameter int unsigned NUM_LANES = 4,
  parameter int unsigned PAIR_EN   = 0,
  localparam int unsigned GROUPS   = NUM_CH / 2
) (
`ifdef RSL_NETLIST
  `RSL_CHIP_PORTS(0)
`else
  `RSL_CHIP_PORTS(0),
  `RSL_CHIP_PORTS(1),
  `RSL_CHIP_PORTS(2),
  `RSL_CHIP_PORTS(3)
`endif
);
  timeunit 1fs; timeprecision 1fs;

`ifdef RSL_NETLIST
  localparam int unsigned CHIPS = 1;
`else
  localparam int unsigned CHIPS = 4;
`endif
  localparam int unsigned TDATA_W = NUM_LANES * 16;
  localparam longint CORE_FS = 1_739_000;
  localparam longint SAMPLE_FS = CORE_FS / NUM_LANES;
  localparam longint VALUE_MOD = 4096;

  // Per-chip views of the flat ports
  logic [CHIPS-1:0] clk;
  logic [CHIPS-1:0] rst_n;
  logic [CHIPS-1:0][NUM_CH-1:0] adc_clk;
  logic [CHIPS-1:0][NUM_CH-1:0] adc_rst_n;
  logic [CHIPS-1:0][NUM_LANES-1:0] sysref_phase;
  logic [CHIPS-1:0][NUM_LANES-1:0] sysref_early;
  logic [CHIPS-1:0][NUM_LANES-1:0] sysref_late;
  logic [CHIPS-1:0] div_reset_req;
  logic [CHIPS-1:0] div_reset_ack;
  logic [CHIPS-1:0][NUM_CH-1:0] trim_load;
  logic [CHIPS-1:0][NUM_CH-1:0] trim_ack;
  logic [CHIPS-1:0][NUM_CH*NUM_LANES*8-1:0] trim_code;
  logic [CHIPS-1:0][GROUPS-1:0] afe_pair_mode;
  logic [CHIPS-1:0][NUM_CH*TDATA_W-1:0] tdata;
  logic [CHIPS-1:0][NUM_CH*32-1:0] tuser;
  logic [CHIPS-1:0][NUM_CH-1:0] tvalid;
  logic [CHIPS-1:0][NUM_CH-1:0] tready;
  logic [CHIPS-1:0][15:0] paddr;
  logic [CHIPS-1:0] psel;
  logic [CHIPS-1:0] penable;
  logic [CHIPS-1:0] pwrite;
  logic [CHIPS-1:0][31:0] pwdata;
  logic [CHIPS-1:0][3:0] pstrb;
  logic [CHIPS-1:0][2:0] pprot;
  logic [CHIPS-1:0] pready;
  logic [CHIPS-1:0][31:0] prdata;
  logic [CHIPS-1:0] pslverr;
  logic [CHIPS-1:0] irq;
  logic [CHIPS-1:0][NUM_CH-1:0][3:0] src_phase;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] src_latency;
  logic [CHIPS-1:0] src_hold;
  logic [CHIPS-1:0][63:0] src_valid_from;
  logic [CHIPS-1:0] chk_enable;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_key;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_modulus;
  logic [CHIPS-1:0][31:0] chk_period;
  logic [CHIPS-1:0][31:0] chk_frame;
  logic [CHIPS-1:0][NUM_CH-1:0] chk_pair;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_beats;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_key_errors;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_data_errors;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_order_errors;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_sof_errors;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_unaligned;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_idle;
  logic [CHIPS-1:0][NUM_CH-1:0][63:0] chk_first_fs;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_first_tuser;
  logic [CHIPS-1:0][NUM_CH-1:0][15:0] chk_first_value;
  logic [CHIPS-1:0][NUM_CH-1:0][63:0] chk_bad_fs;
  logic [CHIPS-1:0][NUM_CH-1:0][31:0] chk_bad_key;

  `RSL_CHIP_BIND(0);
`ifndef RSL_NETLIST
  `RSL_CHIP_BIND(1);
  `RSL_CHIP_BIND(2);
  `RSL_CHIP_BIND(3);
`endif

  function automatic longint floor_div(longint numerator, longint denominator);
    longint quotient;
    quotient = numerator / denominator;
    if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0))) quotient -= 1;
    return quotient;
  endfunction

  function automatic longint wrap(longint value, longint modulus);
    longint rest;
    rest = value % modulus;
    return rest < 0 ? rest + modulus : rest;
  endfunction

  for (genvar chip = 0; chip < CHIPS; chip++) begin : g_chip
    logic [NUM_CH-1:0] adc_valid;
    logic [NUM_CH*NUM_LANES*12-1:0] adc_data;

    rsl_top
`ifndef RSL_NETLIST
    #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN)
    )
`endif
    u_top (
      .clk          (clk[chip]),
      .rst_n        (rst_n[chip]),
      .adc_clk      (adc_clk[chip]),
      .adc_rst_n    (adc_rst_n[chip]),
      .adc_valid    (adc_valid),
      .adc_data     (adc_data),
      .adc_ovr      ('0),
      .sysref_phase (sysref_phase[chip]),
      .sysref_early (sysref_early[chip]),
      .sysref_late  (sysref_late[chip]),
      .div_reset_req(div_reset_req[chip]),
      .div_reset_ack(div_reset_ack[chip]),
      .trim_load    (trim_load[chip]),
      .trim_code    (trim_code[chip]),
      .trim_ack     (trim_ack[chip]),
      .afe_pair_mode(afe_pair_mode[chip]),
      .m_axis_tdata (tdata[chip]),
      .m_axis_tuser (tuser[chip]),
      .m_axis_tvalid(tvalid[chip]),
      .m_axis_tready(tready[chip]),
      .paddr        (paddr[chip]),
      .psel         (psel[chip]),
      .penable      (penable[chip]),
      .pwrite       (pwrite[chip]),
      .pwdata       (pwdata[chip]),
      .pstrb        (pstrb[chip]),
      .pprot        (pprot[chip]),
      .pready       (pready[chip]),
      .prdata       (prdata[chip]),
      .pslverr      (pslverr[chip]),
      .irq          (irq[chip])
    );

    // Trim DAC answers every load two cycles later
    always_ff @(posedge clk[chip]) begin
      trim_ack[chip] <= trim_load[chip];
    end

    for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_ch
      // Instant-number source. The word computed at an edge is seen by the chip at the next
      // edge, and lane 0 is the newest instant of the divider phase that the ADC has finished.
      // While afe_pair_mode is high the values count half samples and the odd channel of the
      // pair samples half a sample after the even one, so a correct merge gives consecutive values.
      always_ff @(posedge adc_clk[chip][ch]) begin
        longint lane0;
        longint ready;
        longint value;
        ready = longint'($time) - longint'(src_latency[chip][ch])
            - longint'(NUM_LANES - 1 + src_phase[chip][ch]) * SAMPLE_FS;
        lane0 = longint'(src_phase[chip][ch]) + floor_div(ready, CORE_FS) * NUM_LANES;
        adc_valid[ch] <= !src_hold[chip] && (lane0 >= $signed(src_valid_from[chip]));
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          value = afe_pair_mode[chip][ch/2] ? 2 * (lane0 + lane) + longint'(ch % 2) : lane0 + lane;
          adc_data[12*(NUM_LANES*ch+lane)+:12] <= 12'(wrap(value, VALUE_MOD));
        end
      end

      // Per-beat checks of index, order, frame starts and sample values
      logic [TDATA_W-1:0] data;
      logic [31:0] user;
      logic [24:0] index;
      logic have_previous;
      longint previous_value;
      longint previous_index;
      logic seen_first;

      assign data = tdata[chip][TDATA_W*ch+:TDATA_W];
      assign user = tuser[chip][32*ch+:32];
      assign index = user[24:0];

      always_ff @(posedge clk[chip]) begin
        longint expected;
        longint lane_index;
        longint period;
        longint value0;
        longint key;
        logic lanes_good;
        logic sof;
        longint sof_lane;
        longint step;
        longint group_base;
        if (!chk_enable[chip]) begin
          chk_beats[chip][ch] <= '0;
          chk_key_errors[chip][ch] <= '0;
          chk_data_errors[chip][ch] <= '0;
          chk_order_errors[chip][ch] <= '0;
          chk_sof_errors[chip][ch] <= '0;
          chk_unaligned[chip][ch] <= '0;
          chk_idle[chip][ch] <= '0;
          chk_first_fs[chip][ch] <= '0;
          chk_first_tuser[chip][ch] <= '0;
          chk_first_value[chip][ch] <= '0;
          chk_bad_fs[chip][ch] <= '0;
          chk_bad_key[chip][ch] <= '0;
          have_previous <= 1'b0;
          seen_first <= 1'b0;
        end else if (tvalid[chip][ch] && tready[chip][ch]) begin
          period = longint'(chk_period[chip]);
          value0 = wrap(longint'(data[15:4]), VALUE_MOD);
          step = chk_pair[chip][ch] ? 2 * NUM_LANES : NUM_LANES;
          key = wrap(value0 - longint'(index), longint'(chk_modulus[chip][ch]));
          chk_beats[chip][ch] <= chk_beats[chip][ch] + 1;
          if (!seen_first) begin
            seen_first <= 1'b1;
            chk_first_fs[chip][ch] <= $time;
            chk_first_tuser[chip][ch] <= user;
            chk_first_value[chip][ch] <= 16'(value0);
          end
          if (!user[30]) chk_unaligned[chip][ch] <= chk_unaligned[chip][ch] + 1;

          if (key != longint'(chk_key[chip][ch])) begin
            if (chk_key_errors[chip][ch] == 0) begin
              chk_bad_fs[chip][ch] <= $time;
              chk_bad_key[chip][ch] <= 32'(key);
            end
            chk_key_errors[chip][ch] <= chk_key_errors[chip][ch] + 1;
          end

          lanes_good = 1'b1;
          for (int lane = 0; lane < NUM_LANES; lane++) begin
            expected = wrap(value0 + lane, VALUE_MOD);
            if (data[16*lane+:16] != {12'(expected), 4'b0000}) lanes_good = 1'b0;
          end
          if (!lanes_good) chk_data_errors[chip][ch] <= chk_data_errors[chip][ch] + 1;

          if (have_previous) begin
            if (wrap(value0 - previous_value, VALUE_MOD) != wrap(step, VALUE_MOD)
                || wrap(longint'(index) - previous_index, chk_pair[chip][ch] ? 2 * period : period) != step)
              chk_order_errors[chip][ch] <= chk_order_errors[chip][ch] + 1;
          end
          have_previous <= 1'b1;
          previous_value <= value0;
          previous_index <= longint'(index);

          // Frame starts. A pair's two ports both describe the frame start of their 2L-sample group.
          sof = 1'b0;
          sof_lane = 0;
          if (chk_pair[chip][ch]) begin
            group_base = longint'(index) - ((ch % 2 == 1) ? NUM_LANES : 0);
            for (int lane = 2 * NUM_LANES - 1; lane >= 0; lane--) begin
              lane_index = group_base + lane;
              if (wrap(lane_index, 2 * longint'(chk_frame[chip])) == 0) begin
                sof = 1'b1;
                sof_lane = lane;
              end
            end
          end else begin
            for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
              lane_index = longint'(index) + lane;
              if (wrap(lane_index, longint'(chk_frame[chip])) == 0) begin
                sof = 1'b1;
                sof_lane = lane;
              end
            end
          end
          if (user[29] != sof || (sof && longint'(user[28:25]) != sof_lane))
            chk_sof_errors[chip][ch] <= chk_sof_errors[chip][ch] + 1;
        end else if (seen_first) begin
          chk_idle[chip][ch] <= chk_idle[chip][ch] + 1;
        end
      end
    end
  end

endmodule
