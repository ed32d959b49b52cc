// FMA and format-conversion special cases: NaN, infinity and zero operands
module lod_fpu_special
  import lod_pkg::*;
(
  input  fp_fmt_e         fmt,
  input  logic [2:0]      rm,
  input  logic            a_sign,
  input  logic            a_zero,
  input  logic            a_inf,
  input  logic            a_nan,
  input  logic            a_snan,
  input  logic            mul_b_zero,
  input  logic            mul_b_inf,
  input  logic            mul_b_nan,
  input  logic            mul_b_snan,
  input  logic [62:0]     addend_bits,
  input  logic            addend_zero,
  input  logic            addend_inf,
  input  logic            addend_nan,
  input  logic            addend_snan,
  input  logic            sign_product,
  input  logic            sign_addend,
  output logic            fma_special,
  output logic            fma_invalid,
  output logic [FLEN-1:0] fma_data,
  output logic            convert_special,
  output logic [FLEN-1:0] convert_data
);

  localparam logic [FLEN-1:0] D_QNAN = 64'h7ff8_0000_0000_0000;
  localparam logic [FLEN-1:0] S_QNAN = 64'hffff_ffff_7fc0_0000;
  localparam logic [2:0] RM_RDN = 3'b010;

  logic            is_double;
  logic [FLEN-1:0] canonical_nan;
  logic            mul_invalid;
  logic            product_inf;
  logic            add_invalid;
  logic            fma_nan;
  logic            zero_sign;

  assign is_double = (fmt == FMT_D);
  assign canonical_nan = is_double ? D_QNAN : S_QNAN;

  // Infinity times zero is invalid even with a quiet NaN addend
  assign mul_invalid = (a_inf & mul_b_zero) | (a_zero & mul_b_inf);
  assign product_inf = (a_inf | mul_b_inf) & ~mul_invalid & ~a_nan & ~mul_b_nan;
  assign add_invalid = product_inf & addend_inf & (sign_product != sign_addend);
  assign fma_invalid = a_snan | mul_b_snan | addend_snan | mul_invalid | add_invalid;
  assign fma_nan = fma_invalid | a_nan | mul_b_nan | addend_nan;
  assign fma_special = fma_nan | product_inf | addend_inf | a_zero | mul_b_zero;

  // Exact zero sum: +0 unless both are negative or rounding down
  assign zero_sign = (sign_product == sign_addend) ? sign_product : (rm == RM_RDN);

  always_comb begin
    if (fma_nan) begin
      fma_data = canonical_nan;
    end else if (product_inf) begin
      fma_data = is_double ? {sign_product, 11'h7ff, 52'h0}
                           : {32'hffff_ffff, sign_product, 8'hff, 23'h0};
    end else if (addend_inf | ~addend_zero) begin
      fma_data = is_double ? {sign_addend, addend_bits}
                           : {32'hffff_ffff, sign_addend, addend_bits[30:0]};
    end else begin
      fma_data = is_double ? {zero_sign, 63'h0} : {32'hffff_ffff, zero_sign, 31'h0};
    end
  end

  // Conversion between formats
  assign convert_special = a_nan | a_inf | a_zero;

  always_comb begin
    if (a_nan) begin
      convert_data = canonical_nan;
    end else if (is_double) begin
      convert_data = {a_sign, a_inf ? 11'h7ff : 11'h0, 52'h0};
    end else begin
      convert_data = {32'hffff_ffff, a_sign, a_inf ? 8'hff : 8'h0, 23'h0};
    end
  end

endmodule
