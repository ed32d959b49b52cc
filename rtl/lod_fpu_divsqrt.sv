// Divide and square root shared by both FP pipes, one operation at a time.
// After the significands are normalized, a radix-4 restoring recurrence makes
// two result bits a cycle by trying the three nonzero digits with three
// subtractions in parallel; the remainder gives the sticky bit for rounding.
// We follow the owning bundle through the stages so that its kill aborts us.
module lod_fpu_divsqrt
  import lod_pkg::*;
(
  input  logic       clk,
  input  logic       rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the stage control and the operation fields are needed here
  input  pipe_ctrl_t issue_pipe,
  input  logic       start_divsqrt_e4,
  input  fp_req_t    start_divsqrt_req_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output fp_result_t divsqrt_issue_result,
  output logic       divsqrt_issue_busy
);

  localparam int unsigned MANT_W = 53;
  localparam int unsigned ROOT_W = 58;
  localparam int unsigned RADICAND_W = 56;
  localparam int unsigned ROUND_W = ROOT_W + 1;
  localparam int unsigned MAG_W = 167;
  localparam int unsigned LZC_W = 8;
  localparam int unsigned COUNT_W = 5;
  localparam int unsigned MANT_LZC_W = 6;

  localparam logic [FLEN-1:0] D_QNAN = 64'h7ff8_0000_0000_0000;
  localparam logic [FLEN-1:0] S_QNAN = 64'hffff_ffff_7fc0_0000;

  typedef enum logic [2:0] {
    DIVSQRT_IDLE    = 3'd0,
    DIVSQRT_UNPACK  = 3'd1,
    DIVSQRT_SETUP   = 3'd2,
    DIVSQRT_ITERATE = 3'd3,
    DIVSQRT_FINISH  = 3'd4,
    DIVSQRT_ROUND   = 3'd5,
    DIVSQRT_DONE    = 3'd6
  } divsqrt_state_e;

  divsqrt_state_e state;
  logic [NUM_STAGES-1:ST_E5] owner_stage;
  logic           owner_killed;
  logic           owner_moves;

  // Operation, captured when the bundle leaves E4
  logic            op_sqrt;
  fp_fmt_e         fmt;
  logic [2:0]      rm;
  logic [FLEN-1:0] a_raw;
  logic [FLEN-1:0] b_raw;

  // Normalized operands, whose exponents fit in 12 bits
  logic               x_sign;
  logic signed [11:0] x_exp;
  logic [MANT_W-1:0]  x_mant;
  logic signed [11:0] d_exp;
  logic [MANT_W-1:0]  d_mant;

  // Recurrence
  logic [63:0]            remainder;
  logic [ROOT_W-1:0]      quotient;
  logic [RADICAND_W-1:0]  radicand;
  logic [MANT_W+1:0]      divisor_3;
  logic [COUNT_W-1:0]     count;
  logic signed [13:0]     exp_lsb;

  // Rounding input and result
  logic [ROUND_W-1:0] round_mag;
  // The count of the 59-bit rounding input within 167 bits lies in 108 to
  // 167, where bit 7 is the complement of bit 6, so bit 7 is not held
  logic [LZC_W-2:0]   round_lzc;
  logic               round_zero;
  logic signed [13:0] round_exp_lsb;
  logic [FLEN-1:0]    result_data;
  logic [4:0]         result_flags;

  // Owner stage is one-hot over the stage control bits
  assign owner_killed = |(issue_pipe.kill[NUM_STAGES-1:ST_E5] & owner_stage);
  assign owner_moves = ~|(issue_pipe.hold[NUM_STAGES-1:ST_E5] & owner_stage) & ~owner_stage[ST_W];

  // ---------------------------------------------------------------------------
  // Unpack and special cases
  // ---------------------------------------------------------------------------

  logic               a_sign;
  logic signed [12:0] a_exp;
  logic [52:0]        a_mant;
  logic               a_zero;
  logic               a_inf;
  logic               a_nan;
  logic               a_snan;
  logic               b_sign;
  logic signed [12:0] b_exp;
  logic [52:0]        b_mant;
  logic               b_zero;
  logic               b_inf;
  logic               b_nan;
  logic               b_snan;

  /* verilator lint_off PINCONNECTEMPTY */
  // Raw bits and the subnormal and normal classes are not needed here
  lod_fpu_unpack u_unpack_a (
    .value        (a_raw),
    .fmt          (fmt),
    .bits_out     (),
    .sign         (a_sign),
    .exponent     (a_exp),
    .mantissa     (a_mant),
    .is_zero      (a_zero),
    .is_subnormal (),
    .is_normal    (),
    .is_inf       (a_inf),
    .is_nan       (a_nan),
    .is_snan      (a_snan)
  );

  lod_fpu_unpack u_unpack_b (
    .value        (b_raw),
    .fmt          (fmt),
    .bits_out     (),
    .sign         (b_sign),
    .exponent     (b_exp),
    .mantissa     (b_mant),
    .is_zero      (b_zero),
    .is_subnormal (),
    .is_normal    (),
    .is_inf       (b_inf),
    .is_nan       (b_nan),
    .is_snan      (b_snan)
  );

  logic [MANT_LZC_W-1:0] a_lzc;
  logic [MANT_LZC_W-1:0] b_lzc;

  lod_fpu_lzc #(
    .WIDTH   (MANT_W),
    .COUNT_W (MANT_LZC_W)
  ) u_lzc_a (
    .value (a_mant),
    .count (a_lzc),
    .zero  ()
  );

  lod_fpu_lzc #(
    .WIDTH   (MANT_W),
    .COUNT_W (MANT_LZC_W)
  ) u_lzc_b (
    .value (b_mant),
    .count (b_lzc),
    .zero  ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  logic            result_sign;
  logic            special;
  logic [FLEN-1:0] special_data;
  logic [4:0]      special_flags;
  logic [FLEN-1:0] canonical_nan;

  assign canonical_nan = (fmt == FMT_D) ? D_QNAN : S_QNAN;
  assign result_sign = op_sqrt ? a_sign : (a_sign ^ b_sign);

  function automatic logic [FLEN-1:0] pack_special(fp_fmt_e format, logic negative, logic infinite);
    if (format == FMT_D) begin
      return {negative, infinite ? 11'h7ff : 11'h0, 52'h0};
    end
    return {32'hffff_ffff, negative, infinite ? 8'hff : 8'h0, 23'h0};
  endfunction

  // Flags are {NV, DZ, OF, UF, NX}
  always_comb begin
    special = 1'b1;
    special_data = canonical_nan;
    special_flags = '0;
    if (op_sqrt) begin
      if (a_nan) begin
        special_flags = {a_snan, 4'b0000};
      end else if (a_sign & ~a_zero) begin
        special_flags = 5'b10000;
      end else if (a_inf | a_zero) begin
        special_data = pack_special(fmt, a_sign, a_inf);
      end else begin
        special = 1'b0;
      end
    end else begin
      if (a_nan | b_nan) begin
        special_flags = {a_snan | b_snan, 4'b0000};
      end else if ((a_zero & b_zero) | (a_inf & b_inf)) begin
        special_flags = 5'b10000;
      end else if (a_inf) begin
        special_data = pack_special(fmt, result_sign, 1'b1);
      end else if (b_zero) begin
        special_data = pack_special(fmt, result_sign, 1'b1);
        special_flags = 5'b01000;
      end else if (a_zero | b_inf) begin
        special_data = pack_special(fmt, result_sign, 1'b0);
      end else begin
        special = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Setup values
  // ---------------------------------------------------------------------------

  logic                  x_ge_d;
  logic [MANT_W:0]       x_minus_d;
  logic                  exp_odd;
  logic [MANT_W:0]       double_radicand;
  logic [24:0]           single_radicand;
  logic signed [13:0]    root_exp;
  logic signed [13:0]    div_exp_lsb;
  logic signed [13:0]    sqrt_exp_lsb;
  logic signed [13:0]    emin;

  assign emin = (fmt == FMT_D) ? -14'sd1022 : -14'sd126;
  assign x_ge_d = x_mant >= d_mant;
  assign x_minus_d = {1'b0, x_mant} - {1'b0, d_mant};

  // Square root halves an even exponent: double needs E even, single
  // needs E odd because its 24-bit significand sits 23 bits below the point
  assign exp_odd = (fmt == FMT_D) ? x_exp[0] : ~x_exp[0];
  assign double_radicand = exp_odd ? {x_mant, 1'b0} : {1'b0, x_mant};
  assign single_radicand = exp_odd ? {x_mant[MANT_W-1-:24], 1'b0} : {1'b0, x_mant[MANT_W-1-:24]};
  assign root_exp = exp_odd ? (14'(x_exp) - 14'sd1) : 14'(x_exp);

  assign div_exp_lsb = 14'(x_exp) - 14'(d_exp) - ((fmt == FMT_D) ? 14'sd57 : 14'sd27);
  assign sqrt_exp_lsb = (fmt == FMT_D) ? ((root_exp - 14'sd52) >>> 1) - 14'sd29
                                       : ((root_exp - 14'sd23) >>> 1) - 14'sd15;

  // ---------------------------------------------------------------------------
  // Radix-4 step: three trial subtractions
  // ---------------------------------------------------------------------------

  logic [63:0] partial;
  logic [63:0] trial_1;
  logic [63:0] trial_2;
  logic [63:0] trial_3;
  logic [63:0] subtrahend_1;
  logic [63:0] subtrahend_2;
  logic [63:0] subtrahend_3;
  logic [1:0]  digit;
  logic [63:0] remainder_next;

  always_comb begin
    if (op_sqrt) begin
      partial = {remainder[59:0], radicand[RADICAND_W-1-:4]};
      subtrahend_1 = {3'b000, quotient[57:0], 3'b001};
      subtrahend_2 = {2'b00, quotient[57:0], 4'b0100};
      subtrahend_3 = {2'b00, quotient[57:0], 4'b0000} + {3'b000, quotient[57:0], 3'b000} + 64'd9;
    end else begin
      partial = {remainder[61:0], 2'b00};
      subtrahend_1 = 64'(d_mant);
      subtrahend_2 = 64'({d_mant, 1'b0});
      subtrahend_3 = 64'(divisor_3);
    end
  end

  assign trial_1 = partial - subtrahend_1;
  assign trial_2 = partial - subtrahend_2;
  assign trial_3 = partial - subtrahend_3;

  always_comb begin
    if (!trial_3[63]) begin
      digit = 2'd3;
      remainder_next = trial_3;
    end else if (!trial_2[63]) begin
      digit = 2'd2;
      remainder_next = trial_2;
    end else if (!trial_1[63]) begin
      digit = 2'd1;
      remainder_next = trial_1;
    end else begin
      digit = 2'd0;
      remainder_next = partial;
    end
  end

  // ---------------------------------------------------------------------------
  // Rounding input: a quotient far below the subnormal range is a sticky bit
  // ---------------------------------------------------------------------------

  logic [ROUND_W-1:0] finish_mag;
  logic signed [13:0] finish_exp_lsb;
  logic               finish_tiny;
  logic [LZC_W-1:0]   finish_lzc;
  logic               finish_zero;
  logic               unused_finish_lzc;

  assign finish_tiny = (15'(exp_lsb) + 15'sd166 - 15'(emin)) < 0;
  assign finish_mag = finish_tiny ? ROUND_W'(2) : {quotient, |remainder};
  assign finish_exp_lsb = finish_tiny ? (emin - 14'sd166) : exp_lsb;

  assign unused_finish_lzc = finish_lzc[LZC_W-1];

  lod_fpu_lzc #(
    .WIDTH   (MAG_W),
    .COUNT_W (LZC_W)
  ) u_lzc_finish (
    .value (MAG_W'(finish_mag)),
    .count (finish_lzc),
    .zero  (finish_zero)
  );

  logic [FLEN-1:0] round_data;
  logic [4:0]      round_flags;

  lod_fpu_round #(
    .MAG_W   (MAG_W),
    .COUNT_W (LZC_W)
  ) u_round (
    .mag     (MAG_W'(round_mag)),
    .lzc     ({~round_lzc[LZC_W-2], round_lzc}),
    .zero    (round_zero),
    .exp_lsb (round_exp_lsb),
    .sign    (x_sign),
    .fmt     (fmt),
    .rm      (rm),
    .result  (round_data),
    .flags   (round_flags)
  );

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= DIVSQRT_IDLE;
      owner_stage <= '0;
      count <= '0;
    end else begin
      if (state == DIVSQRT_IDLE) begin
        if (start_divsqrt_e4) begin
          state <= DIVSQRT_UNPACK;
          owner_stage <= (NUM_STAGES - int'(ST_E5))'(1);
        end
      end else if (owner_killed) begin
        state <= DIVSQRT_IDLE;
      end else begin
        if (owner_moves) begin
          owner_stage <= owner_stage << 1;
        end
        case (state)
          DIVSQRT_UNPACK: begin
            state <= special ? DIVSQRT_DONE : DIVSQRT_SETUP;
          end
          DIVSQRT_SETUP: begin
            state <= DIVSQRT_ITERATE;
            if (fmt == FMT_D) begin
              count <= COUNT_W'(27);
            end else begin
              count <= op_sqrt ? COUNT_W'(13) : COUNT_W'(12);
            end
          end
          DIVSQRT_ITERATE: begin
            count <= count - COUNT_W'(1);
            if (count == '0) begin
              state <= DIVSQRT_FINISH;
            end
          end
          DIVSQRT_FINISH: begin
            state <= DIVSQRT_ROUND;
          end
          DIVSQRT_ROUND: begin
            state <= DIVSQRT_DONE;
          end
          default: begin
            state <= DIVSQRT_IDLE;
          end
        endcase
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Datapath
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if ((state == DIVSQRT_IDLE) && start_divsqrt_e4) begin
      op_sqrt <= fp_op_e'(start_divsqrt_req_e4.uop.op) == FP_SQRT;
      fmt <= start_divsqrt_req_e4.uop.fp.fmt;
      rm <= start_divsqrt_req_e4.rm;
      a_raw <= start_divsqrt_req_e4.a;
      b_raw <= start_divsqrt_req_e4.b;
    end
  end

  always_ff @(posedge clk) begin
    if (state == DIVSQRT_UNPACK) begin
      x_sign <= result_sign;
      x_exp <= 12'(14'(a_exp) - 14'(a_lzc));
      x_mant <= a_mant << a_lzc;
      d_exp <= 12'(14'(b_exp) - 14'(b_lzc));
      d_mant <= b_mant << b_lzc;
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      DIVSQRT_SETUP: begin
        divisor_3 <= {2'b00, d_mant} + {1'b0, d_mant, 1'b0};
        if (op_sqrt) begin
          remainder <= '0;
          quotient <= '0;
          exp_lsb <= sqrt_exp_lsb;
          if (fmt == FMT_D) begin
            radicand <= {2'b00, double_radicand};
          end else begin
            radicand <= {3'b000, single_radicand, 28'h0};
          end
        end else begin
          remainder <= x_ge_d ? 64'(x_minus_d) : 64'(x_mant);
          quotient <= ROOT_W'(x_ge_d);
          exp_lsb <= div_exp_lsb;
          radicand <= '0;
        end
      end
      DIVSQRT_ITERATE: begin
        remainder <= remainder_next;
        quotient <= {quotient[ROOT_W-3:0], digit};
        radicand <= {radicand[RADICAND_W-5:0], 4'h0};
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == DIVSQRT_FINISH) begin
      round_mag <= finish_mag;
      round_lzc <= finish_lzc[LZC_W-2:0];
      round_zero <= finish_zero;
      round_exp_lsb <= finish_exp_lsb;
    end
  end

  always_ff @(posedge clk) begin
    if (state == DIVSQRT_UNPACK) begin
      result_data <= special_data;
      result_flags <= special_flags;
    end else if (state == DIVSQRT_ROUND) begin
      result_data <= round_data;
      result_flags <= round_flags;
    end
  end

  assign divsqrt_issue_busy = (state != DIVSQRT_IDLE);
  assign divsqrt_issue_result.valid = (state == DIVSQRT_DONE) & ~owner_killed;
  assign divsqrt_issue_result.data = result_data;
  assign divsqrt_issue_result.flags = result_flags;

endmodule
