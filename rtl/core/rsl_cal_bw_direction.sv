// Step direction of every tap from the signs of the modes that stepped
module rsl_cal_bw_direction #(
    parameter  int unsigned NUM_LANES = 8,
    localparam int unsigned NUM_MODES = NUM_LANES / 2
) (
    input  logic [NUM_MODES-1:0]           mode_due,
    input  logic [NUM_MODES-1:0][1:0][1:0] numerator,
    output logic [NUM_LANES-1:0][1:0]      direction
);

  // |a| <= L/2 and |b| <= L, so six bits hold either
  typedef logic signed [5:0] count_t;

  // D_k is a + b / sqrt(2) with small integers. When a and b differ in sign we
  // compare 2 a^2 with b^2, which are never equal unless both are zero.
  always_comb begin
    for (int k = 0; k < NUM_LANES; k++) begin
      count_t a, b, value;
      a = 0;
      b = 0;
      for (int m = 0; m < NUM_MODES; m++) begin
        int eighth;
        count_t cos2, sin2, re, im;
        eighth = ((m + 1) * k % NUM_LANES) * (8 / NUM_LANES);
        case (eighth)
          0: {cos2, sin2} = {6'sd2, 6'sd0};
          1: {cos2, sin2} = {6'sd1, 6'sd1};
          2: {cos2, sin2} = {6'sd0, 6'sd2};
          3: {cos2, sin2} = {-6'sd1, 6'sd1};
          4: {cos2, sin2} = {-6'sd2, 6'sd0};
          5: {cos2, sin2} = {-6'sd1, -6'sd1};
          6: {cos2, sin2} = {6'sd0, -6'sd2};
          default: {cos2, sin2} = {6'sd1, -6'sd1};
        endcase
        re = mode_due[m] ? count_t'($signed(numerator[m][0])) : 6'sd0;
        im = mode_due[m] ? count_t'($signed(numerator[m][1])) : 6'sd0;
        if (eighth % 2 == 0) begin
          a += (re * cos2 - im * sin2) >>> 1;
        end else begin
          b += re * cos2 - im * sin2;
        end
      end

      if (b == 0 || (a > 0) == (b > 0) && a != 0) begin
        value = a;
      end else if (a == 0) begin
        value = b;
      end else begin
        value = 13'(2 * a * a) > 13'(b * b) ? a : b;
      end
      direction[k] = value > 0 ? 2'b01 : (value < 0 ? 2'b11 : 2'b00);
    end
  end

endmodule
