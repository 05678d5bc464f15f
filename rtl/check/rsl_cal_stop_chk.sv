// Assertions and cover points for the gear-3 trim stop
module rsl_cal_stop_chk #(
    parameter int unsigned NUM_SUBADC = 16,
    parameter int unsigned SIZE_W = 15,
    parameter int unsigned HOLD_COUNT_W = 4,
    parameter int unsigned MAX_LENGTH = 96
) (
    input logic clk,
    input logic rst_n,

    input logic                  clear_all,
    input logic                  clear_set,
    input logic                  rescale,
    input logic [NUM_SUBADC-1:0] in_set,

    // Rule stage
    input logic                    write,
    input logic [             1:0] value_sign,
    input logic [      SIZE_W-1:0] size,
    input logic [             1:0] direction,
    input logic [      SIZE_W-1:0] last_size,
    input logic [      SIZE_W-1:0] hold,
    input logic [HOLD_COUNT_W-1:0] hold_count,
    input logic [HOLD_COUNT_W-1:0] hold_count_next,
    input logic [             1:0] sign,

    // Stored state
    input logic [NUM_SUBADC-1:0][             1:0] direction_q,
    input logic [NUM_SUBADC-1:0][      SIZE_W-1:0] last_size_q,
    input logic [NUM_SUBADC-1:0][      SIZE_W-1:0] hold_q,
    input logic [NUM_SUBADC-1:0][HOLD_COUNT_W-1:0] hold_count_q
);

  localparam int unsigned LEAD_BITS = 8;
  localparam logic [1:0] SIGN_ZERO = 2'b00;
  localparam logic [1:0] SIGN_INVALID = 2'b10;

  // Checks start one edge after a reset at a real clock edge
  logic past_valid;

  rsl_chk_start u_start (
      .clk   (clk),
      .rst_n (rst_n),
      .active(past_valid)
  );

  // State summaries
  logic all_clear, set_clear, consistent;
  logic [NUM_SUBADC-1:0] entry_clear;

  always_comb begin
    consistent = 1'b1;
    for (int i = 0; i < NUM_SUBADC; i++) begin
      entry_clear[i] = direction_q[i] == '0 && last_size_q[i] == '0 && hold_q[i] == '0 && hold_count_q[i] == '0;
      if (direction_q[i] == SIGN_INVALID || (direction_q[i] == SIGN_ZERO) != (last_size_q[i] == '0) ||
          (hold_q[i] != '0 && direction_q[i] == SIGN_ZERO)) begin
        consistent = 1'b0;
      end
    end
    all_clear = &entry_clear;
  end

  logic [NUM_SUBADC-1:0] in_set_q;

  always_ff @(posedge clk) begin
    in_set_q <= in_set;
  end

  assign set_clear = (entry_clear & in_set_q) == in_set_q;

  // A size is a bit length over the eight leading bits of the magnitude
  logic size_legal;

  always_comb begin
    int length;
    logic [LEAD_BITS-1:0] lead;
    length = int'(size[SIZE_W-1:LEAD_BITS]);
    lead   = size[LEAD_BITS-1:0];
    if (length == 0) begin
      size_legal = lead == '0;
    end else if (length >= LEAD_BITS) begin
      size_legal = length <= MAX_LENGTH && lead[LEAD_BITS-1];
    end else begin
      size_legal = (lead >> length) == '0 && lead[length-1];
    end
  end

  // Stop rule
  a_held_trim_moves_past_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && hold != '0 && sign != SIGN_ZERO |-> size > hold);

  a_step_back_past_left :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && hold == '0 && direction != SIGN_ZERO && value_sign != direction && sign != SIGN_ZERO |->
      size > last_size);

  a_sign_follows_sum :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write |-> sign == SIGN_ZERO || sign == value_sign);

  a_hold_count_only_while_held :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && hold_count_next != hold_count |-> hold_count_next == '0 ||
      (hold != '0 && hold_count_next == hold_count + 1'b1));

  a_size_legal :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && value_sign != SIGN_ZERO |-> size_legal);

  a_state_consistent :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) consistent);

  // Clears
  a_clear_all :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) clear_all |=> all_clear);

  a_clear_set :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid) clear_set && !clear_all |=> set_clear);

  c_hold :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && hold == '0 && direction != SIGN_ZERO && value_sign != SIGN_ZERO && value_sign != direction);

  c_release :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && hold != '0 && value_sign != SIGN_ZERO && size > hold);

  c_hold_limit :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
    write && hold != '0 && value_sign != SIGN_ZERO && size <= hold && hold_count == '1);

  c_rescale_clear :
  cover property (@(posedge clk) disable iff (!rst_n || !past_valid)
    rescale && (entry_clear & in_set) != in_set);

endmodule
