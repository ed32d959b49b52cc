// E4 of an FMA pipe. It unpacks the operands, picks the multiplier and
// addend of the fused datapath, works out the addend shift and the first
// carry-save levels of the significand product, and prepares the
// conversions, the special cases and the compare, sign and class results.
// Everything that E5 needs leaves in one stage record.
module lod_fpu_prepare
  import lod_pkg::*;
  import lod_fpu_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the operands, the rounding mode and the FP fields of the micro-op are read
  input  fp_req_t                         issue_pipe_req_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            divsqrt_e4,
  output stage_e5_t                       stage_e5_next,
  output logic [ROWS_MID-1:0][PROD_W-1:0] product_mid_e4
);

  // Operation
  fp_op_e       op_e4;
  fp_fmt_e      fmt_e4;
  fp_fmt_e      a_fmt_e4;
  logic [2:0]   rm_e4;
  logic         add_sub_e4;
  logic         mul_e4;
  logic         fma_e4;
  logic         to_int_e4;
  logic         from_int_e4;
  logic         fp_to_fp_e4;

  // Unpacked operands
  logic [FLEN-1:0]    a_bits_e4;
  logic               a_sign_e4;
  logic signed [12:0] a_exp_e4;
  logic [52:0]        a_mant_e4;
  logic               a_zero_e4;
  logic               a_subnormal_e4;
  logic               a_normal_e4;
  logic               a_inf_e4;
  logic               a_nan_e4;
  logic               a_snan_e4;
  logic [FLEN-1:0]    b_bits_e4;
  logic               b_sign_e4;
  logic signed [12:0] b_exp_e4;
  logic [52:0]        b_mant_e4;
  logic               b_zero_e4;
  logic               b_inf_e4;
  logic               b_nan_e4;
  logic               b_snan_e4;
  logic [FLEN-1:0]    c_bits_e4;
  logic               unused_c_sign_bit_e4;
  logic               c_sign_e4;
  logic signed [12:0] c_exp_e4;
  logic [52:0]        c_mant_e4;
  logic               c_zero_e4;
  logic               c_inf_e4;
  logic               c_nan_e4;
  logic               c_snan_e4;

  assign op_e4 = fp_op_e'(issue_pipe_req_e4.uop.op);
  assign fmt_e4 = issue_pipe_req_e4.uop.fp.fmt;
  assign rm_e4 = issue_pipe_req_e4.rm;
  assign add_sub_e4 = (op_e4 == FP_ADD) | (op_e4 == FP_SUB);
  assign mul_e4 = (op_e4 == FP_MUL);
  assign fma_e4 = add_sub_e4 | mul_e4 | (op_e4 == FP_MADD) | (op_e4 == FP_MSUB)
                  | (op_e4 == FP_NMSUB) | (op_e4 == FP_NMADD);
  assign to_int_e4 = (op_e4 == FP_CVT_IF);
  assign from_int_e4 = (op_e4 == FP_CVT_FI);
  assign fp_to_fp_e4 = (op_e4 == FP_CVT_FF);
  assign divsqrt_e4 = (op_e4 == FP_DIV) | (op_e4 == FP_SQRT);
  assign a_fmt_e4 = fp_to_fp_e4 ? issue_pipe_req_e4.uop.fp.src_fmt : fmt_e4;

  lod_fpu_unpack u_unpack_a (
    .value        (issue_pipe_req_e4.a),
    .fmt          (a_fmt_e4),
    .bits_out     (a_bits_e4),
    .sign         (a_sign_e4),
    .exponent     (a_exp_e4),
    .mantissa     (a_mant_e4),
    .is_zero      (a_zero_e4),
    .is_subnormal (a_subnormal_e4),
    .is_normal    (a_normal_e4),
    .is_inf       (a_inf_e4),
    .is_nan       (a_nan_e4),
    .is_snan      (a_snan_e4)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  // The subnormal and normal classes of b and c are not needed
  lod_fpu_unpack u_unpack_b (
    .value        (issue_pipe_req_e4.b),
    .fmt          (fmt_e4),
    .bits_out     (b_bits_e4),
    .sign         (b_sign_e4),
    .exponent     (b_exp_e4),
    .mantissa     (b_mant_e4),
    .is_zero      (b_zero_e4),
    .is_subnormal (),
    .is_normal    (),
    .is_inf       (b_inf_e4),
    .is_nan       (b_nan_e4),
    .is_snan      (b_snan_e4)
  );

  lod_fpu_unpack u_unpack_c (
    .value        (issue_pipe_req_e4.c),
    .fmt          (fmt_e4),
    .bits_out     (c_bits_e4),
    .sign         (c_sign_e4),
    .exponent     (c_exp_e4),
    .mantissa     (c_mant_e4),
    .is_zero      (c_zero_e4),
    .is_subnormal (),
    .is_normal    (),
    .is_inf       (c_inf_e4),
    .is_nan       (c_nan_e4),
    .is_snan      (c_snan_e4)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // FMA operands: an add is a * 1.0 + b, a multiply adds a zero of the
  // product's sign so that an exact zero product keeps its sign
  logic               neg_product_e4;
  logic               neg_addend_e4;
  logic [52:0]        mul_b_mant_e4;
  logic signed [12:0] mul_b_exp_e4;
  logic               mul_b_zero_e4;
  logic               mul_b_inf_e4;
  logic               mul_b_nan_e4;
  logic               mul_b_snan_e4;
  logic [62:0]        addend_bits_e4;
  logic               addend_sign_raw_e4;
  logic signed [12:0] addend_exp_e4;
  logic [52:0]        addend_mant_e4;
  logic               addend_zero_e4;
  logic               addend_inf_e4;
  logic               addend_nan_e4;
  logic               addend_snan_e4;
  logic               sign_product_e4;
  logic               sign_addend_e4;
  logic signed [12:0] emin_e4;

  assign emin_e4 = (fmt_e4 == FMT_D) ? -13'sd1022 : -13'sd126;
  assign neg_product_e4 = (op_e4 == FP_NMSUB) | (op_e4 == FP_NMADD);
  assign neg_addend_e4 = (op_e4 == FP_SUB) | (op_e4 == FP_MSUB) | (op_e4 == FP_NMADD);

  always_comb begin
    if (add_sub_e4) begin
      mul_b_mant_e4 = {1'b1, 52'h0};
      mul_b_exp_e4 = '0;
      mul_b_zero_e4 = 1'b0;
      mul_b_inf_e4 = 1'b0;
      mul_b_nan_e4 = 1'b0;
      mul_b_snan_e4 = 1'b0;
    end else begin
      mul_b_mant_e4 = b_mant_e4;
      mul_b_exp_e4 = b_exp_e4;
      mul_b_zero_e4 = b_zero_e4;
      mul_b_inf_e4 = b_inf_e4;
      mul_b_nan_e4 = b_nan_e4;
      mul_b_snan_e4 = b_snan_e4;
    end
  end

  always_comb begin
    if (add_sub_e4) begin
      addend_bits_e4 = b_bits_e4[62:0];
      addend_sign_raw_e4 = b_sign_e4;
      addend_exp_e4 = b_exp_e4;
      addend_mant_e4 = b_mant_e4;
      addend_zero_e4 = b_zero_e4;
      addend_inf_e4 = b_inf_e4;
      addend_nan_e4 = b_nan_e4;
      addend_snan_e4 = b_snan_e4;
    end else if (mul_e4) begin
      addend_bits_e4 = '0;
      addend_sign_raw_e4 = 1'b0;
      addend_exp_e4 = emin_e4;
      addend_mant_e4 = '0;
      addend_zero_e4 = 1'b1;
      addend_inf_e4 = 1'b0;
      addend_nan_e4 = 1'b0;
      addend_snan_e4 = 1'b0;
    end else begin
      addend_bits_e4 = c_bits_e4[62:0];
      addend_sign_raw_e4 = c_sign_e4;
      addend_exp_e4 = c_exp_e4;
      addend_mant_e4 = c_mant_e4;
      addend_zero_e4 = c_zero_e4;
      addend_inf_e4 = c_inf_e4;
      addend_nan_e4 = c_nan_e4;
      addend_snan_e4 = c_snan_e4;
    end
  end

  assign unused_c_sign_bit_e4 = c_bits_e4[FLEN-1];
  assign sign_product_e4 = a_sign_e4 ^ (b_sign_e4 & ~add_sub_e4) ^ neg_product_e4;
  assign sign_addend_e4 = mul_e4 ? sign_product_e4 : (addend_sign_raw_e4 ^ neg_addend_e4);

  // Exponent difference and addend shift
  logic signed [13:0] exp_product_e4;
  logic signed [14:0] align_raw_e4;
  logic               align_clamp_e4;
  logic [LZC_W-1:0]   align_shift_e4;
  logic signed [13:0] fma_exp_lsb_e4;
  logic               product_nonzero_e4;

  assign exp_product_e4 = 14'(a_exp_e4) + 14'(mul_b_exp_e4);
  assign align_raw_e4 = 15'(exp_product_e4) - 15'(addend_exp_e4) + 15'(ALIGN_OFFSET);
  assign align_clamp_e4 = align_raw_e4 < 0;
  assign align_shift_e4 = align_clamp_e4 ? '0
                        : (align_raw_e4 > 15'sd165) ? LZC_W'(WINDOW_W)
                        : LZC_W'(align_raw_e4);
  assign fma_exp_lsb_e4 = align_clamp_e4 ? 14'(addend_exp_e4) - 14'(WINDOW_LSB_ADDEND) - 14'sd1
                                         : exp_product_e4 - 14'(WINDOW_LSB_PRODUCT) - 14'sd1;
  assign product_nonzero_e4 = |a_mant_e4 & |mul_b_mant_e4;

  // Partial products, gated off when the product is only a sticky bit
  logic [52:0]                    mult_a_e4;
  logic [MANT_W-1:0][PROD_W-1:0]  product_rows_e4;

  assign mult_a_e4 = (fma_e4 & ~align_clamp_e4) ? a_mant_e4 : '0;

  always_comb begin
    for (int unsigned i = 0; i < MANT_W; i++) begin
      product_rows_e4[i] = mul_b_mant_e4[i] ? (PROD_W'(mult_a_e4) << i) : '0;
    end
  end

  lod_fpu_csa_tree #(
    .ROWS_IN  (MANT_W),
    .ROWS_OUT (ROWS_MID),
    .WIDTH    (PROD_W)
  ) u_tree_e4 (
    .rows_in  (product_rows_e4),
    .rows_out (product_mid_e4)
  );

  // Conversions into the adder path
  logic [63:0]        int_value_e4;
  logic               int_negative_e4;
  logic [63:0]        convert_mag_e4;
  logic               convert_sign_e4;
  logic signed [13:0] convert_exp_lsb_e4;
  logic signed [12:0] emin_dest_e4;
  logic               fp_tiny_e4;

  always_comb begin
    if (issue_pipe_req_e4.uop.fp.int_long) begin
      int_value_e4 = issue_pipe_req_e4.a;
    end else if (issue_pipe_req_e4.uop.fp.int_unsigned) begin
      int_value_e4 = {32'h0, issue_pipe_req_e4.a[31:0]};
    end else begin
      int_value_e4 = {{32{issue_pipe_req_e4.a[31]}}, issue_pipe_req_e4.a[31:0]};
    end
  end

  assign int_negative_e4 = ~issue_pipe_req_e4.uop.fp.int_unsigned & int_value_e4[63];
  assign emin_dest_e4 = emin_e4;

  // A double far below the single range becomes a sticky bit so the
  // normalize shift limit stays positive
  assign fp_tiny_e4 = a_exp_e4 < (emin_dest_e4 - 13'sd113);

  always_comb begin
    if (from_int_e4) begin
      convert_mag_e4 = int_negative_e4 ? (64'h0 - int_value_e4) : int_value_e4;
      convert_sign_e4 = int_negative_e4;
      convert_exp_lsb_e4 = -14'sd1;
    end else if (fp_tiny_e4) begin
      convert_mag_e4 = 64'h1;
      convert_sign_e4 = a_sign_e4;
      convert_exp_lsb_e4 = 14'(emin_dest_e4) - 14'sd166;
    end else begin
      convert_mag_e4 = {11'h0, a_mant_e4};
      convert_sign_e4 = a_sign_e4;
      convert_exp_lsb_e4 = 14'(a_exp_e4) - 14'sd53;
    end
  end

  // Conversion to integer: shift amount for a 64.64 fixed-point image
  logic signed [13:0] int_shift_raw_e4;

  assign int_shift_raw_e4 = 14'(a_exp_e4) + 14'sd12;

  // Special cases
  logic               fma_special_e4;
  logic               fma_invalid_e4;
  logic [FLEN-1:0]    fma_special_data_e4;
  logic               cvt_special_e4;
  logic [FLEN-1:0]    cvt_special_data_e4;

  lod_fpu_special u_special (
    .fmt             (fmt_e4),
    .rm              (rm_e4),
    .a_sign          (a_sign_e4),
    .a_zero          (a_zero_e4),
    .a_inf           (a_inf_e4),
    .a_nan           (a_nan_e4),
    .a_snan          (a_snan_e4),
    .mul_b_zero      (mul_b_zero_e4),
    .mul_b_inf       (mul_b_inf_e4),
    .mul_b_nan       (mul_b_nan_e4),
    .mul_b_snan      (mul_b_snan_e4),
    .addend_bits     (addend_bits_e4),
    .addend_zero     (addend_zero_e4),
    .addend_inf      (addend_inf_e4),
    .addend_nan      (addend_nan_e4),
    .addend_snan     (addend_snan_e4),
    .sign_product    (sign_product_e4),
    .sign_addend     (sign_addend_e4),
    .fma_special     (fma_special_e4),
    .fma_invalid     (fma_invalid_e4),
    .fma_data        (fma_special_data_e4),
    .convert_special (cvt_special_e4),
    .convert_data    (cvt_special_data_e4)
  );

  // Compares, min/max, sign injection, class, moves
  logic [FLEN-1:0] misc_data_e4;
  logic [4:0]      misc_flags_e4;

  lod_fpu_misc u_misc (
    .op          (op_e4),
    .fmt         (fmt_e4),
    .a_raw       (issue_pipe_req_e4.a),
    .a_bits      (a_bits_e4),
    .b_bits      (b_bits_e4),
    .a_sign      (a_sign_e4),
    .a_zero      (a_zero_e4),
    .a_subnormal (a_subnormal_e4),
    .a_normal    (a_normal_e4),
    .a_inf       (a_inf_e4),
    .a_nan       (a_nan_e4),
    .a_snan      (a_snan_e4),
    .b_sign      (b_sign_e4),
    .b_zero      (b_zero_e4),
    .b_nan       (b_nan_e4),
    .b_snan      (b_snan_e4),
    .result      (misc_data_e4),
    .flags       (misc_flags_e4)
  );

  // E5 register contents
  always_comb begin
    stage_e5_next = '0;
    stage_e5_next.fmt = fmt_e4;
    stage_e5_next.rm = rm_e4;
    stage_e5_next.fma = fma_e4;
    stage_e5_next.convert = from_int_e4 | fp_to_fp_e4;
    stage_e5_next.int_unsigned = issue_pipe_req_e4.uop.fp.int_unsigned;
    stage_e5_next.int_long = issue_pipe_req_e4.uop.fp.int_long;
    stage_e5_next.misc_data = misc_data_e4;
    stage_e5_next.misc_flags = misc_flags_e4;
    stage_e5_next.sel = SEL_MISC;
    if (fma_e4) begin
      stage_e5_next.sel = fma_special_e4 ? SEL_MISC : SEL_ROUND;
      stage_e5_next.misc_data = fma_special_data_e4;
      stage_e5_next.misc_flags = {fma_invalid_e4, 4'b0000};
      stage_e5_next.sign_product = sign_product_e4;
      stage_e5_next.sign_addend = sign_addend_e4;
      stage_e5_next.product_sticky = align_clamp_e4 & product_nonzero_e4;
      stage_e5_next.exp_lsb = fma_exp_lsb_e4;
      stage_e5_next.align_shift = align_shift_e4;
      stage_e5_next.addend = {11'h0, addend_mant_e4};
    end else if (from_int_e4 | fp_to_fp_e4) begin
      stage_e5_next.sel = (fp_to_fp_e4 & cvt_special_e4) ? SEL_MISC : SEL_ROUND;
      stage_e5_next.misc_data = cvt_special_data_e4;
      stage_e5_next.misc_flags = {a_snan_e4, 4'b0000};
      stage_e5_next.sign_product = convert_sign_e4;
      stage_e5_next.sign_addend = convert_sign_e4;
      stage_e5_next.exp_lsb = convert_exp_lsb_e4;
      stage_e5_next.addend = convert_mag_e4;
    end else if (to_int_e4) begin
      stage_e5_next.sel = SEL_INT;
      stage_e5_next.sign_product = a_sign_e4;
      stage_e5_next.addend = {11'h0, a_mant_e4};
      stage_e5_next.int_shift = 7'(int_shift_raw_e4);
      stage_e5_next.int_small = int_shift_raw_e4 < 0;
      stage_e5_next.int_big = a_inf_e4 | (int_shift_raw_e4 > 14'sd76);
      stage_e5_next.int_nan = a_nan_e4;
    end
  end

endmodule
