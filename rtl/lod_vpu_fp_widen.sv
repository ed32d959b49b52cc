// Exact single to double conversion of a widening operand. NaNs keep their
// quiet bit so a signalling NaN still raises invalid in the double operation.
module lod_vpu_fp_widen (
  input  logic [31:0] single,
  output logic [63:0] double
);

  localparam int unsigned FRAC_W = 23;
  localparam int unsigned COUNT_W = 5;
  localparam logic [10:0] REBIAS = 11'd896;

  logic              sign;
  logic [7:0]        exponent;
  logic [FRAC_W-1:0] fraction;
  logic [COUNT_W-1:0] zeros;
  logic [FRAC_W-1:0] normalized;

  assign sign = single[31];
  assign exponent = single[30:23];
  assign fraction = single[22:0];

  // Subnormal: shift the leading one out of the fraction
  /* verilator lint_off PINCONNECTEMPTY */
  // A zero fraction is caught by the exponent decode
  lod_fpu_lzc #(
    .WIDTH   (FRAC_W),
    .COUNT_W (COUNT_W)
  ) u_lzc (
    .value (fraction),
    .count (zeros),
    .zero  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // The shifted fraction comes from a one-hot leading-one select rather than
  // from the count, because it feeds the lanes' product tree in the same cycle
  logic [FRAC_W-1:0] above;
  logic [FRAC_W-1:0] leading;

  always_comb begin
    above[FRAC_W-1] = 1'b0;
    for (int p = FRAC_W - 2; p >= 0; p--) begin
      above[p] = above[p+1] | fraction[p+1];
    end
    leading = fraction & ~above;
    for (int k = 0; k < FRAC_W; k++) begin
      normalized[k] = 1'b0;
      for (int p = FRAC_W - 1 - k; p < FRAC_W; p++) begin
        if (p + k >= FRAC_W) begin
          normalized[k] = normalized[k] | (leading[p] & fraction[p+k-FRAC_W]);
        end
      end
    end
  end

  always_comb begin
    if (&exponent) begin
      double = {sign, 11'h7ff, fraction, 29'h0};
    end else if (exponent == '0) begin
      if (fraction == '0) begin
        double = {sign, 63'h0};
      end else begin
        double = {sign, REBIAS - 11'(zeros), normalized, 29'h0};
      end
    end else begin
      double = {sign, 11'(exponent) + REBIAS, fraction, 29'h0};
    end
  end

endmodule
