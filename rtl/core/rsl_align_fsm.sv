// Alignment FSM: finds a consistent SYSREF grid, resets the analog dividers on
// an edge of that grid, hands every ingress write side its start point and
// releases the read sides at the programmed latency, then watches the grid
// for moves. Edge reports from the capture unit are decided DECISION_DELAY
// cycles after their word, and every distance we load from an edge is taken
// relative to the cycle after that decision.
module rsl_align_fsm #(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8,
    parameter bit PAIR_EN = 1
) (
    input  logic                            clk,
    input  logic                            rst_n,
           rsl_csr_if.align                 csr,
           rsl_align_if.fsm                 ingress,
           rsl_sysref_if.fsm                sysref,
    output logic                            div_reset_req,
    input  logic                            div_reset_ack,
    output logic             [NUM_CH/2-1:0] afe_pair_mode,
    output logic             [NUM_CH/2-1:0] pair_mode,
    output logic                            frame_boundary_ahead
);
  import rsl_pkg::*;

  localparam int unsigned NUM_GROUPS = NUM_CH / 2;
  localparam int unsigned LANE_W = $clog2(NUM_LANES);
  localparam int unsigned POS_W = LANE_W + 2;
  localparam int unsigned PERIOD_W = MFRAME_W + 1;
  localparam int unsigned FRAME_LEN_W = FRAME_W + 1;
  localparam int unsigned GRID_W = PERIOD_W + 2;
  localparam int unsigned EDGE_LATENCY = sysref.EDGE_LATENCY;
  localparam int unsigned DECISION_DELAY = EDGE_LATENCY + 2;
  localparam int unsigned ANCHOR_DELAY = DECISION_DELAY + 1;
  localparam int unsigned ANCHOR_SPAN = ANCHOR_DELAY * NUM_LANES;
  localparam int unsigned TIMER_W = 20;
  localparam int unsigned ARM_LEAD = 5;
  localparam int unsigned ONE_SHOT_ARM = 10 - ARM_LEAD;
  localparam logic [NUM_CH-1:0] BUILT = '1;

  localparam align_cfg_t CFG_RESET = '{
      edges_n: 4'd2,
      mode: SYSREF_PERIODIC,
      policy: POLICY_ALARM,
      margin_side: MARGIN_LATE,
      ref_periods: 4'd1,
      move_confirm: 4'd2,
      ch_enable: MAX_CH'(BUILT),
      pair_mode: '0,
      frame_len_m1: FRAME_W'(1023),
      mframe_len_m1: MFRAME_W'(8191),
      release_point: RELEASE_W'(8 * NUM_LANES),
      occ_min: OCC_W'(1),
      occ_max: OCC_SUSTAIN_MAX,
      settle_time: 16'd16,
      ack_timeout: 16'd256,
      search_timeout: 16'd16
  };

  typedef enum logic [3:0] {
    S_IDLE,
    S_SEARCH,
    S_DIVRESET,
    S_SETTLE,
    S_START,
    S_RELEASE,
    S_LOCKED,
    S_ERROR
  } state_e;

  state_e state_q;
  align_cfg_t cfg_q;
  align_cause_e cause_q;
  logic [OCC_W-1:0] occ_limit_q;

  // Acknowledge synchronizer
  logic ack_sync;

  rsl_sync #(
      .WIDTH(1)
  ) u_ack_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (div_reset_ack),
      .q    (ack_sync)
  );

  // Commands, ALIGN_STOP first
  logic cmd_stop, cmd_start, cmd_relock, begin_align;

  assign cmd_stop = csr.cmd_align_stop;
  assign cmd_start = csr.cmd_align_start && !cmd_stop;
  assign cmd_relock = csr.cmd_relock && !cmd_stop && !cmd_start
      && (state_q == S_LOCKED || state_q == S_ERROR);

  // Channel masks
  logic [NUM_CH-1:0] enabled, all_running_vec;
  logic all_running;

  assign enabled = cfg_q.ch_enable[NUM_CH-1:0];
  assign all_running_vec = ingress.wr_running | ~enabled;
  assign all_running = &all_running_vec;

  // Taken lengths and the distances derived from them
  logic [FRAME_LEN_W-1:0] frame_len_q;
  logic [PERIOD_W-1:0] period_q;
  logic [PERIOD_W-1:0] half_base, multiframe_cycles_m1;
  logic [START_W-1:0] product, release_base;
  logic check_done, config_legal, check_active_q;

  // Legal ALIGN_STOP lengths
  logic stop_legal;

  assign stop_legal = csr.align_cfg.frame_len_m1 >= FRAME_W'(2 * NUM_LANES - 1)
      && csr.align_cfg.mframe_len_m1 >= MFRAME_W'(32 * NUM_LANES - 1);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_len_q <= FRAME_LEN_W'(1024);
      period_q <= PERIOD_W'(8192);
    end else if (cmd_stop ? stop_legal : begin_align) begin
      frame_len_q <= FRAME_LEN_W'(csr.align_cfg.frame_len_m1) + 1'b1;
      period_q <= PERIOD_W'(csr.align_cfg.mframe_len_m1) + 1'b1;
    end
  end

  rsl_align_setup #(
      .NUM_CH     (NUM_CH),
      .NUM_LANES  (NUM_LANES),
      .ANCHOR_SPAN(ANCHOR_SPAN)
  ) u_setup (
      .clk                 (clk),
      .rst_n               (rst_n),
      .run                 (check_active_q && !begin_align && !cmd_stop),
      .edges_n             (cfg_q.edges_n),
      .mode                (cfg_q.mode),
      .ref_periods         (cfg_q.ref_periods),
      .frame_len_m1        (cfg_q.frame_len_m1),
      .mframe_len_m1       (cfg_q.mframe_len_m1),
      .release_point       (cfg_q.release_point),
      .occ_min             (cfg_q.occ_min),
      .occ_max             (cfg_q.occ_max),
      .ch_enable           (enabled),
      .frame_len           (frame_len_q),
      .period              (period_q),
      .done                (check_done),
      .legal               (config_legal),
      .product             (product),
      .half_base           (half_base),
      .release_base        (release_base),
      .multiframe_cycles_m1(multiframe_cycles_m1)
  );

  // Edge decision pipeline
  logic [PERIOD_W-1:0] grid_phase;
  logic signed [GRID_W-1:0] edge_phase, edge_phase_q, grid_offset;
  logic d1_valid_q, d1_margin_q, d1_ok_q;
  logic signed [POS_W-1:0] d1_offset_q;
  logic signed [1:0] d1_delta_q;
  logic [LANE_W-1:0] d1_lane_q;
  logic edge_q, edge_margin_q, edge_ok_q;
  logic signed [POS_W-1:0] edge_offset_q;
  logic signed [1:0] edge_delta_q;
  logic [LANE_W-1:0] edge_lane_q;
  logic signed [GRID_W-1:0] edge_grid_offset_q;

  logic signed [GRID_W-1:0] grid_now, half_period, full_period;

  assign grid_now = GRID_W'(grid_phase);
  assign half_period = GRID_W'(period_q >> 1);
  assign full_period = GRID_W'(period_q);
  assign edge_phase = grid_now + GRID_W'(sysref.edge_offset) - GRID_W'(EDGE_LATENCY * NUM_LANES);
  assign grid_offset = edge_phase_q >= half_period ? edge_phase_q - full_period : edge_phase_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_valid_q <= 1'b0;
      d1_margin_q <= 1'b0;
      d1_ok_q <= 1'b0;
      d1_offset_q <= '0;
      d1_delta_q <= '0;
      d1_lane_q <= '0;
      edge_phase_q <= '0;
      edge_q <= 1'b0;
      edge_margin_q <= 1'b0;
      edge_ok_q <= 1'b0;
      edge_offset_q <= '0;
      edge_delta_q <= '0;
      edge_lane_q <= '0;
      edge_grid_offset_q <= '0;
    end else begin
      d1_valid_q <= sysref.edge_valid;
      d1_margin_q <= sysref.margin;
      d1_ok_q <= sysref.period_ok;
      d1_offset_q <= sysref.edge_offset;
      d1_delta_q <= sysref.delta;
      d1_lane_q <= sysref.resolved_lane;
      edge_phase_q <= edge_phase;
      edge_q <= d1_valid_q;
      edge_margin_q <= d1_margin_q;
      edge_ok_q <= d1_ok_q;
      edge_offset_q <= d1_offset_q;
      edge_delta_q <= d1_delta_q;
      edge_lane_q <= d1_lane_q;
      edge_grid_offset_q <= grid_offset;
    end
  end

  logic edge_on_grid, edge_one_off;

  assign edge_on_grid = edge_grid_offset_q == '0;
  assign edge_one_off = edge_grid_offset_q == GRID_W'(1) || edge_grid_offset_q == -GRID_W'(1);

  // Timebase
  logic anchor, rephase, settle_next, frame_boundary;

  rsl_timebase #(
      .NUM_LANES   (NUM_LANES),
      .ANCHOR_DELAY(ANCHOR_DELAY)
  ) u_timebase (
      .clk              (clk),
      .rst_n            (rst_n),
      .frame_len        (frame_len_q),
      .period           (period_q),
      .anchor           (anchor),
      .offset_ahead     (d1_offset_q),
      .restart          (cmd_stop && stop_legal),
      .restart_frame_len(FRAME_LEN_W'(csr.align_cfg.frame_len_m1) + 1'b1),
      .rephase          (rephase),
      .ahead_hold       (settle_next),
      .frame_boundary   (frame_boundary),
      .boundary_ahead   (frame_boundary_ahead),
      .grid_phase       (grid_phase)
  );

  assign csr.frame_boundary = frame_boundary;

  // Sequence registers
  logic [3:0] edge_count_q, tries_q, confirm_count_q;
  logic signed [GRID_W-1:0] last_move_q;
  logic [PERIOD_W-1:0] half_left_q;
  logic half_pending_q, req_pending_q, req_q, await_divider_q;
  logic divider_seen_q, ack_seen_q, restart_arm_q, start_valid_q, write_stopped_q;
  logic [2:0] req_age_q, arm_age_q;
  logic [START_W-1:0] release_left_q, start_point_q;
  logic [TIMER_W-1:0] timer_q;
  logic [PERIOD_W-1:0] search_cycles_q;
  logic [15:0] search_frames_q;
  logic release_q, aligned_q, arm_q, clear_q;
  logic [2:0] ref_lane_q;
  logic [NUM_GROUPS-1:0] pair_mode_q;
  logic [IRQ_GLOBAL_W-1:0] events;
  logic lock_entry_q;

  // SEARCH ignores its first three cycles. Their edges were found before the
  // capture dropped the old predecessor, and the derived lengths are not valid yet.
  logic search_run;
  logic [1:0] fresh_q;

  assign search_run = state_q == S_SEARCH && all_running && fresh_q == '0;

  // Per-state conditions
  logic divider_edge, release_next, head_ok, occupancy_ok;
  logic lock_loss, phase_move, margin_event, late, write_stopped;
  logic [3:0] confirm_next;
  logic search_timeout;
  logic ack_timeout, settle_done;
  logic [NUM_CH-1:0] head_ok_vec, occupancy_ok_vec;

  assign divider_edge = state_q == S_DIVRESET && edge_q && await_divider_q
      && req_age_q >= 3'(DECISION_DELAY);
  assign release_next = release_left_q < START_W'(2 * NUM_LANES);
  assign late = |(ingress.wr_late & enabled);

  always_comb begin
    for (int c = 0; c < NUM_CH; c++) begin
      head_ok_vec[c] = ingress.rd_head_first[c] || !enabled[c];
      occupancy_ok_vec[c] = !enabled[c] || (ingress.rd_occupancy[c] >= cfg_q.occ_min
          && ingress.rd_occupancy[c] <= occ_limit_q);
    end
  end

  assign head_ok = &head_ok_vec;
  assign occupancy_ok = &occupancy_ok_vec;

  // Lock monitoring
  always_comb begin
    margin_event = 1'b0;
    phase_move   = 1'b0;
    confirm_next = confirm_count_q;
    if (state_q == S_LOCKED && edge_q) begin
      if (edge_on_grid) begin
        confirm_next = '0;
      end else if (!edge_margin_q) begin
        phase_move   = 1'b1;
        confirm_next = '0;
      end else begin
        margin_event = edge_one_off;
        if (confirm_count_q != '0 && edge_grid_offset_q == last_move_q) begin
          confirm_next = confirm_count_q + (confirm_count_q != 4'hf);
        end else begin
          confirm_next = 4'd1;
        end
        if (confirm_next >= cfg_q.move_confirm) begin
          phase_move   = 1'b1;
          confirm_next = '0;
        end
      end
    end
  end

  assign lock_loss = state_q == S_LOCKED && (phase_move
      || |((ingress.evt_slip | ingress.evt_overflow | ingress.evt_underflow
      | ingress.evt_lost) & enabled));

  // Timeouts end in the last cycle of their span, so a value of 0 acts at once
  assign search_timeout = cfg_q.search_timeout != '0
      && search_frames_q == cfg_q.search_timeout - 1'b1
      && search_cycles_q == multiframe_cycles_m1;
  assign ack_timeout = cfg_q.ack_timeout == '0 || timer_q == {cfg_q.ack_timeout, 4'b0000} - 1'b1;
  assign settle_done = cfg_q.settle_time == '0 || timer_q == {cfg_q.settle_time, 4'b0000} - 1'b1;

  // Next state
  state_e state_next;
  align_cause_e cause_next;

  always_comb begin
    state_next = state_q;
    cause_next = cause_q;
    anchor = 1'b0;
    begin_align = 1'b0;

    unique case (state_q)
      S_IDLE: ;

      S_SEARCH: begin
        if (search_run && edge_q) begin
          anchor = 1'b1;
          if (edge_count_q == '0 || !edge_ok_q) begin
            if (cfg_q.edges_n == 4'd1) state_next = S_DIVRESET;
          end else if (edge_count_q + 1'b1 >= cfg_q.edges_n) begin
            state_next = S_DIVRESET;
          end
        end
        if (search_run && search_timeout) begin
          state_next = S_ERROR;
          cause_next = CAUSE_SEARCH_TIMEOUT;
        end
      end

      S_DIVRESET: begin
        if (divider_edge && (cfg_q.mode == SYSREF_ONE_SHOT || edge_on_grid)) anchor = 1'b1;
        if (ack_seen_q && divider_seen_q) begin
          state_next = S_SETTLE;
        end else if (!ack_seen_q && !half_pending_q && ack_timeout) begin
          state_next = S_ERROR;
          cause_next = CAUSE_ACK_TIMEOUT;
        end
      end

      S_SETTLE: begin
        if (release_next) begin
          state_next = S_ERROR;
          cause_next = CAUSE_START_LATE;
        end else if (settle_done) begin
          state_next = S_START;
        end
      end

      S_START: begin
        if (late || (release_next && write_stopped)) begin
          state_next = S_ERROR;
          cause_next = CAUSE_START_LATE;
        end else if (release_next) begin
          state_next = S_RELEASE;
        end
      end

      S_RELEASE: begin
        if (write_stopped) begin
          state_next = S_ERROR;
          cause_next = CAUSE_START_LATE;
        end else if (!head_ok) begin
          state_next = S_ERROR;
          cause_next = CAUSE_HEAD_WORD;
        end else if (!occupancy_ok) begin
          state_next = S_ERROR;
          cause_next = CAUSE_OCCUPANCY;
        end else begin
          state_next = S_LOCKED;
        end
      end

      S_LOCKED: begin
        if (lock_loss) begin
          cause_next = CAUSE_LOCK_LOST;
          if (cfg_q.policy == POLICY_RELOCK) begin_align = 1'b1;
        end
      end

      S_ERROR: begin
        if (cfg_q.policy == POLICY_RELOCK && cause_q != CAUSE_CONFIG && all_running) begin
          begin_align = 1'b1;
        end
      end

      default: state_next = S_IDLE;
    endcase

    // The check runs alongside SEARCH or DIVRESET, so it can end in any state
    if (check_done && !config_legal) begin
      state_next = S_ERROR;
      cause_next = CAUSE_CONFIG;
    end

    if (cmd_stop) begin
      state_next  = S_IDLE;
      cause_next  = CAUSE_NONE;
      begin_align = 1'b0;
    end else begin
      if (cmd_start) begin
        begin_align = 1'b1;
        cause_next  = CAUSE_NONE;
      end else if (cmd_relock) begin
        begin_align = 1'b1;
      end
      if (begin_align) begin
        state_next = csr.align_cfg.mode == SYSREF_ONE_SHOT ? S_DIVRESET : S_SEARCH;
      end
    end
  end

  assign rephase = state_q == S_SETTLE && state_next == S_START;
  assign settle_next = state_next == S_SETTLE;

  // A write side that stopped after the request may have missed its restart
  // word, and the head-word and occupancy checks cannot always see that, so we
  // fail the start at the release whenever one stopped.
  assign write_stopped = write_stopped_q || (restart_arm_q && !all_running);

  // Sequencing
  logic leaving_align, want_request, raise_request, arm_due;

  assign leaving_align = state_next inside {S_IDLE, S_ERROR} || begin_align;
  assign want_request = req_pending_q || (half_pending_q && half_left_q < PERIOD_W'(NUM_LANES));

  // The write sides' restart tracking is armed six cycles before the request
  // can rise, and the request waits until it has been armed that long with
  // every enabled write side running. A gap that begins in the first request
  // cycle then still finds every tracking armed behind its synchronizer.
  // Arming later than that keeps the hold of a request dropped by a command
  // ahead of the arm, where the tracking ignores it.
  assign arm_due = state_q == S_DIVRESET && !restart_arm_q
      && ((half_pending_q && half_left_q < PERIOD_W'((ARM_LEAD + 2) * NUM_LANES))
      || (req_pending_q && (cfg_q.mode != SYSREF_ONE_SHOT
      || timer_q >= TIMER_W'(ONE_SHOT_ARM))));

  // The request waits for the register check, so illegal settings never
  // reach the analog block.
  assign raise_request = state_q == S_DIVRESET && want_request && !ack_sync && all_running
      && arm_age_q == 3'(ARM_LEAD) && state_next == S_DIVRESET && !begin_align
      && !check_active_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= S_IDLE;
      cause_q <= CAUSE_NONE;
      cfg_q <= CFG_RESET;
      occ_limit_q <= OCC_SUSTAIN_MAX;
      check_active_q <= 1'b0;
      fresh_q <= '0;
      edge_count_q <= '0;
      tries_q <= '0;
      confirm_count_q <= '0;
      last_move_q <= '0;
      half_left_q <= '0;
      half_pending_q <= 1'b0;
      req_pending_q <= 1'b0;
      req_q <= 1'b0;
      await_divider_q <= 1'b0;
      divider_seen_q <= 1'b0;
      ack_seen_q <= 1'b0;
      restart_arm_q <= 1'b0;
      start_valid_q <= 1'b0;
      write_stopped_q <= 1'b0;
      req_age_q <= '0;
      arm_age_q <= '0;
      release_left_q <= '0;
      start_point_q <= '0;
      timer_q <= '0;
      search_cycles_q <= '0;
      search_frames_q <= '0;
      release_q <= 1'b0;
      aligned_q <= 1'b0;
      arm_q <= 1'b0;
      clear_q <= 1'b0;
      ref_lane_q <= '0;
      pair_mode_q <= '0;
      lock_entry_q <= 1'b0;
    end else begin
      state_q <= state_next;
      cause_q <= cause_next;
      arm_q <= csr.cmd_sysref_arm;
      clear_q <= begin_align || cmd_stop;
      release_q <= state_q == S_START && state_next == S_RELEASE;
      lock_entry_q <= state_q == S_RELEASE && state_next == S_LOCKED;

      // Alignment start
      if (begin_align) begin
        cfg_q <= csr.align_cfg;
        // OCC_MAX is clamped to the sustain bound here, so the release check keeps one compare
        occ_limit_q <= csr.align_cfg.occ_max < OCC_SUSTAIN_MAX ? csr.align_cfg.occ_max
            : OCC_SUSTAIN_MAX;
        tries_q <= '0;
      end
      if (begin_align) fresh_q <= 2'd3;
      else if (fresh_q != '0) fresh_q <= fresh_q - 1'b1;
      if (begin_align) check_active_q <= 1'b1;
      else if (check_done || cmd_stop) check_active_q <= 1'b0;
      if (state_q != S_SEARCH) begin
        edge_count_q <= '0;
        search_cycles_q <= '0;
        search_frames_q <= '0;
      end

      // SEARCH
      if (state_q == S_SEARCH) begin
        if (!search_run) begin
          edge_count_q <= '0;
          search_cycles_q <= '0;
          search_frames_q <= '0;
        end else begin
          if (edge_q) begin
            edge_count_q <= (edge_count_q == '0 || !edge_ok_q) ? 4'd1
                : edge_count_q + (edge_count_q != 4'hf);
          end
          if (search_cycles_q == multiframe_cycles_m1) begin
            search_cycles_q <= '0;
            search_frames_q <= search_frames_q + (search_frames_q != 16'hffff);
          end else begin
            search_cycles_q <= search_cycles_q + 1'b1;
          end
        end
      end

      // Half period after an edge
      if ((state_q == S_SEARCH && state_next == S_DIVRESET)
          || (divider_edge && cfg_q.mode != SYSREF_ONE_SHOT && !edge_on_grid)) begin
        half_left_q <= half_base + PERIOD_W'(edge_offset_q);
        half_pending_q <= 1'b1;
      end else if (half_pending_q) begin
        if (half_left_q < PERIOD_W'(NUM_LANES)) begin
          half_pending_q <= 1'b0;
          req_pending_q  <= !raise_request;
        end else begin
          half_left_q <= half_left_q - PERIOD_W'(NUM_LANES);
        end
      end

      // Restart arm ahead of the request
      if (arm_due) restart_arm_q <= 1'b1;
      if (!restart_arm_q || !all_running) arm_age_q <= '0;
      else if (arm_age_q != 3'(ARM_LEAD)) arm_age_q <= arm_age_q + 1'b1;

      // Request and acknowledge
      if (raise_request) begin
        req_pending_q <= 1'b0;
        req_q <= 1'b1;
        await_divider_q <= 1'b1;
        divider_seen_q <= 1'b0;
        ack_seen_q <= 1'b0;
        req_age_q <= '0;
        tries_q <= tries_q + (tries_q != 4'hf);
        arm_q <= 1'b1;
      end else if (req_age_q != 3'(DECISION_DELAY)) begin
        req_age_q <= req_age_q + 1'b1;
      end
      if (req_q && ack_sync) begin
        req_q <= 1'b0;
        ack_seen_q <= 1'b1;
      end

      if (divider_edge) begin
        await_divider_q <= 1'b0;
        if (cfg_q.mode == SYSREF_ONE_SHOT || edge_on_grid) begin
          divider_seen_q <= 1'b1;
          release_left_q <= release_base + START_W'(edge_offset_q);
          start_point_q <= product + START_W'(edge_delta_q);
          ref_lane_q <= 3'(edge_lane_q);
        end else begin
          req_q <= 1'b0;
          restart_arm_q <= 1'b0;
          ack_seen_q <= 1'b0;
        end
      end else if (release_left_q >= START_W'(NUM_LANES)) begin
        release_left_q <= release_left_q - START_W'(NUM_LANES);
      end

      // Timer: acknowledge wait, then settle time
      if ((half_pending_q && half_left_q < PERIOD_W'(NUM_LANES))
          || (begin_align && state_next == S_DIVRESET)
          || (state_q == S_DIVRESET && state_next == S_SETTLE)) begin
        timer_q <= '0;
      end else if (timer_q != '1) begin
        timer_q <= timer_q + 1'b1;
      end

      // Write side stops from the request to the release
      if (raise_request || leaving_align) write_stopped_q <= 1'b0;
      else if (restart_arm_q && !all_running) write_stopped_q <= 1'b1;

      // START and RELEASE
      if (rephase) start_valid_q <= 1'b1;
      if (state_q == S_START && state_next == S_RELEASE) aligned_q <= 1'b1;
      if (state_q == S_RELEASE) begin
        restart_arm_q <= 1'b0;
        start_valid_q <= 1'b0;
        if (state_next != S_LOCKED) aligned_q <= 1'b0;
      end

      // LOCKED
      if (state_q == S_LOCKED && edge_q) begin
        confirm_count_q <= confirm_next;
        last_move_q <= edge_grid_offset_q;
      end
      if (state_q != S_LOCKED) confirm_count_q <= '0;
      if (lock_loss) aligned_q <= 1'b0;

      // Abort
      if (leaving_align) begin
        req_q <= 1'b0;
        req_pending_q <= 1'b0;
        half_pending_q <= 1'b0;
        await_divider_q <= 1'b0;
        divider_seen_q <= 1'b0;
        ack_seen_q <= 1'b0;
        restart_arm_q <= 1'b0;
        start_valid_q <= 1'b0;
        aligned_q <= 1'b0;
      end

      // One-shot mode asks for the divider reset as soon as the check passes
      if (begin_align && state_next == S_DIVRESET) req_pending_q <= 1'b1;

      if (req_q) pair_mode_q <= cfg_q.pair_mode[NUM_GROUPS-1:0] & {NUM_GROUPS{PAIR_EN}};
    end
  end

  assign div_reset_req = req_q;
  assign afe_pair_mode = pair_mode_q;
  assign pair_mode = pair_mode_q;

  // Flush and ingress configuration
  logic [NUM_CH-1:0] flush_q, flush_done;
  logic flush_cfg_pending_q;
  logic [FRAME_W-1:0] ingress_frame_len_m1_q, pending_frame_len_m1_q;
  logic [MFRAME_W-1:0] ingress_mframe_len_m1_q, pending_mframe_len_m1_q;
  logic [NUM_CH-1:0] ingress_ch_enable_q, pending_ch_enable_q;

  assign flush_done = ingress.wr_flushed | ~ingress.wr_running;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flush_q <= BUILT;
      flush_cfg_pending_q <= 1'b0;
      ingress_frame_len_m1_q <= FRAME_W'(1023);
      ingress_mframe_len_m1_q <= MFRAME_W'(8191);
      ingress_ch_enable_q <= BUILT;
      pending_frame_len_m1_q <= FRAME_W'(1023);
      pending_mframe_len_m1_q <= MFRAME_W'(8191);
      pending_ch_enable_q <= BUILT;
    end else if (cmd_stop && stop_legal) begin
      flush_q <= BUILT;
      flush_cfg_pending_q <= 1'b1;
      pending_frame_len_m1_q <= csr.align_cfg.frame_len_m1;
      pending_mframe_len_m1_q <= csr.align_cfg.mframe_len_m1;
      pending_ch_enable_q <= csr.align_cfg.ch_enable[NUM_CH-1:0];
    end else if (cmd_stop || raise_request) begin
      flush_q <= cmd_stop ? BUILT : flush_q | enabled | ingress_ch_enable_q;
      flush_cfg_pending_q <= 1'b1;
      pending_frame_len_m1_q <= cmd_stop ? ingress_frame_len_m1_q : cfg_q.frame_len_m1;
      pending_mframe_len_m1_q <= cmd_stop ? ingress_mframe_len_m1_q : cfg_q.mframe_len_m1;
      pending_ch_enable_q <= cmd_stop ? ingress_ch_enable_q : enabled;
    end else if (flush_cfg_pending_q) begin
      if (&(flush_done | ~flush_q)) begin
        flush_cfg_pending_q <= 1'b0;
        ingress_frame_len_m1_q <= pending_frame_len_m1_q;
        ingress_mframe_len_m1_q <= pending_mframe_len_m1_q;
        ingress_ch_enable_q <= pending_ch_enable_q;
      end
    end else begin
      flush_q <= flush_q & ~flush_done;
    end
  end

  assign ingress.frame_len_m1 = ingress_frame_len_m1_q;
  assign ingress.mframe_len_m1 = ingress_mframe_len_m1_q;
  assign ingress.ch_enable = ingress_ch_enable_q;
  assign ingress.flush = flush_q;
  assign ingress.align_mode = state_q inside {S_DIVRESET, S_SETTLE, S_START, S_RELEASE, S_LOCKED};
  assign ingress.restart_arm = restart_arm_q;
  assign ingress.start_point = start_point_q;
  assign ingress.start_valid = start_valid_q;
  assign ingress.release_pulse = release_q;
  assign ingress.aligned = aligned_q;
  assign ingress.lock_event = lock_entry_q;

  // Capture settings. The capture resolves the edge of word t - 2 in the
  // cycle that begins an alignment, before cfg_q has loaded, and that edge
  // already belongs to the new run, so it sees the settings being taken.
  assign sysref.mode = begin_align ? csr.align_cfg.mode : cfg_q.mode;
  assign sysref.margin_side = begin_align ? csr.align_cfg.margin_side : cfg_q.margin_side;
  assign sysref.period = period_q;
  assign sysref.arm = arm_q;
  assign sysref.clear = clear_q;

  // Interrupt events
  always_comb begin
    events = '0;
    events[IRQ_LOCKED] = state_q == S_RELEASE && state_next == S_LOCKED;
    events[IRQ_ALIGN_ERROR] = state_next == S_ERROR && state_q != S_ERROR;
    events[IRQ_PHASE_MOVE] = phase_move;
    events[IRQ_MARGIN] = margin_event;
    events[IRQ_PERIOD_ERROR] = sysref.period_error;
    events[IRQ_GAP] = sysref.gap;
    events[IRQ_CONFIG_ERROR] = (check_done && !config_legal) || (cmd_stop && !stop_legal);
    events[IRQ_LOCK_LOST] = lock_loss;
  end

  logic [IRQ_GLOBAL_W-1:0] events_q;

  always_ff @(posedge clk) begin
    if (!rst_n) events_q <= '0;
    else events_q <= events;
  end

  assign csr.evt_global = events_q;
  assign csr.evt_lock   = lock_entry_q;

  // Status
  logic [LANE_W-1:0] status_nominal_q, status_resolved_q;
  logic signed [1:0] status_delta_q;
  logic status_margin_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_nominal_q <= '0;
      status_resolved_q <= '0;
      status_delta_q <= '0;
      status_margin_q <= 1'b0;
    end else if (sysref.edge_valid) begin
      status_nominal_q <= sysref.nominal_lane;
      status_resolved_q <= sysref.resolved_lane;
      status_delta_q <= sysref.delta;
      status_margin_q <= sysref.margin;
    end
  end

  always_comb begin
    csr.align_status = '0;
    unique case (state_q)
      S_SEARCH: csr.align_status.state = ALIGN_SEARCH;
      S_DIVRESET: csr.align_status.state = ALIGN_DIVRESET;
      S_SETTLE: csr.align_status.state = ALIGN_SETTLE;
      S_START: csr.align_status.state = ALIGN_START;
      S_RELEASE: csr.align_status.state = ALIGN_RELEASE;
      S_LOCKED: csr.align_status.state = ALIGN_LOCKED;
      S_ERROR: csr.align_status.state = ALIGN_ERROR;
      default: csr.align_status.state = ALIGN_IDLE;
    endcase
    csr.align_status.cause = cause_q;
    csr.align_status.locked = state_q == S_LOCKED;
    csr.align_status.aligned = aligned_q;
    csr.align_status.ref_lane = ref_lane_q;
    csr.align_status.edge_count = edge_count_q;
    csr.align_status.divreset_tries = tries_q;

    csr.sysref_status = '0;
    csr.sysref_status.last_lane_nominal = 3'(status_nominal_q);
    csr.sysref_status.last_lane_resolved = 3'(status_resolved_q);
    csr.sysref_status.last_delta = status_delta_q;
    csr.sysref_status.last_margin = status_margin_q;
    csr.sysref_status.armed = sysref.armed;
  end

endmodule
