// Vector integer multiplier of pipe V0: products of every SEW on one array
//
// Both 64-bit halves of a part are cut into 16-bit chunks, and 32 unsigned
// 16 x 16 multipliers form the chunk products in E5 (one byte pair each at
// SEW 8). A signed element x = xu - xs * 2^SEW contributes -xs * yu * 2^SEW,
// and likewise for y, to its 2 x SEW product, so E4 prepares these terms as
// ~yu and ~xu plus a one in the upper half of each product field. E6 reduces
// the chunk products, the corrections and the accumulator in carry-save form,
// with the carries cut at the field boundaries, and E7 adds, picks the low or
// high half and rounds and saturates vsmul.
module lod_vpu_int_mul
  import lod_pkg::*;
  import lod_vpu_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Regions, and the lane fields used only by the other stages
  input  pipe_ctrl_t               issue_pipe,
  input  logic                     start_e4,
  input  vpu_int_e5_t              prepared_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [VLEN-1:0]          product_value_e7,
  output logic [MAX_ELEMENTS-1:0]  product_saturate_e7
);

  localparam int unsigned WIDTHS = NUM_SEW;
  localparam int unsigned HALVES = 2;
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = 64 / CHUNK_W;
  localparam int unsigned BLOCK_W = 2 * CHUNK_W;
  localparam int unsigned FIELD_W = 2 * 64;
  localparam int unsigned CORRECTIONS = 3;
  localparam int unsigned NUM_TERMS = 2 * CHUNKS * CHUNKS + CORRECTIONS + 1;
  localparam int unsigned CSA_LEVELS = 8;
  localparam int unsigned ROW_LEVELS = 6;

  // Terms left before each carry-save level, and the 3:2 groups it uses, for
  // the field sums in E6 and for the rows of one chunk product in E5
  localparam int unsigned LEVEL_TERMS[CSA_LEVELS] = '{36, 24, 16, 11, 8, 6, 4, 3};
  localparam int unsigned LEVEL_GROUPS[CSA_LEVELS] = '{12, 8, 5, 3, 2, 2, 1, 1};
  localparam int unsigned ROW_TERMS[ROW_LEVELS] = '{16, 11, 8, 6, 4, 3};
  localparam int unsigned ROW_GROUPS[ROW_LEVELS] = '{5, 3, 2, 2, 1, 1};

  typedef logic [BLOCK_W-1:0] block_t;
  typedef logic [HALVES-1:0][CORRECTIONS-1:0][FIELD_W-1:0] correction_t;

  typedef struct packed {
    vpu_int_op_e                                          op;
    sew_e                                                 width;
    vxrm_e                                                vxrm;
    logic [HALVES-1:0][CHUNKS-1:0][CHUNKS-1:0][CHUNK_W-1:0] x_block;
    logic [HALVES-1:0][CHUNKS-1:0][CHUNKS-1:0][CHUNK_W-1:0] y_block;
    correction_t                                          correction;
    logic [VLEN-1:0]                                      z;
  } mul_e5_t;

  typedef struct packed {
    vpu_int_op_e                                          op;
    sew_e                                                 width;
    vxrm_e                                                vxrm;
    logic [HALVES-1:0][CHUNKS-1:0][CHUNKS-1:0][1:0][BLOCK_W-1:0] block;
    correction_t                                          correction;
    logic [VLEN-1:0]                                      z;
  } mul_e6_t;

  typedef struct packed {
    vpu_int_op_e                          op;
    sew_e                                 width;
    vxrm_e                                vxrm;
    logic [HALVES-1:0][FIELD_W-1:0]       partial_sum;
    logic [HALVES-1:0][FIELD_W-1:0]       partial_carry;
  } mul_e7_t;

  logic    leave_e4;
  logic    leave_e5;
  logic    leave_e6;
  logic    valid_e5_q;
  logic    valid_e6_q;
  logic    valid_e7_q;
  mul_e5_t stage_e4;
  mul_e5_t stage_e5_q;
  mul_e6_t stage_e5;
  mul_e6_t stage_e6_q;
  mul_e7_t stage_e6;
  mul_e7_t stage_e7_q;

  assign leave_e4 = issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];
  assign leave_e5 = issue_pipe.valid[ST_E5] & ~issue_pipe.hold[ST_E5] & ~issue_pipe.kill[ST_E5];
  assign leave_e6 = issue_pipe.valid[ST_E6] & ~issue_pipe.hold[ST_E6] & ~issue_pipe.kill[ST_E6];

  // E4: multiplicand, multiplier and addend; vnmsac and vnmsub negate the
  // multiplier, which only changes the low half that they keep
  logic [WIDTHS-1:0][VLEN-1:0] negated;
  logic [VLEN-1:0]             x;
  logic [VLEN-1:0]             y;
  logic                        x_signed;
  logic                        y_signed;
  logic                        multiply_destination;
  logic                        negate;

  assign multiply_destination = prepared_e4.ctrl.op inside {VI_MADD, VI_NMSUB};
  assign negate = prepared_e4.ctrl.op inside {VI_NMSAC, VI_NMSUB};

  for (genvar w = 0; w < WIDTHS; w++) begin : g_negate
    localparam int unsigned W = 8 << w;
    always_comb begin
      for (int e = 0; e < VLEN / W; e++) begin
        negated[w][e*W+:W] = -prepared_e4.b[e*W+:W];
      end
    end
  end

  assign x = multiply_destination ? prepared_e4.old : prepared_e4.a;
  assign y = negate ? negated[prepared_e4.width] : prepared_e4.b;
  assign x_signed = prepared_e4.ctrl.vs2_signed;
  assign y_signed = prepared_e4.ctrl.vs1_signed;

  // Sign corrections per width, each in the upper half of its product field
  correction_t [WIDTHS-1:0] width_correction;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_correct
    localparam int unsigned W = 8 << w;
    localparam int unsigned PER_HALF = 64 / W;
    always_comb begin
      width_correction[w] = '0;
      for (int k = 0; k < HALVES; k++) begin
        for (int m = 0; m < PER_HALF; m++) begin
          logic [W-1:0] x_element;
          logic [W-1:0] y_element;
          logic         x_negative;
          logic         y_negative;
          x_element = x[64*k+W*m+:W];
          y_element = y[64*k+W*m+:W];
          x_negative = x_signed & x_element[W-1];
          y_negative = y_signed & y_element[W-1];
          if (x_negative) begin
            width_correction[w][k][0][2*W*m+W+:W] = ~y_element;
          end
          if (y_negative) begin
            width_correction[w][k][1][2*W*m+W+:W] = ~x_element;
          end
          width_correction[w][k][2][2*W*m+W+:2] = 2'(x_negative) + 2'(y_negative);
        end
      end
    end
  end

  // E4 also cuts the factors into the multiplier inputs, so that E5 holds the
  // multiplies alone. An unused block gets zero inputs.
  always_comb begin
    stage_e4.op = prepared_e4.ctrl.op;
    stage_e4.width = prepared_e4.width;
    stage_e4.vxrm = prepared_e4.vxrm;
    stage_e4.correction = width_correction[prepared_e4.width];
    stage_e4.z = '0;
    if (prepared_e4.ctrl.op inside {VI_MACC, VI_NMSAC, VI_MADD, VI_NMSUB}) begin
      stage_e4.z = multiply_destination ? prepared_e4.a : prepared_e4.old;
    end

    for (int k = 0; k < HALVES; k++) begin
      for (int i = 0; i < CHUNKS; i++) begin
        for (int j = 0; j < CHUNKS; j++) begin
          logic [CHUNK_W-1:0] x_operand;
          logic [CHUNK_W-1:0] y_operand;
          logic               used;
          x_operand = x[64*k+CHUNK_W*i+:CHUNK_W];
          y_operand = y[64*k+CHUNK_W*j+:CHUNK_W];
          case (prepared_e4.width)
            SEW_8: begin
              used = j == i || j == (i ^ 1);
              x_operand = CHUNK_W'(x[64*k+8*(2*i+int'(j != i))+:8]);
              y_operand = CHUNK_W'(y[64*k+8*(2*i+int'(j != i))+:8]);
            end
            SEW_16: used = j == i;
            SEW_32: used = i / 2 == j / 2;
            default: used = 1'b1;
          endcase
          stage_e4.x_block[k][i][j] = used ? x_operand : '0;
          stage_e4.y_block[k][i][j] = used ? y_operand : '0;
        end
      end
    end
  end

  // E5: chunk products, each left as a sum and a carry row. Both rows are
  // below 2^32 because their sum is, so no carry is lost at bit 32.
  always_comb begin
    stage_e5.op = stage_e5_q.op;
    stage_e5.width = stage_e5_q.width;
    stage_e5.vxrm = stage_e5_q.vxrm;
    stage_e5.correction = stage_e5_q.correction;
    stage_e5.z = stage_e5_q.z;
    for (int k = 0; k < HALVES; k++) begin
      for (int i = 0; i < CHUNKS; i++) begin
        for (int j = 0; j < CHUNKS; j++) begin
          block_t rows [CHUNK_W];
          block_t next [CHUNK_W];
          for (int r = 0; r < CHUNK_W; r++) begin
            rows[r] = BLOCK_W'(stage_e5_q.x_block[k][i][j] & {CHUNK_W{stage_e5_q.y_block[k][i][j][r]}})
                      << r;
          end
          for (int level = 0; level < ROW_LEVELS; level++) begin
            next = rows;
            for (int g = 0; g < ROW_GROUPS[level]; g++) begin
              next[2*g] = rows[3*g] ^ rows[3*g+1] ^ rows[3*g+2];
              next[2*g+1] = ((rows[3*g] & rows[3*g+1]) | (rows[3*g] & rows[3*g+2]) |
                             (rows[3*g+1] & rows[3*g+2])) << 1;
            end
            for (int r = 3 * ROW_GROUPS[level]; r < ROW_TERMS[level]; r++) begin
              next[r-ROW_GROUPS[level]] = rows[r];
            end
            rows = next;
          end
          stage_e5.block[k][i][j][0] = rows[0];
          stage_e5.block[k][i][j][1] = rows[1];
        end
      end
    end
  end

  // E6: carry-save reduction per width, each chunk product placed in its own
  // 2 x SEW field
  logic [WIDTHS-1:0][HALVES-1:0][FIELD_W-1:0] width_sum;
  logic [WIDTHS-1:0][HALVES-1:0][FIELD_W-1:0] width_carry;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_reduce
    localparam int unsigned W = 8 << w;
    localparam int unsigned PRODUCT_W = 2 * W;
    localparam int unsigned PER_HALF = 64 / W;

    logic [FIELD_W-1:0] field_start;
    always_comb begin
      field_start = '0;
      for (int m = 1; m < FIELD_W / PRODUCT_W; m++) begin
        field_start[m*PRODUCT_W] = 1'b1;
      end
    end

    always_comb begin
      for (int k = 0; k < HALVES; k++) begin
        logic [FIELD_W-1:0] work [NUM_TERMS];
        logic [FIELD_W-1:0] next [NUM_TERMS];

        for (int i = 0; i < CHUNKS; i++) begin
          for (int j = 0; j < CHUNKS; j++) begin
            int base;
            int offset;
            if (W == 8) begin
              base = 16 * (2 * i + int'(j != i));
              offset = 0;
            end else begin
              base = PRODUCT_W * (i / (W / CHUNK_W));
              offset = CHUNK_W * (i % (W / CHUNK_W) + j % (W / CHUNK_W));
            end
            for (int row = 0; row < 2; row++) begin
              work[2*(i*CHUNKS+j)+row] = '0;
              for (int b = 0; b < BLOCK_W; b++) begin
                if (offset + b < PRODUCT_W) begin
                  work[2*(i*CHUNKS+j)+row][base+offset+b] = stage_e6_q.block[k][i][j][row][b];
                end
              end
            end
          end
        end

        for (int c = 0; c < CORRECTIONS; c++) begin
          work[2*CHUNKS*CHUNKS+c] = stage_e6_q.correction[k][c];
        end
        work[NUM_TERMS-1] = '0;
        for (int m = 0; m < PER_HALF; m++) begin
          work[NUM_TERMS-1][PRODUCT_W*m+:W] = stage_e6_q.z[64*k+W*m+:W];
        end

        for (int level = 0; level < CSA_LEVELS; level++) begin
          next = work;
          for (int g = 0; g < LEVEL_GROUPS[level]; g++) begin
            next[2*g] = work[3*g] ^ work[3*g+1] ^ work[3*g+2];
            next[2*g+1] = ((work[3*g] & work[3*g+1]) | (work[3*g] & work[3*g+2]) |
                           (work[3*g+1] & work[3*g+2])) << 1;
            next[2*g+1] = next[2*g+1] & ~field_start;
          end
          for (int r = 3 * LEVEL_GROUPS[level]; r < LEVEL_TERMS[level]; r++) begin
            next[r-LEVEL_GROUPS[level]] = work[r];
          end
          work = next;
        end

        width_sum[w][k] = work[0];
        width_carry[w][k] = work[1];
      end
    end
  end

  always_comb begin
    stage_e6.op = stage_e6_q.op;
    stage_e6.width = stage_e6_q.width;
    stage_e6.vxrm = stage_e6_q.vxrm;
    stage_e6.partial_sum = width_sum[stage_e6_q.width];
    stage_e6.partial_carry = width_carry[stage_e6_q.width];
  end

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e5_q <= 1'b0;
      valid_e6_q <= 1'b0;
      valid_e7_q <= 1'b0;
    end else begin
      if (!issue_pipe.hold[ST_E5]) begin
        valid_e5_q <= leave_e4 & start_e4;
      end else if (issue_pipe.kill[ST_E5]) begin
        valid_e5_q <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E6]) begin
        valid_e6_q <= leave_e5 & valid_e5_q;
      end else if (issue_pipe.kill[ST_E6]) begin
        valid_e6_q <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E7]) begin
        valid_e7_q <= leave_e6 & valid_e6_q;
      end else if (issue_pipe.kill[ST_E7]) begin
        valid_e7_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!issue_pipe.hold[ST_E5] && leave_e4 && start_e4) begin
      stage_e5_q <= stage_e4;
    end
    if (!issue_pipe.hold[ST_E6] && leave_e5 && valid_e5_q) begin
      stage_e6_q <= stage_e5;
    end
    if (!issue_pipe.hold[ST_E7] && leave_e6 && valid_e6_q) begin
      stage_e7_q <= stage_e6;
    end
  end

  // E7: final add per product field, half select, vsmul rounding
  logic [WIDTHS-1:0][VLEN-1:0]         width_value;
  logic [WIDTHS-1:0][MAX_ELEMENTS-1:0] width_saturate;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_final
    localparam int unsigned W = 8 << w;
    localparam int unsigned PRODUCT_W = 2 * W;
    localparam int unsigned PER_HALF = 64 / W;

    always_comb begin
      width_value[w] = '0;
      width_saturate[w] = '0;
      for (int k = 0; k < HALVES; k++) begin
        for (int m = 0; m < PER_HALF; m++) begin
          logic [PRODUCT_W-1:0] full_product;
          logic [W-1:0]         value;
          logic                 guard;
          logic                 sticky;
          logic                 lsb;
          logic                 increment;
          logic                 overflow;
          full_product = stage_e7_q.partial_sum[k][PRODUCT_W*m+:PRODUCT_W] +
                    stage_e7_q.partial_carry[k][PRODUCT_W*m+:PRODUCT_W];

          // vsmul keeps full_product bits 2W-2 to W-1, rounded on the bits below
          lsb = full_product[W-1];
          guard = full_product[W-2];
          sticky = full_product[W-3:0] != '0;
          case (stage_e7_q.vxrm)
            VXRM_RNU: increment = guard;
            VXRM_RNE: increment = guard & (sticky | lsb);
            VXRM_RDN: increment = 1'b0;
            default: increment = !lsb & (guard | sticky);
          endcase
          overflow = full_product[PRODUCT_W-1] != full_product[PRODUCT_W-2];

          case (stage_e7_q.op)
            VI_MULH, VI_MULHU, VI_MULHSU: value = full_product[PRODUCT_W-1:W];
            VI_SMUL: value = overflow ? {1'b0, {(W - 1) {1'b1}}}
                                      : full_product[PRODUCT_W-2:W-1] + W'(increment);
            default: value = full_product[W-1:0];
          endcase
          width_value[w][64*k+W*m+:W] = value;
          width_saturate[w][k*PER_HALF+m] = stage_e7_q.op == VI_SMUL && overflow;
        end
      end
    end
  end

  assign product_value_e7 = width_value[stage_e7_q.width];
  assign product_saturate_e7 = width_saturate[stage_e7_q.width];

  logic unused_valid;
  assign unused_valid = valid_e7_q;

endmodule
