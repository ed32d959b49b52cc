// One FMA pipe from E4 to E7. Multiplies, adds, fused operations and the
// conversions share one datapath: E4 prepares the operands and starts the
// product, E5 finishes it and aligns the addend, E6 adds and counts leading
// zeros, and E7 normalizes, rounds and packs. This level holds the stage
// registers and the E7 result select.
module lod_fpu_pipe
  import lod_pkg::*;
  import lod_fpu_pkg::*;
(
  input  logic       clk,
  input  logic       rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Region numbers and most micro-op fields are not needed here
  input  pipe_ctrl_t issue_pipe,
  input  fp_req_t    issue_pipe_req_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output fp_result_t pipe_issue_result_e7
);

  // E4: operands, product tree, conversions and special cases
  logic                            divsqrt_e4;
  stage_e5_t                       stage_e5_next;
  logic [ROWS_MID-1:0][PROD_W-1:0] product_mid_e4;

  lod_fpu_prepare u_prepare (
    .issue_pipe_req_e4 (issue_pipe_req_e4),
    .divsqrt_e4        (divsqrt_e4),
    .stage_e5_next     (stage_e5_next),
    .product_mid_e4    (product_mid_e4)
  );

  // Stage valid bits and loads
  logic live_e4;
  logic valid_e5;
  logic live_e5;
  logic valid_e6;
  logic live_e6;
  logic valid_e7;

  assign live_e4 = issue_pipe_req_e4.valid & ~divsqrt_e4 & issue_pipe.valid[ST_E4]
                   & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];
  assign live_e5 = valid_e5 & issue_pipe.valid[ST_E5] & ~issue_pipe.hold[ST_E5]
                   & ~issue_pipe.kill[ST_E5];
  assign live_e6 = valid_e6 & issue_pipe.valid[ST_E6] & ~issue_pipe.hold[ST_E6]
                   & ~issue_pipe.kill[ST_E6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e5 <= 1'b0;
      valid_e6 <= 1'b0;
      valid_e7 <= 1'b0;
    end else begin
      if (!issue_pipe.hold[ST_E5]) begin
        valid_e5 <= live_e4;
      end else if (issue_pipe.kill[ST_E5]) begin
        valid_e5 <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E6]) begin
        valid_e6 <= live_e5;
      end else if (issue_pipe.kill[ST_E6]) begin
        valid_e6 <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E7]) begin
        valid_e7 <= live_e6;
      end else if (issue_pipe.kill[ST_E7]) begin
        valid_e7 <= 1'b0;
      end
    end
  end

  logic load_e5;
  logic load_e6;
  logic load_e7;

  assign load_e5 = live_e4 & ~issue_pipe.hold[ST_E5];
  assign load_e6 = live_e5 & ~issue_pipe.hold[ST_E6];
  assign load_e7 = live_e6 & ~issue_pipe.hold[ST_E7];

  stage_e5_t                       stage_e5;
  logic [ROWS_MID-1:0][PROD_W-1:0] product_mid_e5;

  always_ff @(posedge clk) begin
    if (load_e5) begin
      stage_e5 <= stage_e5_next;
    end
  end

  // Only the span of each product row that the tree can set is held, so no
  // register bit is constant. Such a bit without a reset powers up free in
  // the RTL but as its constant in the netlist.
  for (genvar r = 0; r < ROWS_MID; r++) begin : g_product_row
    localparam int unsigned LOW = lowest_live(PRODUCT_MID_LIVE[r]);
    localparam int unsigned HIGH = highest_live(PRODUCT_MID_LIVE[r]);

    logic [HIGH-LOW:0] row_e5;

    always_ff @(posedge clk) begin
      if (load_e5) begin
        row_e5 <= product_mid_e4[r][HIGH:LOW];
      end
    end

    assign product_mid_e5[r] = PROD_W'(row_e5) << LOW;
  end

  // E5: product, addend window and integer shift
  logic [1:0][PROD_W-1:0] product_pair_e5;
  logic [MAG_W-2:0]       addend_window_e5;
  logic [INT_W-1:0]       int_value_e5;
  logic                   int_guard_e5;
  logic                   int_sticky_e5;

  lod_fpu_align u_align (
    .stage_e5         (stage_e5),
    .product_mid_e5   (product_mid_e5),
    .product_pair_e5  (product_pair_e5),
    .addend_window_e5 (addend_window_e5),
    .int_value_e5     (int_value_e5),
    .int_guard_e5     (int_guard_e5),
    .int_sticky_e5    (int_sticky_e5)
  );

  // The carry row is zero below CARRY_LSB
  logic [CARRY_LSB-1:0] unused_carry_e5;

  assign unused_carry_e5 = product_pair_e5[1][CARRY_LSB-1:0];

  stage_e6_t stage_e6;

  always_ff @(posedge clk) begin
    if (load_e6) begin
      stage_e6.fmt <= stage_e5.fmt;
      stage_e6.rm <= stage_e5.rm;
      stage_e6.sel <= stage_e5.sel;
      stage_e6.fma <= stage_e5.fma;
      stage_e6.sign_product <= stage_e5.sign_product;
      stage_e6.sign_addend <= stage_e5.sign_addend;
      stage_e6.product_sticky <= stage_e5.product_sticky;
      stage_e6.exp_lsb <= stage_e5.exp_lsb;
      stage_e6.product_sum <= product_pair_e5[0];
      stage_e6.product_carry <= product_pair_e5[1][PROD_W-1:CARRY_LSB];
      stage_e6.addend <= addend_window_e5;
      stage_e6.misc_data <= stage_e5.misc_data;
      stage_e6.misc_invalid <= stage_e5.misc_invalid;
      stage_e6.int_value <= int_value_e5;
      stage_e6.int_guard <= int_guard_e5;
      stage_e6.int_sticky <= int_sticky_e5;
      stage_e6.int_big <= stage_e5.int_big;
      stage_e6.int_nan <= stage_e5.int_nan;
      stage_e6.int_unsigned <= stage_e5.int_unsigned;
      stage_e6.int_long <= stage_e5.int_long;
    end
  end

  // E6: add, leading-zero count and integer rounding
  logic [MAG_W-1:0]  mag_e6;
  logic              sign_e6;
  logic [LZC_W-1:0]  lzc_e6;
  logic              zero_e6;
  logic [INT_W-1:0]  int_rounded_e6;
  logic              int_invalid_e6;
  logic [FLEN-1:0]   int_misc_data_e6;
  logic              int_inexact_e6;

  lod_fpu_add u_add (
    .stage_e6          (stage_e6),
    .mag_e6            (mag_e6),
    .sign_e6           (sign_e6),
    .lzc_e6            (lzc_e6),
    .zero_e6           (zero_e6),
    .int_rounded_e6    (int_rounded_e6),
    .int_invalid_e6    (int_invalid_e6),
    .int_misc_data_e6  (int_misc_data_e6),
    .int_inexact_e6    (int_inexact_e6)
  );

  stage_e7_t stage_e7;

  always_ff @(posedge clk) begin
    if (load_e7) begin
      stage_e7.fmt <= stage_e6.fmt;
      stage_e7.rm <= stage_e6.rm;
      stage_e7.exp_lsb <= stage_e6.exp_lsb;
      stage_e7.lzc <= lzc_e6;
      stage_e7.zero <= zero_e6;
      stage_e7.int_long <= stage_e6.int_long;
      if (stage_e6.sel == SEL_INT) begin
        stage_e7.sel <= int_invalid_e6 ? SEL_MISC : SEL_INT;
        stage_e7.sign <= stage_e6.sign_product;
        stage_e7.mag <= MAG_W'(int_rounded_e6);
        stage_e7.misc_data <= int_misc_data_e6;
        stage_e7.misc_invalid <= int_invalid_e6;
        stage_e7.misc_inexact <= int_inexact_e6;
      end else begin
        stage_e7.sel <= stage_e6.sel;
        stage_e7.sign <= sign_e6;
        stage_e7.mag <= mag_e6;
        stage_e7.misc_data <= stage_e6.misc_data;
        stage_e7.misc_invalid <= stage_e6.misc_invalid;
        stage_e7.misc_inexact <= 1'b0;
      end
    end
  end

  // E7: normalize, round, pack, select
  logic [FLEN-1:0] round_data_e7;
  logic [4:0]      round_flags_e7;
  logic [63:0]     int_result_e7;
  logic [FLEN-1:0] data_e7;
  logic [4:0]      flags_e7;
  logic [4:0]      misc_flags_e7;

  lod_fpu_round #(
    .MAG_W   (MAG_W),
    .COUNT_W (LZC_W)
  ) u_round (
    .mag     (stage_e7.mag),
    .lzc     (stage_e7.lzc),
    .zero    (stage_e7.zero),
    .exp_lsb (14'(stage_e7.exp_lsb)),
    .sign    (stage_e7.sign),
    .fmt     (stage_e7.fmt),
    .rm      (stage_e7.rm),
    .result  (round_data_e7),
    .flags   (round_flags_e7)
  );

  assign int_result_e7 = stage_e7.sign ? (64'h0 - stage_e7.mag[63:0]) : stage_e7.mag[63:0];

  // Flags {NV, DZ, OF, UF, NX}
  assign misc_flags_e7 = {stage_e7.misc_invalid, 3'b000, stage_e7.misc_inexact};

  always_comb begin
    case (stage_e7.sel)
      SEL_MISC: begin
        data_e7 = stage_e7.misc_data;
        flags_e7 = misc_flags_e7;
      end
      SEL_INT: begin
        data_e7 = stage_e7.int_long ? int_result_e7 : {{32{int_result_e7[31]}}, int_result_e7[31:0]};
        flags_e7 = misc_flags_e7;
      end
      default: begin
        data_e7 = round_data_e7;
        flags_e7 = round_flags_e7;
      end
    endcase
  end

  assign pipe_issue_result_e7.valid = valid_e7 & issue_pipe.valid[ST_E7];
  assign pipe_issue_result_e7.data = data_e7;
  assign pipe_issue_result_e7.flags = flags_e7;

endmodule
