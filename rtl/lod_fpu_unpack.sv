// FP operand unpack: NaN-box check, class, unbiased exponent, significand
module lod_fpu_unpack
  import lod_pkg::*;
(
  input  logic [FLEN-1:0]    value,
  input  fp_fmt_e            fmt,
  output logic [FLEN-1:0]    bits_out,
  output logic               sign,
  output logic signed [12:0] exponent,
  output logic [52:0]        mantissa,
  output logic               is_zero,
  output logic               is_subnormal,
  output logic               is_normal,
  output logic               is_inf,
  output logic               is_nan,
  output logic               is_snan
);

  localparam logic [31:0] SINGLE_QNAN = 32'h7fc0_0000;

  logic        boxed;
  logic [31:0] single_bits;
  logic [10:0] exp_field;
  logic [51:0] frac_field;
  logic        exp_zero;
  logic        exp_ones;

  // Single values not NaN-boxed read as the canonical NaN
  assign boxed = &value[63:32];
  assign single_bits = boxed ? value[31:0] : SINGLE_QNAN;

  always_comb begin
    if (fmt == FMT_D) begin
      bits_out = value;
      exp_field = value[62:52];
      frac_field = value[51:0];
      exp_zero = ~|value[62:52];
      exp_ones = &value[62:52];
    end else begin
      bits_out = {32'h0, single_bits};
      exp_field = {3'b000, single_bits[30:23]};
      frac_field = {single_bits[22:0], 29'h0};
      exp_zero = ~|single_bits[30:23];
      exp_ones = &single_bits[30:23];
    end
  end

  assign sign = (fmt == FMT_D) ? value[63] : single_bits[31];
  assign is_zero = exp_zero & ~|frac_field;
  assign is_subnormal = exp_zero & |frac_field;
  assign is_normal = ~exp_zero & ~exp_ones;
  assign is_inf = exp_ones & ~|frac_field;
  assign is_nan = exp_ones & |frac_field;
  assign is_snan = is_nan & ~frac_field[51];
  assign mantissa = {~exp_zero, frac_field};

  // Subnormals and zero take the minimum exponent
  always_comb begin
    if (fmt == FMT_D) begin
      exponent = exp_zero ? -13'sd1022 : $signed({2'b00, exp_field}) - 13'sd1023;
    end else begin
      exponent = exp_zero ? -13'sd126 : $signed({2'b00, exp_field}) - 13'sd127;
    end
  end

endmodule
