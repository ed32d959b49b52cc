// Reciprocal (vfrec7) and reciprocal square-root (vfrsqrt7) estimates of one
// element. A subnormal input is normalized first, seven bits of it index a
// constant table, and the output exponent is worked out from the input
// exponent; reciprocals of large inputs come out subnormal.
module lod_vpu_fp_estimate
  import lod_vpu_fp_estimate_table_pkg::*;
#(
  parameter int unsigned EXP_W = 8,
  parameter int unsigned FRAC_W = 23
) (
  input  logic [EXP_W+FRAC_W:0] value,
  input  logic                  root,
  input  logic [2:0]            rm,
  output logic [EXP_W+FRAC_W:0] result,
  output logic [4:0]            flags
);

  localparam int unsigned WIDTH = EXP_W + FRAC_W + 1;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned WIDE_W = EXP_W + 3;
  localparam int signed BIAS = (1 << (EXP_W - 1)) - 1;
  localparam logic [EXP_W-1:0] EXP_ONES = '1;

  localparam logic [2:0] RM_RTZ = 3'b001;
  localparam logic [2:0] RM_RDN = 3'b010;
  localparam logic [2:0] RM_RUP = 3'b011;

  logic              sign;
  logic [EXP_W-1:0]  exponent;
  logic [FRAC_W-1:0] fraction;
  logic              is_zero;
  logic              is_inf;
  logic              is_nan;
  logic              is_snan;
  logic              is_subnormal;

  assign sign = value[WIDTH-1];
  assign exponent = value[WIDTH-2:FRAC_W];
  assign fraction = value[FRAC_W-1:0];
  assign is_subnormal = (exponent == '0) & (fraction != '0);
  assign is_zero = (exponent == '0) & (fraction == '0);
  assign is_inf = (exponent == EXP_ONES) & (fraction == '0);
  assign is_nan = (exponent == EXP_ONES) & (fraction != '0);
  assign is_snan = is_nan & ~fraction[FRAC_W-1];

  // Normalized exponent and fraction
  logic [COUNT_W-1:0]       zeros;
  logic signed [WIDE_W-1:0] norm_exp;
  /* verilator lint_off UNUSEDSIGNAL */
  // The tables read only the top seven bits
  logic [FRAC_W-1:0]        norm_fraction;
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off PINCONNECTEMPTY */
  // A zero fraction is caught by the class decode
  lod_fpu_lzc #(
    .WIDTH   (FRAC_W),
    .COUNT_W (COUNT_W)
  ) u_lzc (
    .value (fraction),
    .count (zeros),
    .zero  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign norm_exp = is_subnormal ? -WIDE_W'(zeros) : WIDE_W'(exponent);
  assign norm_fraction = is_subnormal ? (fraction << (zeros + COUNT_W'(1))) : fraction;

  // Table lookups
  logic [6:0] rec_index;
  logic [6:0] root_index;
  logic [6:0] rec_sig;
  logic [6:0] root_sig;

  assign rec_index = norm_fraction[FRAC_W-1-:7];
  assign root_index = {norm_exp[0], norm_fraction[FRAC_W-1-:6]};
  assign rec_sig = REC7_TABLE[rec_index];
  assign root_sig = RSQRT7_TABLE[root_index];

  // Output exponents: (3B - 1 - e) / 2 rounded down, and 2B - 1 - e
  /* verilator lint_off UNUSEDSIGNAL */
  // The halved sum always fits the exponent field, and the shifted-out
  // leading one of a subnormal result is dropped
  logic signed [WIDE_W-1:0] root_sum;
  logic [FRAC_W:0]          rec_denormal;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [EXP_W-1:0]         root_exp;
  logic signed [WIDE_W-1:0] rec_exp;
  logic                     rec_overflow;
  logic                     rec_subnormal;
  logic                     max_finite;

  assign root_sum = WIDE_W'(3 * BIAS - 1) - norm_exp;
  assign root_exp = root_sum[EXP_W:1];
  assign rec_exp = WIDE_W'(2 * BIAS - 1) - norm_exp;
  assign rec_overflow = rec_exp > WIDE_W'(2 * BIAS);
  assign rec_subnormal = rec_exp < WIDE_W'(1);
  assign rec_denormal = {1'b1, rec_sig, (FRAC_W - 7)'(0)} >> (rec_exp[0] ? 2 : 1);

  // Overflow gives the largest finite value when rounding goes towards zero
  assign max_finite = (rm == RM_RTZ) | ((rm == RM_RDN) & ~sign) | ((rm == RM_RUP) & sign);

  // Flags are {NV, DZ, OF, UF, NX}
  always_comb begin
    result = '0;
    flags = '0;
    if (is_nan) begin
      result = {1'b0, EXP_ONES, 1'b1, (FRAC_W - 1)'(0)};
      flags = {is_snan, 4'b0000};
    end else if (root) begin
      if (sign & ~is_zero) begin
        result = {1'b0, EXP_ONES, 1'b1, (FRAC_W - 1)'(0)};
        flags = 5'b10000;
      end else if (is_zero) begin
        result = {sign, EXP_ONES, FRAC_W'(0)};
        flags = 5'b01000;
      end else if (is_inf) begin
        result = '0;
      end else begin
        result = {1'b0, root_exp, root_sig, (FRAC_W - 7)'(0)};
      end
    end else begin
      if (is_inf) begin
        result = {sign, (WIDTH - 1)'(0)};
      end else if (is_zero) begin
        result = {sign, EXP_ONES, FRAC_W'(0)};
        flags = 5'b01000;
      end else if (rec_overflow) begin
        result = max_finite ? {sign, EXP_ONES - EXP_W'(1), {FRAC_W{1'b1}}}
                            : {sign, EXP_ONES, FRAC_W'(0)};
        flags = 5'b00101;
      end else if (rec_subnormal) begin
        result = {sign, EXP_W'(0), rec_denormal[FRAC_W-1:0]};
      end else begin
        result = {sign, rec_exp[EXP_W-1:0], rec_sig, (FRAC_W - 7)'(0)};
      end
    end
  end

endmodule
