// APB4 register block of Roselite-TIADC.
// Writes complete without wait states and reads with one. The word address is
// registered in every cycle with PSEL, so the read multiplexer starts from
// flops and the first access cycle loads PRDATA. Shadow registers are copied to
// the committed set in the first frame-boundary cycle after a commit request,
// and interrupts are the registered OR of status and enable.
module rsl_apb_regs
  import rsl_pkg::*;
#(
    parameter int unsigned NUM_CH = 4,
    parameter int unsigned NUM_LANES = 8,
    parameter bit PAIR_EN = 1'b1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic           [15:0] paddr,
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic           [31:0] pwdata,
    input  logic           [ 3:0] pstrb,
    input  logic           [ 2:0] pprot,
    output logic                  pready,
    output logic           [31:0] prdata,
    output logic                  pslverr,
    output logic                  irq,
           rsl_csr_if.regs        csr
);

  localparam int unsigned NUM_GROUPS = NUM_CH / 2;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WORD_W = 6;  // word inside the 256-byte control bank
  localparam int unsigned CH_SEL_W = 2;
  localparam int unsigned LANE_SEL_W = 3;
  localparam int unsigned CAL_SEL_W = 4;
  localparam int unsigned NUM_CAL_WORDS = 1 << CAL_SEL_W;
  localparam int unsigned SLOT_W = 8;  // per-channel and per-group interrupt slot

  // Address banks
  localparam int unsigned BANK_MAIN = 0;
  localparam int unsigned BANK_COEF = 1;
  localparam int unsigned BANK_COEF_ACTIVE = 2;
  localparam int unsigned BANK_TRIM = 3;
  localparam int unsigned BANK_TRIM_ACTIVE = 4;
  localparam int unsigned BANK_CAL = 5;
  localparam int unsigned BANK_TAP = 6;
  localparam int unsigned BANK_TAP_ACTIVE = 7;
  localparam int unsigned NUM_BANKS = 8;

  // Field positions
  localparam int unsigned STATUS_STATE_LSB = 4;
  localparam int unsigned STATUS_LOCKED_BIT = 8;
  localparam int unsigned STATUS_ALIGNED_BIT = 9;
  localparam int unsigned STATUS_CH_LSB = 16;
  localparam int unsigned COEF_GAIN_LSB = 16;

  function automatic logic [DATA_W-1:0] slot_mask(input int unsigned slots,
                                                  input int unsigned width);
    slot_mask = '0;
    for (int unsigned slot = 0; slot < slots; slot++) begin
      slot_mask |= DATA_W'((1 << width) - 1) << (SLOT_W * slot);
    end
  endfunction

  // Interrupt layout
  localparam logic [DATA_W-1:0] IRQ_MASK = DATA_W'((1 << IRQ_GLOBAL_W) - 1);
  localparam logic [DATA_W-1:0] CH_IRQ_MASK = slot_mask(NUM_CH, CH_IRQ_W);
  localparam logic [DATA_W-1:0] CAL_IRQ_MASK = slot_mask(NUM_GROUPS, CAL_IRQ_W);
  localparam logic [DATA_W-1:0] BUILD_VALUE = {23'h0, PAIR_EN, 4'(NUM_LANES), 4'(NUM_CH)};

  // Address decode
  logic [ NUM_BANKS-1:0] bank_hit;
  logic                  addr_mapped;
  logic                  addr_writable;
  logic [  CH_SEL_W-1:0] addr_channel;
  logic [LANE_SEL_W-1:0] addr_lane;
  logic                  addr_group;
  logic [ CAL_SEL_W-1:0] addr_cal_word;

  assign addr_channel  = paddr[6:5];
  assign addr_lane     = paddr[4:2];
  assign addr_group    = paddr[6];
  assign addr_cal_word = paddr[5:2];

  always_comb begin
    bank_hit = '0;
    if (paddr[1:0] == 2'b00) begin
      bank_hit[BANK_MAIN]        = paddr[15:8] == 8'h00;
      bank_hit[BANK_COEF]        = paddr[15:7] == REG_COEF_BASE[15:7];
      bank_hit[BANK_COEF_ACTIVE] = paddr[15:7] == REG_COEF_ACTIVE_BASE[15:7];
      bank_hit[BANK_TAP]         = paddr[15:7] == REG_TAP_BASE[15:7];
      bank_hit[BANK_TAP_ACTIVE]  = paddr[15:7] == REG_TAP_ACTIVE_BASE[15:7];
      bank_hit[BANK_TRIM]        = paddr[15:7] == REG_TRIM_BASE[15:7];
      bank_hit[BANK_TRIM_ACTIVE] = paddr[15:7] == REG_TRIM_ACTIVE_BASE[15:7];
      bank_hit[BANK_CAL]         = paddr[15:7] == REG_CAL_BASE[15:7];
    end
  end

  always_comb begin
    addr_mapped   = 1'b0;
    addr_writable = 1'b0;
    if (bank_hit[BANK_MAIN]) begin
      case (paddr[7:0])
        REG_ID[7:0], REG_BUILD[7:0], REG_STATUS[7:0], REG_ALIGN_STATUS[7:0],
            REG_SYSREF_STATUS[7:0]: begin
          addr_mapped = 1'b1;
        end
        REG_CMD[7:0], REG_IRQ_STATUS[7:0], REG_IRQ_ENABLE[7:0], REG_CH_IRQ_STATUS[7:0],
            REG_CH_IRQ_ENABLE[7:0], REG_CAL_IRQ_STATUS[7:0], REG_CAL_IRQ_ENABLE[7:0],
            REG_ALIGN_CTRL[7:0], REG_FRAME_LEN[7:0], REG_MFRAME_LEN[7:0], REG_RELEASE[7:0],
            REG_SETTLE[7:0], REG_SEARCH_TIMEOUT[7:0], REG_LOCK_COUNT[7:0], REG_DP_CTRL[7:0],
            REG_SKEW_CTRL[7:0], REG_SKEW_WINDOW[7:0]: begin
          addr_mapped   = 1'b1;
          addr_writable = 1'b1;
        end
        default: begin
          if (paddr[7:5] == REG_SKEW_STAT_BASE[7:5] && 32'(paddr[4:2]) < NUM_CH) begin
            addr_mapped = 1'b1;
          end
          if (paddr[7:5] == REG_DROP_COUNT_BASE[7:5] && 32'(paddr[4:2]) < NUM_CH) begin
            addr_mapped   = 1'b1;
            addr_writable = 1'b1;
          end
        end
      endcase
    end
    if ((bank_hit[BANK_COEF] || bank_hit[BANK_COEF_ACTIVE] || bank_hit[BANK_TAP] ||
         bank_hit[BANK_TAP_ACTIVE] || bank_hit[BANK_TRIM] || bank_hit[BANK_TRIM_ACTIVE]) &&
        32'(addr_channel) < NUM_CH && 32'(addr_lane) < NUM_LANES) begin
      addr_mapped   = 1'b1;
      addr_writable = bank_hit[BANK_COEF] || bank_hit[BANK_TAP] || bank_hit[BANK_TRIM];
    end
    if (bank_hit[BANK_CAL] && 32'(addr_group) < NUM_GROUPS &&
        {addr_cal_word, 2'b00} <= CAL_TAP_CTRL) begin
      addr_mapped   = 1'b1;
      addr_writable = {addr_cal_word, 2'b00} != CAL_STATUS;
    end
  end

  // Access control
  logic                             pready_q;
  logic                             pslverr_q;
  logic [   DATA_W-1:0]             prdata_q;
  logic                             addr_valid_q;
  logic [NUM_BANKS-1:0]             bank_q;
  logic [   WORD_W-1:0]             word_q;
  logic [NUM_BANKS-1:0][DATA_W-1:0] bank_rdata;
  logic                             read_done_next;
  logic                             write_done_next;
  logic                             write_done;
  logic [   DATA_W-1:0]             read_data;
  logic [   DATA_W-1:0]             write_mask;

  // A read completes one cycle after its address is registered. The address
  // is taken in every cycle with PSEL, so an access phase that arrives without
  // a setup cycle after reset just waits one more cycle.
  assign read_done_next  = psel && penable && !pwrite && !pready_q && addr_valid_q;
  assign write_done_next = psel && pwrite && !(penable && pready_q);
  assign write_done      = psel && penable && pwrite && pready_q && !pslverr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready_q     <= 1'b0;
      pslverr_q    <= 1'b0;
      addr_valid_q <= 1'b0;
      bank_q       <= '0;
      word_q       <= '0;
    end else begin
      pready_q <= read_done_next || write_done_next;
      pslverr_q     <= (read_done_next && !addr_mapped) ||
          (write_done_next && !(addr_mapped && addr_writable));
      addr_valid_q <= psel;
      if (psel) begin
        bank_q <= bank_hit;
        word_q <= paddr[7:2];
      end
    end
  end

  always_comb begin
    read_data = '0;
    for (int unsigned bank = 0; bank < NUM_BANKS; bank++) begin
      read_data |= bank_q[bank] ? bank_rdata[bank] : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prdata_q <= '0;
    end else if (read_done_next) begin
      prdata_q <= read_data;
    end
  end

  assign pready  = pready_q;
  assign pslverr = pslverr_q;
  assign prdata  = prdata_q;

  always_comb begin
    for (int unsigned byte_index = 0; byte_index < STRB_W; byte_index++) begin
      write_mask[8*byte_index+:8] = {8{pstrb[byte_index]}};
    end
  end

  // Write strobes
  logic              write_main;
  logic              write_cmd;
  logic              write_irq_status;
  logic              write_irq_enable;
  logic              write_ch_irq_status;
  logic              write_ch_irq_enable;
  logic              write_cal_irq_status;
  logic              write_cal_irq_enable;
  logic              write_lock_count;
  logic [NUM_CH-1:0] write_drop_count;

  assign write_main           = write_done && bank_q[BANK_MAIN];
  assign write_cmd            = write_main && word_q == REG_CMD[7:2];
  assign write_irq_status     = write_main && word_q == REG_IRQ_STATUS[7:2];
  assign write_irq_enable     = write_main && word_q == REG_IRQ_ENABLE[7:2];
  assign write_ch_irq_status  = write_main && word_q == REG_CH_IRQ_STATUS[7:2];
  assign write_ch_irq_enable  = write_main && word_q == REG_CH_IRQ_ENABLE[7:2];
  assign write_cal_irq_status = write_main && word_q == REG_CAL_IRQ_STATUS[7:2];
  assign write_cal_irq_enable = write_main && word_q == REG_CAL_IRQ_ENABLE[7:2];
  assign write_lock_count     = write_main && word_q == REG_LOCK_COUNT[7:2];

  always_comb begin
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      write_drop_count[ch] = write_main && word_q == REG_DROP_COUNT_BASE[7:2] + WORD_W'(ch);
    end
  end

  // Commands
  logic cmd_byte;
  logic commit_request;
  logic cmd_align_start_q;
  logic cmd_align_stop_q;
  logic cmd_relock_q;
  logic cmd_sysref_arm_q;

  assign cmd_byte       = write_cmd && pstrb[0];
  assign commit_request = cmd_byte && pwdata[CMD_COMMIT];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cmd_align_start_q <= 1'b0;
      cmd_align_stop_q  <= 1'b0;
      cmd_relock_q      <= 1'b0;
      cmd_sysref_arm_q  <= 1'b0;
    end else begin
      cmd_align_stop_q <= cmd_byte && pwdata[CMD_ALIGN_STOP];
      cmd_align_start_q <= cmd_byte && pwdata[CMD_ALIGN_START] && !pwdata[CMD_ALIGN_STOP];
      cmd_relock_q      <= cmd_byte && pwdata[CMD_RELOCK] && !pwdata[CMD_ALIGN_STOP] &&
          !pwdata[CMD_ALIGN_START];
      cmd_sysref_arm_q <= cmd_byte && pwdata[CMD_SYSREF_ARM];
    end
  end

  assign csr.cmd_align_start = cmd_align_start_q;
  assign csr.cmd_align_stop  = cmd_align_stop_q;
  assign csr.cmd_relock      = cmd_relock_q;
  assign csr.cmd_sysref_arm  = cmd_sysref_arm_q;

  // Configuration and shadow registers
  logic                                                 commit_pending;
  logic                                                 commit_apply;
  logic [    DATA_W-1:0]                                align_ctrl;
  logic [    DATA_W-1:0]                                frame_len;
  logic [    DATA_W-1:0]                                mframe_len;
  logic [    DATA_W-1:0]                                release_word;
  logic [    DATA_W-1:0]                                settle;
  logic [    DATA_W-1:0]                                search_timeout;
  logic [    DATA_W-1:0]                                dp_ctrl;
  logic [    DATA_W-1:0]                                skew_ctrl;
  logic [    DATA_W-1:0]                                skew_window;
  logic [    NUM_CH-1:0][    NUM_LANES-1:0][DATA_W-1:0] coef_shadow;
  logic [    NUM_CH-1:0][    NUM_LANES-1:0][ TAP_W-1:0] tap_shadow;
  logic [    NUM_CH-1:0][    NUM_LANES-1:0][DATA_W-1:0] trim_shadow;
  logic [NUM_GROUPS-1:0][NUM_CAL_WORDS-1:0][DATA_W-1:0] cal_shadow;

  rsl_apb_config #(
      .NUM_CH   (NUM_CH),
      .NUM_LANES(NUM_LANES),
      .PAIR_EN  (PAIR_EN)
  ) u_config (
      .clk           (clk),
      .rst_n         (rst_n),
      .write_main    (write_main),
      .write_coef    (write_done && bank_q[BANK_COEF]),
      .write_tap     (write_done && bank_q[BANK_TAP]),
      .write_trim    (write_done && bank_q[BANK_TRIM]),
      .write_cal     (write_done && bank_q[BANK_CAL]),
      .write_word    (word_q),
      .write_data    (pwdata),
      .write_mask    (write_mask),
      .commit_request(commit_request),
      .commit_pending(commit_pending),
      .commit_apply  (commit_apply),
      .align_ctrl    (align_ctrl),
      .frame_len     (frame_len),
      .mframe_len    (mframe_len),
      .release_word  (release_word),
      .settle        (settle),
      .search_timeout(search_timeout),
      .dp_ctrl       (dp_ctrl),
      .skew_ctrl     (skew_ctrl),
      .skew_window   (skew_window),
      .coef_shadow   (coef_shadow),
      .tap_shadow    (tap_shadow),
      .trim_shadow   (trim_shadow),
      .cal_shadow    (cal_shadow),
      .csr           (csr)
  );

  // Interrupts
  logic [DATA_W-1:0] irq_events;
  logic [DATA_W-1:0] ch_irq_events;
  logic [DATA_W-1:0] cal_irq_events;
  logic [DATA_W-1:0] irq_status;
  logic [DATA_W-1:0] irq_enable;
  logic [DATA_W-1:0] ch_irq_status;
  logic [DATA_W-1:0] ch_irq_enable;
  logic [DATA_W-1:0] cal_irq_status;
  logic [DATA_W-1:0] cal_irq_enable;
  logic              irq_pending;
  logic              ch_irq_pending;
  logic              cal_irq_pending;
  logic              irq_q;

  // The alignment unit drives COMMIT_DONE of evt_global as zero
  always_comb begin
    irq_events = DATA_W'(csr.evt_global);
    irq_events[IRQ_COMMIT_DONE] = commit_apply;
    ch_irq_events = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      ch_irq_events[SLOT_W*ch+CH_IRQ_SLIP]      = csr.evt_ingress[ch][CH_IRQ_SLIP];
      ch_irq_events[SLOT_W*ch+CH_IRQ_OVERFLOW]  = csr.evt_ingress[ch][CH_IRQ_OVERFLOW];
      ch_irq_events[SLOT_W*ch+CH_IRQ_UNDERFLOW] = csr.evt_ingress[ch][CH_IRQ_UNDERFLOW];
      ch_irq_events[SLOT_W*ch+CH_IRQ_LOST]      = csr.evt_ingress[ch][CH_IRQ_LOST];
      ch_irq_events[SLOT_W*ch+CH_IRQ_DROP]      = csr.evt_drop[ch];
      ch_irq_events[SLOT_W*ch+CH_IRQ_DRIFT]     = csr.evt_drift[ch];
    end
    cal_irq_events = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      cal_irq_events[SLOT_W*group+:CAL_IRQ_W] = csr.evt_cal[group];
    end
  end

  rsl_irq_reg #(
      .WIDTH    (DATA_W),
      .IMPL_MASK(IRQ_MASK)
  ) u_irq_global (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_write(write_irq_status),
      .enable_write(write_irq_enable),
      .write_data  (pwdata),
      .write_mask  (write_mask),
      .events      (irq_events),
      .status      (irq_status),
      .enable      (irq_enable),
      .pending     (irq_pending)
  );

  rsl_irq_reg #(
      .WIDTH    (DATA_W),
      .IMPL_MASK(CH_IRQ_MASK)
  ) u_irq_channel (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_write(write_ch_irq_status),
      .enable_write(write_ch_irq_enable),
      .write_data  (pwdata),
      .write_mask  (write_mask),
      .events      (ch_irq_events),
      .status      (ch_irq_status),
      .enable      (ch_irq_enable),
      .pending     (ch_irq_pending)
  );

  rsl_irq_reg #(
      .WIDTH    (DATA_W),
      .IMPL_MASK(CAL_IRQ_MASK)
  ) u_irq_cal (
      .clk         (clk),
      .rst_n       (rst_n),
      .status_write(write_cal_irq_status),
      .enable_write(write_cal_irq_enable),
      .write_data  (pwdata),
      .write_mask  (write_mask),
      .events      (cal_irq_events),
      .status      (cal_irq_status),
      .enable      (cal_irq_enable),
      .pending     (cal_irq_pending)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= irq_pending || ch_irq_pending || cal_irq_pending;
    end
  end

  assign irq = irq_q;

  // Counters
  logic [DATA_W-1:0] lock_count;
  logic [NUM_CH-1:0][DATA_W-1:0] drop_count;

  rsl_reg_counter #(
      .WIDTH(DATA_W)
  ) u_lock_count (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (write_lock_count),
      .increment(csr.evt_lock),
      .count    (lock_count)
  );

  for (genvar ch = 0; ch < NUM_CH; ch++) begin : g_drop_count
    rsl_reg_counter #(
        .WIDTH(DATA_W)
    ) u_drop_count (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (write_drop_count[ch]),
        .increment(csr.evt_drop[ch]),
        .count    (drop_count[ch])
    );
  end

  logic [NUM_GROUPS-1:0] write_cal_windows;
  logic [NUM_GROUPS-1:0][DATA_W-1:0] cal_windows;

  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_cal_windows
    assign write_cal_windows[group] = write_done && bank_q[BANK_CAL] &&
        word_q[CAL_SEL_W] == 1'(group) && word_q[CAL_SEL_W-1:0] == CAL_WINDOWS[5:2];

    rsl_reg_counter #(
        .WIDTH(DATA_W)
    ) u_cal_windows (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (write_cal_windows[group]),
        .increment(csr.evt_cal_window[group]),
        .count    (cal_windows[group])
    );
  end

  // Status words
  logic [DATA_W-1:0] status_word;
  logic [DATA_W-1:0] align_status_word;
  logic [DATA_W-1:0] sysref_status_word;

  always_comb begin
    status_word                        = '0;
    status_word[0]                     = commit_pending;
    status_word[STATUS_STATE_LSB+:4]   = csr.align_status.state;
    status_word[STATUS_LOCKED_BIT]     = csr.align_status.locked;
    status_word[STATUS_ALIGNED_BIT]    = csr.align_status.aligned;
    status_word[STATUS_CH_LSB+:NUM_CH] = csr.ch_running;

    align_status_word                  = '0;
    align_status_word[3:0]             = csr.align_status.state;
    align_status_word[7:4]             = csr.align_status.cause;
    align_status_word[8]               = csr.align_status.locked;
    align_status_word[9]               = csr.align_status.aligned;
    align_status_word[14:12]           = csr.align_status.ref_lane;
    align_status_word[19:16]           = csr.align_status.edge_count;
    align_status_word[23:20]           = csr.align_status.divreset_tries;

    sysref_status_word                 = '0;
    sysref_status_word[2:0]            = csr.sysref_status.last_lane_nominal;
    sysref_status_word[6:4]            = csr.sysref_status.last_lane_resolved;
    sysref_status_word[9:8]            = csr.sysref_status.last_delta;
    sysref_status_word[12]             = csr.sysref_status.last_margin;
    sysref_status_word[16]             = csr.sysref_status.armed;
  end

  // Read selection from the registered address
  logic [  CH_SEL_W-1:0] read_channel;
  logic [LANE_SEL_W-1:0] read_lane;
  logic                  read_group;
  logic [ CAL_SEL_W-1:0] read_cal_word;

  assign read_channel  = word_q[LANE_SEL_W+:CH_SEL_W];
  assign read_lane     = word_q[LANE_SEL_W-1:0];
  assign read_group    = word_q[CAL_SEL_W];
  assign read_cal_word = word_q[CAL_SEL_W-1:0];

  always_comb begin
    bank_rdata[BANK_MAIN] = '0;
    case ({
      word_q, 2'b00
    })
      REG_ID[7:0]:             bank_rdata[BANK_MAIN] = RSL_ID;
      REG_BUILD[7:0]:          bank_rdata[BANK_MAIN] = BUILD_VALUE;
      REG_STATUS[7:0]:         bank_rdata[BANK_MAIN] = status_word;
      REG_IRQ_STATUS[7:0]:     bank_rdata[BANK_MAIN] = irq_status;
      REG_IRQ_ENABLE[7:0]:     bank_rdata[BANK_MAIN] = irq_enable;
      REG_CH_IRQ_STATUS[7:0]:  bank_rdata[BANK_MAIN] = ch_irq_status;
      REG_CH_IRQ_ENABLE[7:0]:  bank_rdata[BANK_MAIN] = ch_irq_enable;
      REG_CAL_IRQ_STATUS[7:0]: bank_rdata[BANK_MAIN] = cal_irq_status;
      REG_CAL_IRQ_ENABLE[7:0]: bank_rdata[BANK_MAIN] = cal_irq_enable;
      REG_ALIGN_CTRL[7:0]:     bank_rdata[BANK_MAIN] = align_ctrl;
      REG_FRAME_LEN[7:0]:      bank_rdata[BANK_MAIN] = frame_len;
      REG_MFRAME_LEN[7:0]:     bank_rdata[BANK_MAIN] = mframe_len;
      REG_RELEASE[7:0]:        bank_rdata[BANK_MAIN] = release_word;
      REG_SETTLE[7:0]:         bank_rdata[BANK_MAIN] = settle;
      REG_SEARCH_TIMEOUT[7:0]: bank_rdata[BANK_MAIN] = search_timeout;
      REG_ALIGN_STATUS[7:0]:   bank_rdata[BANK_MAIN] = align_status_word;
      REG_SYSREF_STATUS[7:0]:  bank_rdata[BANK_MAIN] = sysref_status_word;
      REG_LOCK_COUNT[7:0]:     bank_rdata[BANK_MAIN] = lock_count;
      REG_DP_CTRL[7:0]:        bank_rdata[BANK_MAIN] = dp_ctrl;
      REG_SKEW_CTRL[7:0]:      bank_rdata[BANK_MAIN] = skew_ctrl;
      REG_SKEW_WINDOW[7:0]:    bank_rdata[BANK_MAIN] = skew_window;
      default: begin
        for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
          if (word_q == REG_SKEW_STAT_BASE[7:2] + WORD_W'(ch)) begin
            bank_rdata[BANK_MAIN] = csr.skew_stat[ch];
          end
          if (word_q == REG_DROP_COUNT_BASE[7:2] + WORD_W'(ch)) begin
            bank_rdata[BANK_MAIN] = drop_count[ch];
          end
        end
      end
    endcase
  end

  always_comb begin
    bank_rdata[BANK_COEF]        = '0;
    bank_rdata[BANK_COEF_ACTIVE] = '0;
    bank_rdata[BANK_TAP]         = '0;
    bank_rdata[BANK_TAP_ACTIVE]  = '0;
    bank_rdata[BANK_TRIM]        = '0;
    bank_rdata[BANK_TRIM_ACTIVE] = '0;
    for (int unsigned ch = 0; ch < NUM_CH; ch++) begin
      for (int unsigned lane = 0; lane < NUM_LANES; lane++) begin
        if (read_channel == CH_SEL_W'(ch) && read_lane == LANE_SEL_W'(lane)) begin
          bank_rdata[BANK_COEF] = coef_shadow[ch][lane];
          bank_rdata[BANK_COEF_ACTIVE][OFFSET_W-1:0] = csr.coef_active_offset[ch][lane];
          bank_rdata[BANK_COEF_ACTIVE][COEF_GAIN_LSB+:GAIN_W] = csr.coef_active_gain[ch][lane];
          bank_rdata[BANK_TAP][TAP_W-1:0] = tap_shadow[ch][lane];
          bank_rdata[BANK_TAP_ACTIVE][TAP_W-1:0] = csr.coef_active_tap[ch][lane];
          bank_rdata[BANK_TRIM] = trim_shadow[ch][lane];
          bank_rdata[BANK_TRIM_ACTIVE][TRIM_W-1:0] = csr.trim_active[ch][lane];
        end
      end
    end
  end

  always_comb begin
    bank_rdata[BANK_CAL] = '0;
    for (int unsigned group = 0; group < NUM_GROUPS; group++) begin
      if (read_group == 1'(group)) begin
        bank_rdata[BANK_CAL] = cal_shadow[group][read_cal_word];
        if ({read_cal_word, 2'b00} == CAL_STATUS) begin
          bank_rdata[BANK_CAL][1:0]  = csr.cal_status[group].state;
          bank_rdata[BANK_CAL][3:2]  = csr.cal_status[group].gear_offset;
          bank_rdata[BANK_CAL][5:4]  = csr.cal_status[group].gear_gain;
          bank_rdata[BANK_CAL][7:6]  = csr.cal_status[group].gear_skew;
          bank_rdata[BANK_CAL][8]    = csr.cal_status[group].frozen;
          bank_rdata[BANK_CAL][11:9] = csr.cal_status[group].freeze_reason;
          bank_rdata[BANK_CAL][12]   = csr.cal_status[group].converged;
          bank_rdata[BANK_CAL][14:13] = csr.cal_status[group].set_track;
          bank_rdata[BANK_CAL][17:16] = csr.cal_status[group].set_running;
          bank_rdata[BANK_CAL][21:20] = csr.cal_status[group].set_late;
          bank_rdata[BANK_CAL][23:22] = csr.cal_status[group].gear_tap;
        end
        if ({read_cal_word, 2'b00} == CAL_WINDOWS) begin
          bank_rdata[BANK_CAL] = cal_windows[group];
        end
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{pprot, csr.evt_global[IRQ_COMMIT_DONE]};

endmodule
