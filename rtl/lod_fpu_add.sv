// E6 of an FMA pipe: the three-input add of product and addend with the
// reverse difference beside it, the leading-zero count and sign of the sum,
// and the rounding and range check of a conversion to integer.
module lod_fpu_add
  import lod_pkg::*;
  import lod_fpu_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The format, select and compare results only pass through E6
  input  stage_e6_t         stage_e6,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [MAG_W-1:0]  mag_e6,
  output logic              sign_e6,
  output logic [LZC_W-1:0]  lzc_e6,
  output logic              zero_e6,
  output logic [INT_W-1:0]  int_rounded_e6,
  output logic              int_invalid_e6,
  output logic [FLEN-1:0]   int_misc_data_e6,
  output logic              int_inexact_e6
);

  logic               subtract_e6;
  logic [SUM_W-1:0]   product_sum_e6;
  logic [SUM_W-1:0]   product_carry_e6;
  logic [SUM_W-1:0]   addend_e6;
  logic [SUM_W-1:0]   sum_e6;
  logic [SUM_W-1:0]   reverse_e6;
  logic               unused_reverse_sign_e6;
  logic               negative_e6;
  logic               zero_sign_e6;

  assign subtract_e6 = stage_e6.fma & (stage_e6.sign_product ^ stage_e6.sign_addend);
  assign product_sum_e6 = {{(SUM_W-PROD_W-4){1'b0}}, stage_e6.product_sum, 3'b000,
                           stage_e6.product_sticky};
  assign product_carry_e6 = {{(SUM_W-PROD_W-4){1'b0}}, stage_e6.product_carry,
                             {(CARRY_LSB+4){1'b0}}};
  assign addend_e6 = {2'b00, stage_e6.addend};

  // Product minus addend and addend minus product in parallel
  assign sum_e6 = product_sum_e6 + product_carry_e6
                  + (subtract_e6 ? ~addend_e6 : addend_e6) + SUM_W'(subtract_e6);
  assign reverse_e6 = addend_e6 + ~product_sum_e6 + ~product_carry_e6 + SUM_W'(2);
  assign unused_reverse_sign_e6 = reverse_e6[SUM_W-1];
  assign negative_e6 = subtract_e6 & sum_e6[SUM_W-1];
  assign mag_e6 = negative_e6 ? reverse_e6[MAG_W-1:0] : sum_e6[MAG_W-1:0];

  lod_fpu_lzc #(
    .WIDTH   (MAG_W),
    .COUNT_W (LZC_W)
  ) u_lzc (
    .value (mag_e6),
    .count (lzc_e6),
    .zero  (zero_e6)
  );

  assign zero_sign_e6 = (stage_e6.sign_product == stage_e6.sign_addend) ? stage_e6.sign_product
                                                                        : (stage_e6.rm == RM_RDN);
  assign sign_e6 = zero_e6 ? zero_sign_e6 : (stage_e6.sign_product ^ negative_e6);

  // Integer result: round, then saturate out-of-range values
  lod_fpu_to_int #(
    .INT_W(INT_W)
  ) u_to_int (
    .int_value    (stage_e6.int_value),
    .guard        (stage_e6.int_guard),
    .sticky       (stage_e6.int_sticky),
    .sign         (stage_e6.sign_product),
    .big          (stage_e6.int_big),
    .nan          (stage_e6.int_nan),
    .int_unsigned (stage_e6.int_unsigned),
    .int_long     (stage_e6.int_long),
    .rm           (stage_e6.rm),
    .rounded      (int_rounded_e6),
    .invalid      (int_invalid_e6),
    .saturated    (int_misc_data_e6),
    .inexact      (int_inexact_e6)
  );

endmodule
