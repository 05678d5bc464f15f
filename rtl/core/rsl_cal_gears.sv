// Gears, settle events and convergence of the calibration loops of one group.
// The update datapath reports the sign of every coefficient it updates and asks
// for a gear check after each quantity. A quantity of a reference set shifts one
// gear down once every coefficient of the set has enough settle events. The taps
// shift in TRACK as well and take no part in convergence.
module rsl_cal_gears
  import rsl_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned SUBADC_W  = $clog2(2 * NUM_LANES)
) (
    input logic clk,
    input logic rst_n,

    input logic restart,
    input logic clear_taps,

    // Only the enables and settle thresholds of the register copy are read
    // verilator lint_off UNUSEDSIGNAL
    input cal_cfg_t cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Settle event of one coefficient
    input logic                count,
    input logic [         1:0] quantity,
    input logic [SUBADC_W-1:0] index,
    input logic [         1:0] sign,

    // Gear check of one quantity of one set
    input logic check,
    input logic set,
    input logic pair_mode,
    input logic shifting,

    output logic [1:0][3:0][1:0] gear,
    output logic [1:0]           converged
);

  localparam int unsigned NUM_SUBADC = 2 * NUM_LANES;
  localparam int unsigned NUM_QUANTITIES = 4;
  localparam int unsigned REVERSAL_W = 8;
  localparam logic [1:0] SIGN_ZERO = 2'b00;
  localparam logic [1:0] Q_TAP = 2'd3;

  logic [1:0][NUM_QUANTITIES-1:0][1:0] gear_q;
  logic [NUM_QUANTITIES-1:0][NUM_SUBADC-1:0][1:0] last_sign_q;
  logic [NUM_QUANTITIES-1:0][NUM_SUBADC-1:0][REVERSAL_W-1:0] reversal_q;

  // Members of the set under check
  logic [NUM_SUBADC-1:0] in_set;
  logic all_shift;

  always_comb begin
    all_shift = 1'b1;
    for (int i = 0; i < NUM_SUBADC; i++) begin
      in_set[i] = pair_mode || ((i >= NUM_LANES) == set);
      if (in_set[i] && reversal_q[quantity][i] < cfg.reversals_shift) begin
        all_shift = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || restart) begin
      gear_q      <= '0;
      last_sign_q <= '0;
      reversal_q  <= '0;
    end else begin
      // A settle event is a zero sign or a sign against the last nonzero one
      if (count) begin
        logic [1:0] last;
        last = last_sign_q[quantity][index];
        if (sign == SIGN_ZERO || (last != SIGN_ZERO && sign != last)) begin
          if (reversal_q[quantity][index] != '1) begin
            reversal_q[quantity][index] <= reversal_q[quantity][index] + 1'b1;
          end
        end
        if (sign != SIGN_ZERO) begin
          last_sign_q[quantity][index] <= sign;
        end
      end

      if (check && (shifting || quantity == Q_TAP) && gear_q[set][quantity] != LAST_GEAR &&
          all_shift) begin
        gear_q[set][quantity] <= gear_q[set][quantity] + 1'b1;
        for (int i = 0; i < NUM_SUBADC; i++) begin
          if (in_set[i]) begin
            reversal_q[quantity][i] <= '0;
          end
        end
      end

      if (clear_taps) begin
        gear_q[0][Q_TAP]   <= '0;
        gear_q[1][Q_TAP]   <= '0;
        last_sign_q[Q_TAP] <= '0;
        reversal_q[Q_TAP]  <= '0;
      end
    end
  end

  // A disabled quantity counts as converged
  always_comb begin
    logic [NUM_QUANTITIES-1:0] enabled;
    enabled = {1'b0, cfg.skew_en, cfg.gain_en, cfg.offset_en};
    for (int s = 0; s < 2; s++) begin
      logic [NUM_QUANTITIES-1:0] settled;
      for (int q = 0; q < NUM_QUANTITIES; q++) begin
        settled[q] = gear_q[s][q] == LAST_GEAR;
        for (int i = 0; i < NUM_SUBADC; i++) begin
          if ((pair_mode || ((i >= NUM_LANES) == s[0])) && reversal_q[q][i] < cfg.reversals_converge) begin
            settled[q] = 1'b0;
          end
        end
      end
      converged[s] = &(settled | ~enabled);
    end
  end

  assign gear = gear_q;

endmodule
