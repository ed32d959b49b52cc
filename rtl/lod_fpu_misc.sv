// Compares, min/max, sign injection, class and moves, all combinational in E4
module lod_fpu_misc
  import lod_pkg::*;
(
  input  fp_op_e          op,
  input  fp_fmt_e         fmt,
  input  logic [FLEN-1:0] a_raw,
  input  logic [FLEN-1:0] a_bits,
  input  logic [FLEN-1:0] b_bits,
  input  logic            a_sign,
  input  logic            a_zero,
  input  logic            a_subnormal,
  input  logic            a_normal,
  input  logic            a_inf,
  input  logic            a_nan,
  input  logic            a_snan,
  input  logic            b_sign,
  input  logic            b_zero,
  input  logic            b_nan,
  input  logic            b_snan,
  output logic [FLEN-1:0] result,
  output logic            invalid
);

  localparam logic [FLEN-1:0] D_QNAN = 64'h7ff8_0000_0000_0000;
  localparam logic [FLEN-1:0] S_QNAN = 64'hffff_ffff_7fc0_0000;

  logic            is_double;
  logic [62:0]     a_magnitude;
  logic [62:0]     b_magnitude;
  logic            magnitude_less;
  logic            bits_equal;
  logic            equal;
  logic            less;
  logic            less_total;
  logic            either_nan;
  logic            either_snan;
  logic [FLEN-1:0] min_max;
  logic            injected_sign;
  logic [9:0]      class_mask;

  assign is_double = (fmt == FMT_D);
  assign a_magnitude = is_double ? a_bits[62:0] : {32'h0, a_bits[30:0]};
  assign b_magnitude = is_double ? b_bits[62:0] : {32'h0, b_bits[30:0]};
  assign magnitude_less = a_magnitude < b_magnitude;
  assign bits_equal = (a_sign == b_sign) & (a_magnitude == b_magnitude);
  assign either_nan = a_nan | b_nan;
  assign either_snan = a_snan | b_snan;

  // Ordering with -0 below +0, then with both zeros equal
  always_comb begin
    if (a_sign != b_sign) begin
      less_total = a_sign;
    end else if (a_sign) begin
      less_total = ~magnitude_less & ~bits_equal;
    end else begin
      less_total = magnitude_less;
    end
  end

  assign equal = bits_equal | (a_zero & b_zero);
  assign less = less_total & ~(a_zero & b_zero);

  // Min and max
  always_comb begin
    if (a_nan & b_nan) begin
      min_max = is_double ? D_QNAN : S_QNAN;
    end else if (a_nan) begin
      min_max = b_bits;
    end else if (b_nan) begin
      min_max = a_bits;
    end else if ((op == FP_MIN) == less_total) begin
      min_max = a_bits;
    end else begin
      min_max = b_bits;
    end
    if (!is_double) begin
      min_max[63:32] = 32'hffff_ffff;
    end
  end

  always_comb begin
    case (op)
      FP_SGNJN: injected_sign = ~b_sign;
      FP_SGNJX: injected_sign = a_sign ^ b_sign;
      default:  injected_sign = b_sign;
    endcase
  end

  assign class_mask = {
    a_nan & ~a_snan,
    a_snan,
    ~a_sign & a_inf,
    ~a_sign & a_normal,
    ~a_sign & a_subnormal,
    ~a_sign & a_zero,
    a_sign & a_zero,
    a_sign & a_subnormal,
    a_sign & a_normal,
    a_sign & a_inf
  };

  // Result and invalid flag, the only one these operations raise
  always_comb begin
    result = '0;
    invalid = 1'b0;
    case (op)
      FP_EQ: begin
        result = {63'h0, ~either_nan & equal};
        invalid = either_snan;
      end
      FP_LT: begin
        result = {63'h0, ~either_nan & less};
        invalid = either_nan;
      end
      FP_LE: begin
        result = {63'h0, ~either_nan & (less | equal)};
        invalid = either_nan;
      end
      FP_MIN, FP_MAX: begin
        result = min_max;
        invalid = either_snan;
      end
      FP_SGNJ, FP_SGNJN, FP_SGNJX: begin
        result = is_double ? {injected_sign, a_bits[62:0]}
                           : {32'hffff_ffff, injected_sign, a_bits[30:0]};
      end
      FP_CLASS: begin
        result = {54'h0, class_mask};
      end
      FP_MV_XF: begin
        result = is_double ? a_raw : {{32{a_raw[31]}}, a_raw[31:0]};
      end
      FP_MV_FX: begin
        result = is_double ? a_raw : {32'hffff_ffff, a_raw[31:0]};
      end
      default: begin
        result = '0;
      end
    endcase
  end

endmodule
