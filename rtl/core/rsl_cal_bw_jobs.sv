// Job issue of the bandwidth rule's back half. Each phase has a mask of the
// multiplier jobs it needs (sixteen slots per mode), and we issue the lowest
// one left in every cycle. The job's sources are selected and its operands
// formed in the three cycles after the issue. Its tag travels with it to the
// cycle its product returns, then to the sum with its addend and to the store.
module rsl_cal_bw_jobs
  import rsl_bw_pkg::*;
  import rsl_bw_back_pkg::*;
#(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned NUM_MODES = NUM_LANES / 2,
    localparam int unsigned JOB_W     = job_width(NUM_LANES)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    input phase_e                 phase,
    input logic   [    LAG_W-1:0] lag,
    input logic   [NUM_MODES-1:0] passed,
    input logic                   wide_busy,

    // Issued job, product returning, sum with its addend, result stored
    output logic               issue_valid,
    output logic   [JOB_W-1:0] issue_job,
    output phase_e             issue_phase,
    output logic               return_valid,
    output logic   [JOB_W-1:0] return_job,
    output phase_e             return_phase,
    output logic               sum_valid,
    output logic   [JOB_W-1:0] sum_job,
    output phase_e             sum_phase,
    output logic               store_valid,
    output logic   [JOB_W-1:0] store_job,
    output phase_e             store_phase,

    // Nothing left to issue and nothing in flight
    output logic phase_end
);

  localparam int unsigned NUM_JOBS = NUM_MODES << SLOT_W;
  localparam int unsigned RETURN_STAGES = MULT_LATENCY + OPERAND_STAGES;

  function automatic logic slot_needed(phase_e phase_value, int unsigned v, int unsigned slot,
                                       int lag_value, logic passed_mode);
    case (phase_value)
      B_LAG: return v == 1 && slot < 5;
      B_TURN_FIRST: begin
        if (slot == 12) return v == 1;
        if (slot > 12) return 1'b0;
        case (slot / 2)
          0, 2: return odd(NUM_LANES, v, 1);
          1: return odd(NUM_LANES, v, lag_value);
          default: return odd(NUM_LANES, v, -1);
        endcase
      end
      B_TURN_SECOND: begin
        if (slot < 6) return odd(NUM_LANES, v, 1);
        if (slot < 8) return odd(NUM_LANES, v, lag_value);
        return slot < 12;
      end
      B_SCALE: return slot < 6;
      B_GATE, B_TERMS: return slot < 4;
      B_PARTS: return slot < 4 && passed_mode;
      default: return 1'b0;
    endcase
  endfunction

  logic [NUM_JOBS-1:0] need, issued_q, remaining;
  logic pick_valid;
  logic [JOB_W-1:0] pick;

  always_comb begin
    need = '0;
    for (int m = 0; m < NUM_MODES; m++) begin
      for (int slot = 0; slot < 16; slot++) begin
        need[m*16+slot] = slot_needed(phase, m + 1, slot, int'(lag), passed[m]);
      end
    end
  end

  assign remaining = need & ~issued_q;

  always_comb begin
    pick_valid = 1'b0;
    pick = '0;
    for (int j = NUM_JOBS - 1; j >= 0; j--) begin
      if (remaining[j]) begin
        pick_valid = 1'b1;
        pick = JOB_W'(j);
      end
    end
  end

  // Tags in flight
  logic [RETURN_STAGES-1:0] mult_valid_q;
  logic [RETURN_STAGES-1:0][JOB_W-1:0] mult_job_q;
  phase_e mult_phase_q[RETURN_STAGES];

  assign return_valid = mult_valid_q[RETURN_STAGES-1];
  assign return_job = mult_job_q[RETURN_STAGES-1];
  assign return_phase = mult_phase_q[RETURN_STAGES-1];
  assign phase_end = !pick_valid && !issue_valid && mult_valid_q == '0 && !sum_valid && !store_valid &&
      !wide_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      issued_q     <= '0;
      issue_valid  <= 1'b0;
      issue_job    <= '0;
      issue_phase  <= B_IDLE;
      mult_valid_q <= '0;
      mult_job_q   <= '0;
      sum_valid    <= 1'b0;
      sum_job      <= '0;
      sum_phase    <= B_IDLE;
      store_valid  <= 1'b0;
      store_job    <= '0;
      store_phase  <= B_IDLE;
      for (int i = 0; i < RETURN_STAGES; i++) begin
        mult_phase_q[i] <= B_IDLE;
      end
    end else begin
      if (phase_end) begin
        issued_q <= '0;
      end else if (pick_valid) begin
        issued_q[pick] <= 1'b1;
      end
      issue_valid     <= pick_valid;
      issue_job       <= pick;
      issue_phase     <= phase;
      mult_valid_q    <= {mult_valid_q[RETURN_STAGES-2:0], issue_valid};
      mult_job_q      <= {mult_job_q[RETURN_STAGES-2:0], issue_job};
      mult_phase_q[0] <= issue_phase;
      for (int i = 1; i < RETURN_STAGES; i++) begin
        mult_phase_q[i] <= mult_phase_q[i-1];
      end
      sum_valid   <= return_valid;
      sum_job     <= return_job;
      sum_phase   <= return_phase;
      store_valid <= sum_valid;
      store_job   <= sum_job;
      store_phase <= sum_phase;
    end
  end

endmodule
