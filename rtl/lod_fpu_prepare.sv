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
  localparam int unsigned NUM_OPERANDS = 3;
  localparam int unsigned OPERAND_A = 0;
  localparam int unsigned OPERAND_B = 1;
  localparam int unsigned OPERAND_C = 2;

  logic [NUM_OPERANDS-1:0][FLEN-1:0] operand_value_e4;
  /* verilator lint_off UNUSEDSIGNAL */
  // Every record holds the whole unpack, and no use reads all of its fields
  fp_operand_t [NUM_OPERANDS-1:0]    operand_e4;
  fp_operand_t                       a_e4;
  fp_operand_t                       b_e4;
  fp_operand_t                       c_e4;
  fp_operand_t                       mul_b_e4;
  fp_operand_t                       addend_e4;
  /* verilator lint_on UNUSEDSIGNAL */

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

  assign operand_value_e4[OPERAND_A] = issue_pipe_req_e4.a;
  assign operand_value_e4[OPERAND_B] = issue_pipe_req_e4.b;
  assign operand_value_e4[OPERAND_C] = issue_pipe_req_e4.c;

  // A conversion between formats reads a in its source format
  for (genvar i = 0; i < NUM_OPERANDS; i++) begin : g_operand
    lod_fpu_unpack u_unpack (
      .value        (operand_value_e4[i]),
      .fmt          ((i == OPERAND_A) ? a_fmt_e4 : fmt_e4),
      .bits_out     (operand_e4[i].bits),
      .sign         (operand_e4[i].sign),
      .exponent     (operand_e4[i].exponent),
      .mantissa     (operand_e4[i].mantissa),
      .is_zero      (operand_e4[i].zero),
      .is_subnormal (operand_e4[i].subnormal),
      .is_normal    (operand_e4[i].normal),
      .is_inf       (operand_e4[i].infinity),
      .is_nan       (operand_e4[i].nan),
      .is_snan      (operand_e4[i].snan)
    );
  end

  assign a_e4 = operand_e4[OPERAND_A];
  assign b_e4 = operand_e4[OPERAND_B];
  assign c_e4 = operand_e4[OPERAND_C];

  // FMA operands: an add is a * 1.0 + b, a multiply adds a zero of the
  // product's sign so that an exact zero product keeps its sign
  logic               neg_product_e4;
  logic               neg_addend_e4;
  logic               sign_product_e4;
  logic               sign_addend_e4;
  logic signed [EXP_W-1:0] emin_e4;

  assign emin_e4 = (fmt_e4 == FMT_D) ? -13'sd1022 : -13'sd126;
  assign neg_product_e4 = (op_e4 == FP_NMSUB) | (op_e4 == FP_NMADD);
  assign neg_addend_e4 = (op_e4 == FP_SUB) | (op_e4 == FP_MSUB) | (op_e4 == FP_NMADD);

  always_comb begin
    mul_b_e4 = b_e4;
    if (add_sub_e4) begin
      mul_b_e4 = '0;
      mul_b_e4.mantissa = {1'b1, 52'h0};
    end
  end

  always_comb begin
    if (add_sub_e4) begin
      addend_e4 = b_e4;
    end else if (mul_e4) begin
      addend_e4 = '0;
      addend_e4.exponent = emin_e4;
      addend_e4.zero = 1'b1;
    end else begin
      addend_e4 = c_e4;
    end
  end

  assign sign_product_e4 = a_e4.sign ^ (b_e4.sign & ~add_sub_e4) ^ neg_product_e4;
  assign sign_addend_e4 = mul_e4 ? sign_product_e4 : (addend_e4.sign ^ neg_addend_e4);

  // Exponent difference and addend shift
  logic signed [13:0] exp_product_e4;
  logic signed [14:0] align_raw_e4;
  logic               align_clamp_e4;
  logic [LZC_W-1:0]   align_shift_e4;
  logic signed [12:0] fma_exp_lsb_e4;
  logic               product_nonzero_e4;

  assign exp_product_e4 = 14'(a_e4.exponent) + 14'(mul_b_e4.exponent);
  assign align_raw_e4 = 15'(exp_product_e4) - 15'(addend_e4.exponent) + 15'(ALIGN_OFFSET);
  assign align_clamp_e4 = align_raw_e4 < 0;
  assign align_shift_e4 = align_clamp_e4 ? '0
                        : (align_raw_e4 > 15'sd165) ? LZC_W'(WINDOW_W)
                        : LZC_W'(align_raw_e4);
  assign fma_exp_lsb_e4 = 13'(align_clamp_e4 ? 14'(addend_e4.exponent) - 14'(WINDOW_LSB_ADDEND) - 14'sd1
                                             : exp_product_e4 - 14'(WINDOW_LSB_PRODUCT) - 14'sd1);
  assign product_nonzero_e4 = |a_e4.mantissa & |mul_b_e4.mantissa;

  // Partial products, gated off when the product is only a sticky bit
  logic [52:0]                    mult_a_e4;
  logic [MANT_W-1:0][PROD_W-1:0]  product_rows_e4;

  assign mult_a_e4 = (fma_e4 & ~align_clamp_e4) ? a_e4.mantissa : '0;

  always_comb begin
    for (int unsigned i = 0; i < MANT_W; i++) begin
      product_rows_e4[i] = mul_b_e4.mantissa[i] ? (PROD_W'(mult_a_e4) << i) : '0;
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
  logic signed [12:0] convert_exp_lsb_e4;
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
  assign fp_tiny_e4 = a_e4.exponent < (emin_dest_e4 - 13'sd113);

  always_comb begin
    if (from_int_e4) begin
      convert_mag_e4 = int_negative_e4 ? (64'h0 - int_value_e4) : int_value_e4;
      convert_sign_e4 = int_negative_e4;
      convert_exp_lsb_e4 = -13'sd1;
    end else if (fp_tiny_e4) begin
      convert_mag_e4 = 64'h1;
      convert_sign_e4 = a_e4.sign;
      convert_exp_lsb_e4 = emin_dest_e4 - 13'sd166;
    end else begin
      convert_mag_e4 = {11'h0, a_e4.mantissa};
      convert_sign_e4 = a_e4.sign;
      convert_exp_lsb_e4 = a_e4.exponent - 13'sd53;
    end
  end

  // Conversion to integer: shift amount for a 64.64 fixed-point image
  logic signed [13:0] int_shift_raw_e4;

  assign int_shift_raw_e4 = 14'(a_e4.exponent) + 14'sd12;

  // Special cases
  logic               fma_special_e4;
  logic               fma_invalid_e4;
  logic [FLEN-1:0]    fma_special_data_e4;
  logic               cvt_special_e4;
  logic [FLEN-1:0]    cvt_special_data_e4;

  lod_fpu_special u_special (
    .fmt             (fmt_e4),
    .rm              (rm_e4),
    .a_sign          (a_e4.sign),
    .a_zero          (a_e4.zero),
    .a_inf           (a_e4.infinity),
    .a_nan           (a_e4.nan),
    .a_snan          (a_e4.snan),
    .mul_b_zero      (mul_b_e4.zero),
    .mul_b_inf       (mul_b_e4.infinity),
    .mul_b_nan       (mul_b_e4.nan),
    .mul_b_snan      (mul_b_e4.snan),
    .addend_bits     (addend_e4.bits[FLEN-2:0]),
    .addend_zero     (addend_e4.zero),
    .addend_inf      (addend_e4.infinity),
    .addend_nan      (addend_e4.nan),
    .addend_snan     (addend_e4.snan),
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
  logic            misc_invalid_e4;

  lod_fpu_misc u_misc (
    .op          (op_e4),
    .fmt         (fmt_e4),
    .a_raw       (issue_pipe_req_e4.a),
    .a_bits      (a_e4.bits),
    .b_bits      (b_e4.bits),
    .a_sign      (a_e4.sign),
    .a_zero      (a_e4.zero),
    .a_subnormal (a_e4.subnormal),
    .a_normal    (a_e4.normal),
    .a_inf       (a_e4.infinity),
    .a_nan       (a_e4.nan),
    .a_snan      (a_e4.snan),
    .b_sign      (b_e4.sign),
    .b_zero      (b_e4.zero),
    .b_nan       (b_e4.nan),
    .b_snan      (b_e4.snan),
    .result      (misc_data_e4),
    .invalid     (misc_invalid_e4)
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
    stage_e5_next.misc_invalid = misc_invalid_e4;
    stage_e5_next.sel = SEL_MISC;
    if (fma_e4) begin
      stage_e5_next.sel = fma_special_e4 ? SEL_MISC : SEL_ROUND;
      stage_e5_next.misc_data = fma_special_data_e4;
      stage_e5_next.misc_invalid = fma_invalid_e4;
      stage_e5_next.sign_product = sign_product_e4;
      stage_e5_next.sign_addend = sign_addend_e4;
      stage_e5_next.product_sticky = align_clamp_e4 & product_nonzero_e4;
      stage_e5_next.exp_lsb = fma_exp_lsb_e4;
      stage_e5_next.align_shift = align_shift_e4;
      stage_e5_next.addend = {11'h0, addend_e4.mantissa};
    end else if (from_int_e4 | fp_to_fp_e4) begin
      stage_e5_next.sel = (fp_to_fp_e4 & cvt_special_e4) ? SEL_MISC : SEL_ROUND;
      stage_e5_next.misc_data = cvt_special_data_e4;
      stage_e5_next.misc_invalid = a_e4.snan;
      stage_e5_next.sign_product = convert_sign_e4;
      stage_e5_next.sign_addend = convert_sign_e4;
      stage_e5_next.exp_lsb = convert_exp_lsb_e4;
      stage_e5_next.addend = convert_mag_e4;
    end else if (to_int_e4) begin
      stage_e5_next.sel = SEL_INT;
      stage_e5_next.sign_product = a_e4.sign;
      stage_e5_next.addend = {11'h0, a_e4.mantissa};
      stage_e5_next.int_shift = 7'(int_shift_raw_e4);
      stage_e5_next.int_small = int_shift_raw_e4 < 0;
      stage_e5_next.int_big = a_e4.infinity | (int_shift_raw_e4 > 14'sd76);
      stage_e5_next.int_nan = a_e4.nan;
    end
  end

endmodule
