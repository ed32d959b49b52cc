// E5 of an FMA pipe: the last carry-save levels of the product, the addend
// shifted into the adder window, and the fixed-point image of a conversion to
// integer with its guard and sticky bits.
module lod_fpu_align
  import lod_pkg::*;
  import lod_fpu_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The rounding and result fields only pass through E5
  input  stage_e5_t                       stage_e5,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [ROWS_MID-1:0][PROD_W-1:0] product_mid_e5,
  output logic [1:0][PROD_W-1:0]          product_pair_e5,
  output logic [MAG_W-2:0]                addend_window_e5,
  output logic [INT_W-1:0]                int_value_e5,
  output logic                            int_guard_e5,
  output logic                            int_sticky_e5
);

  logic [ALIGN_W-1:0]     aligned_e5;
  logic [F2I_W-1:0]       int_image_e5;

  lod_fpu_csa_tree #(
    .ROWS_IN  (ROWS_MID),
    .ROWS_OUT (2),
    .WIDTH    (PROD_W)
  ) u_tree_e5 (
    .rows_in  (product_mid_e5),
    .rows_out (product_pair_e5)
  );

  assign aligned_e5 = {stage_e5.addend[MANT_W-1:0], {WINDOW_W{1'b0}}} >> stage_e5.align_shift;
  assign addend_window_e5 = stage_e5.convert ? {{(MAG_W-66){1'b0}}, stage_e5.addend, 1'b0}
                                             : {aligned_e5[ALIGN_W-1-:WINDOW_W],
                                                |aligned_e5[MANT_W-1:0]};

  assign int_image_e5 = F2I_W'(stage_e5.addend[MANT_W-1:0]) << stage_e5.int_shift;

  always_comb begin
    if (stage_e5.int_small) begin
      int_value_e5 = '0;
      int_guard_e5 = 1'b0;
      int_sticky_e5 = |stage_e5.addend;
    end else begin
      int_value_e5 = int_image_e5[F2I_W-1:64];
      int_guard_e5 = int_image_e5[63];
      int_sticky_e5 = |int_image_e5[62:0];
    end
  end

endmodule
