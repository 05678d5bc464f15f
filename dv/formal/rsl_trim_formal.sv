// Formal harness of rsl_trim_ctrl at its ports, the trim bus and the update
// handshake with the sequencer. The DAC answers during the load, after its
// timeout or never, and may still be acknowledging an earlier load when the
// reset ends.
module rsl_trim_formal
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_LANES = 2,
    parameter int unsigned MAX_ACK_TIMEOUT = 2
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                update,
    input logic [                         1:0] update_ch,
    input logic                                pair_mode,
    input logic [1:0][NUM_LANES-1:0][     4:0] step,
    input logic                                commit_applied,
    input logic                                frame_boundary,
    input logic                                frame_boundary_ahead,
    input cal_cfg_t                            cal_cfg,
    input logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] manual_trim,
    input logic [                         1:0] trim_ack
);

  localparam int unsigned COUNT_W = 16;

  rsl_csr_if #(
      .NUM_CH   (2),
      .NUM_LANES(NUM_LANES)
  ) csr ();

  rsl_trim_if #(.NUM_LANES(NUM_LANES)) seq ();

  logic [1:0]                            trim_load;
  logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] trim_code;

  assign csr.cal_cfg[0] = cal_cfg;
  assign csr.trim_code = manual_trim;
  assign csr.commit_applied = commit_applied;
  assign csr.frame_boundary = frame_boundary;

  assign seq.update = update;
  assign seq.update_ch = update_ch;
  assign seq.pair_mode = pair_mode;
  assign seq.step = step;

  rsl_trim_ctrl #(
      .NUM_LANES(NUM_LANES),
      .GROUP    (0)
  ) u_trim_ctrl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .seq                 (seq.ctrl),
      .csr                 (csr.trim),
      .frame_boundary_ahead(frame_boundary_ahead),
      .trim_load           (trim_load),
      .trim_code           (trim_code),
      .trim_ack            (trim_ack)
  );

  // Environment
  // The settings are quasi-static, and ENABLE and the manual trims change only
  // at a commit, as the register block guarantees. The sequencer holds an update
  // and its data until a cycle with busy low takes it, and withdraws it only
  // while ENABLE is clear. Moves are at most 15 codes either way. The DAC raises
  // its acknowledge once for a load it has seen, during the load or, for one
  // that timed out, after it while the controller still watches, at least three
  // cycles before the 16T cycles after the fall end, and drops it only once the
  // load is gone. A later acknowledge is outside the DAC contract.
  logic     init_q = 1'b1;
  cal_cfg_t cal_cfg_q;
  cal_cfg_t cal_cfg_kept;
  logic     pair_mode_q;
  logic     commit_q;
  logic [1:0] ack_q;
  logic [1:0] dac_load_q;
  logic [1:0] dac_owed_q = '0;
  logic [1:0][7:0] since_fall_q;
  logic [7:0] watch_cycles;
  logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] manual_trim_q;
  logic       held_q;
  logic [1:0] update_ch_q;
  logic [1:0][NUM_LANES-1:0][4:0] step_q;

  always_ff @(posedge clk) begin
    init_q        <= 1'b0;
    cal_cfg_q     <= cal_cfg;
    pair_mode_q   <= pair_mode;
    commit_q      <= commit_applied;
    manual_trim_q <= manual_trim;
    ack_q         <= trim_ack;
    dac_load_q    <= trim_load;
    dac_owed_q    <= rst_n ? ~trim_ack & (dac_owed_q | trim_load) : '0;
    for (int ch = 0; ch < 2; ch++) begin
      if (trim_load[ch]) since_fall_q[ch] <= '0;
      else if (since_fall_q[ch] != '1) since_fall_q[ch] <= since_fall_q[ch] + 1'b1;
    end
    held_q        <= rst_n && update && seq.busy;
    update_ch_q   <= update_ch;
    step_q        <= step;
  end

  always_comb begin
    cal_cfg_kept = cal_cfg;
    if (commit_q) cal_cfg_kept.enable = cal_cfg_q.enable;
  end

  assign watch_cycles = (cal_cfg.trim_ack_timeout == '0) ? 8'd16 : {cal_cfg.trim_ack_timeout[3:0], 4'h0};

  always_comb begin
    if (init_q) begin
      assume (!rst_n);
    end else begin
      assume (cal_cfg_kept == cal_cfg_q);
      assume (pair_mode == pair_mode_q);
      if (!commit_q) assume (manual_trim == manual_trim_q);
    end
    assume (cal_cfg.trim_ack_timeout <= 8'(MAX_ACK_TIMEOUT));
    for (int ch = 0; ch < 2; ch++) begin
      if (!init_q && trim_ack[ch] && !ack_q[ch]) assume (dac_load_q[ch] || (dac_owed_q[ch] && 9'(since_fall_q[ch]) + 9'd4 <= 9'(watch_cycles)));
      if (!init_q && !trim_ack[ch] && ack_q[ch]) assume (!dac_load_q[ch]);
    end
    assume (cal_cfg.trim_min <= cal_cfg.trim_max);

    // Held update
    if (!init_q && rst_n && held_q) begin
      if (cal_cfg.enable) assume (update);
      if (update) assume (update_ch == update_ch_q && step == step_q);
    end

    // Legal moves
    if (update) begin
      for (int ch = 0; ch < 2; ch++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          assume ($signed(step[ch][lane]) >= -5'sd15);
        end
      end
    end
  end

  // Contract per channel
  // The acknowledge is seen through two flops, so the load may fall at most
  // three cycles after the port acknowledge rose and stayed high.
  logic [1:0][2:0] ack_history_q;
  logic [1:0][COUNT_W-1:0] high_cycles_q;
  logic [1:0] load_q;
  logic [1:0][NUM_LANES-1:0][TRIM_W-1:0] code_q;
  logic [COUNT_W-1:0] window;

  assign window = (cal_cfg.trim_ack_timeout == '0) ? COUNT_W'(16) : COUNT_W'(cal_cfg.trim_ack_timeout) * 16;

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      ack_history_q[ch] <= {ack_history_q[ch][1:0], trim_ack[ch]};
      load_q[ch] <= rst_n && trim_load[ch];
      code_q[ch] <= trim_code[ch];
      if (!rst_n || !trim_load[ch]) high_cycles_q[ch] <= '0;
      else high_cycles_q[ch] <= high_cycles_q[ch] + 1'b1;
    end
  end

  always_comb begin
    if (!init_q && rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        // Codes placed a cycle ahead of the load and stable while it is high
        if (trim_load[ch]) assert (trim_code[ch] == code_q[ch]);

        // High for at most 16T cycles, timeout included
        if (trim_load[ch]) assert (high_cycles_q[ch] < window);

        // Rise only with the acknowledge low, as seen through the synchronizer
        if (!load_q[ch] && trim_load[ch]) assert (ack_history_q[ch][1:0] == 2'b00 && !trim_ack[ch]);

        // Fall only after the acknowledge was seen or the window ran out
        if (load_q[ch] && !trim_load[ch]) begin
          assert (ack_history_q[ch][2] || high_cycles_q[ch] == window);
        end
      end
    end
  end

  // Timeout event
  // A load that times out raises the event as it falls. An acknowledge that is
  // still high 16T cycles after a fall raises it once more, whether it answered
  // the load or came after the timeout, and nothing else raises it.
  logic                    timeout_event;
  logic [1:0]              fall_seen_q;
  logic [1:0]              timed_out_q;
  logic [1:0][COUNT_W-1:0] low_cycles_q;
  logic [1:0]              load_timed_out;
  logic [1:0]              ack_overdue;

  assign timeout_event = csr.evt_cal[0][CAL_IRQ_TRIM_TIMEOUT];

  always_ff @(posedge clk) begin
    for (int ch = 0; ch < 2; ch++) begin
      if (!rst_n || trim_load[ch]) begin
        fall_seen_q[ch]  <= 1'b0;
        timed_out_q[ch]  <= 1'b0;
        low_cycles_q[ch] <= '0;
      end else if (load_q[ch]) begin
        fall_seen_q[ch]  <= 1'b1;
        timed_out_q[ch]  <= load_timed_out[ch];
        low_cycles_q[ch] <= COUNT_W'(1);
      end else if (low_cycles_q[ch] != '1) begin
        low_cycles_q[ch] <= low_cycles_q[ch] + 1'b1;
      end
    end
  end

  always_comb begin
    for (int ch = 0; ch < 2; ch++) begin
      load_timed_out[ch] = load_q[ch] && !trim_load[ch] && !ack_history_q[ch][2];
      ack_overdue[ch]    = fall_seen_q[ch] && low_cycles_q[ch] == window && ack_history_q[ch][2];
    end
  end

  always_comb begin
    if (!init_q && rst_n) begin
      for (int ch = 0; ch < 2; ch++) begin
        if (load_timed_out[ch] || ack_overdue[ch]) assert (timeout_event);
      end
      if (timeout_event) assert ((load_timed_out | ack_overdue) != '0);
    end
  end

  // Update handshake
  // The controller stays busy from the cycle it takes an update until it
  // reports it applied, so a held update is taken once and never dropped, and
  // loaded tells whether a load rose in between.
  logic take;
  logic large_step;
  logic outstanding_q;
  logic bus_loaded_q;
  logic large_step_q;

  assign take = update && !seq.busy;

  always_comb begin
    large_step = 1'b0;
    for (int ch = 0; ch < 2; ch++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if ((pair_mode || update_ch[ch]) && ($signed(step[ch][lane]) > 5'sd8 || $signed(step[ch][lane]) < -5'sd8)) begin
          large_step = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
      bus_loaded_q  <= 1'b0;
      large_step_q  <= 1'b0;
    end else if (take) begin
      outstanding_q <= 1'b1;
      bus_loaded_q  <= 1'b0;
      large_step_q  <= large_step;
    end else begin
      if (seq.applied) outstanding_q <= 1'b0;
      if ((trim_load & ~load_q) != '0) bus_loaded_q <= 1'b1;
    end
  end

  always_comb begin
    if (!init_q && rst_n) begin
      if (outstanding_q && !seq.applied) assert (seq.busy);
      if (seq.applied) begin
        assert (outstanding_q);
        assert (seq.loaded == bus_loaded_q);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (!init_q && rst_n) begin
      cover (load_q[0] && !trim_load[0] && ack_history_q[0][2]);
      cover (load_q[1] && !trim_load[1] && high_cycles_q[1] == window && !ack_history_q[1][2]);
      cover (take && held_q);
      cover (seq.applied && seq.loaded && large_step_q);
      cover (seq.applied && !seq.loaded);
      cover (ack_overdue[0] && timed_out_q[0]);
    end
  end

endmodule
