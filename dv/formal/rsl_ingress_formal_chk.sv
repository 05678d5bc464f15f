// Scoreboard of one elastic buffer for the formal run, bound into rsl_ingress
module rsl_ingress_formal_chk
  import rsl_pkg::*;
#(
    parameter int unsigned SEQ_W  = 8,
    parameter int unsigned STEP_W = FRAME_W + 2
) (
    input logic                clk,
    input logic                rst_n,
    input logic                adc_clk,
    input logic                adc_rst_n,
    input logic                ram_we,
    input logic [EB_PTR_W-2:0] ram_waddr,
    input logic [EB_PTR_W-2:0] ram_raddr,
    input logic                rd_pop,
    input logic                rd_equalize,
    input logic [EB_PTR_W-1:0] wr_gray,
    input logic [EB_PTR_W-1:0] rd_gray,
    input logic [EB_PTR_W-1:0] wr_ptr,
    input logic [EB_PTR_W-1:0] rd_ptr,
    input logic [EB_PTR_W-1:0] wr_gray_seen_first,
    input logic [EB_PTR_W-1:0] wr_gray_seen,
    input logic [EB_PTR_W-1:0] rd_gray_seen_first,
    input logic [EB_PTR_W-1:0] rd_gray_seen,
    input logic [  STEP_W-1:0] take_step,
    input logic                head_mark,
    input logic [  STEP_W-1:0] check_step,
    input logic                step_switch
);

  // Write side: number every stored word and remember it by address
  logic [   SEQ_W-1:0] write_seq_q;
  logic [   SEQ_W-1:0] stored_seq_q             [EB_DEPTH];
  logic [  STEP_W-1:0] stored_step_q            [EB_DEPTH];
  logic                adc_init_q = 1'b1;
  logic                adc_reset_seen_q = 1'b0;
  logic                adc_rst_n_q;
  logic [EB_PTR_W-1:0] wr_gray_q;

  // Read side: the number of the word the next pop must return
  logic [   SEQ_W-1:0] expect_seq_q;
  logic                tracking_q = 1'b0;
  logic                core_init_q = 1'b1;
  logic                core_reset_seen_q = 1'b0;
  logic                rst_n_q;
  logic                equalize_q;
  logic [EB_PTR_W-1:0] rd_gray_q;

  logic [   SEQ_W-1:0] unread;

  assign unread = write_seq_q - expect_seq_q;

  always_ff @(posedge adc_clk) begin
    adc_init_q  <= 1'b0;
    adc_rst_n_q <= adc_rst_n;
    wr_gray_q   <= wr_gray;
    if (!adc_rst_n) adc_reset_seen_q <= 1'b1;
    if (ram_we) begin
      stored_seq_q[ram_waddr] <= write_seq_q;
      stored_step_q[ram_waddr] <= take_step;
      write_seq_q <= write_seq_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    core_init_q <= 1'b0;
    rst_n_q     <= rst_n;
    equalize_q  <= rd_equalize;
    rd_gray_q   <= rd_gray;
    if (!rst_n) core_reset_seen_q <= 1'b1;
    if (!rst_n) begin
      tracking_q <= 1'b0;
    end else if (rd_equalize) begin
      tracking_q   <= 1'b1;
      expect_seq_q <= write_seq_q;
    end else if (rd_pop) begin
      expect_seq_q <= expect_seq_q + 1'b1;
    end
  end

  // Pops return the oldest unread word, and only a word that was written
  always_ff @(posedge clk) begin
    if (rst_n && rd_pop) begin
      assert (tracking_q);
      assert (unread != '0 && unread <= SEQ_W'(EB_DEPTH));
      assert (stored_seq_q[ram_raddr] == expect_seq_q);
    end
  end

  // A frame that starts at a popped marker is checked with the step the
  // write side held when it wrote that marker
  always_ff @(posedge clk) begin
    if (rst_n && rd_pop && tracking_q && head_mark) begin
      assert (check_step == stored_step_q[ram_raddr]);
    end
  end

  // Writes never land on an unread word
  always_ff @(posedge adc_clk) begin
    if (adc_rst_n && ram_we && tracking_q) begin
      assert (unread < SEQ_W'(EB_DEPTH));
    end
  end

`ifdef INGRESS_INVARIANTS
  // Pointer invariants, valid only while no reset follows the power-up
  // reset. Every unread word sits between the two pointers in write order.
  logic [EB_PTR_W-1:0] pointer_distance;
  logic [EB_PTR_W-1:0] window[6];
  logic [EB_PTR_W+2:0] window_sum;

  function automatic logic [EB_PTR_W-1:0] binary(input logic [EB_PTR_W-1:0] gray);
    for (int bit_index = EB_PTR_W - 1; bit_index >= 0; bit_index--) begin
      binary[bit_index] = ^(gray >> bit_index);
    end
  endfunction

  assign pointer_distance = wr_ptr - rd_ptr;

  // Oldest to newest: the read pointer as the write side has it, the read
  // pointer, the write pointer as the read side has it, the write pointer.
  // Each step is a distance, and they add up to at most one buffer.
  assign window[0] = binary(rd_gray_seen_first) - binary(rd_gray_seen);
  assign window[1] = binary(rd_gray) - binary(rd_gray_seen_first);
  assign window[2] = binary(wr_gray_seen) - binary(rd_gray);
  assign window[3] = binary(wr_gray_seen_first) - binary(wr_gray_seen);
  assign window[4] = binary(wr_gray) - binary(wr_gray_seen_first);
  assign window[5] = binary(wr_gray) - binary(rd_gray_seen);
  assign window_sum = (EB_PTR_W + 3)'(window[0]) + (EB_PTR_W + 3)'(window[1]) +
      (EB_PTR_W + 3)'(window[2]) + (EB_PTR_W + 3)'(window[3]) + (EB_PTR_W + 3)'(window[4]);

  always_comb begin
    if (adc_reset_seen_q && core_reset_seen_q) begin
      assert (binary(wr_gray) == wr_ptr);
      assert (binary(rd_gray) == rd_ptr);
      assert (window_sum == (EB_PTR_W + 3)'(window[5]));
      assert (window[5] <= EB_PTR_W'(EB_DEPTH));
    end
    if (tracking_q) begin
      assert (SEQ_W'(pointer_distance) == unread);
      for (int address = 0; address < EB_DEPTH; address++) begin
        if (SEQ_W'(4'(address - rd_ptr)) < unread) begin
          assert (stored_seq_q[address] == expect_seq_q + SEQ_W'(4'(address - rd_ptr)));
        end
      end
    end
  end
`endif

  // Reachability of a half-full pop, a flush that discards words and a
  // frame length change at a popped marker
  always_ff @(posedge clk) begin
    if (rst_n && tracking_q) begin
      cover (rd_pop && unread == SEQ_W'(EB_DEPTH / 2));
      cover (rd_equalize && unread != '0);
      cover (step_switch);
    end
  end

  // One Gray bit per pointer step, apart from resets and the flush jump
  always_comb begin
    if (!adc_init_q && adc_reset_seen_q && adc_rst_n_q) begin
      assert ($countones(wr_gray ^ wr_gray_q) <= 1);
    end
    if (!core_init_q && core_reset_seen_q && rst_n_q && !equalize_q) begin
      assert ($countones(rd_gray ^ rd_gray_q) <= 1);
    end
  end

endmodule
