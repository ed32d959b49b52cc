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

  assign normalized = fraction << (zeros + COUNT_W'(1));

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
