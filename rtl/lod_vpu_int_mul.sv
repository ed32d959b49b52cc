// Vector integer multiplier of pipe V0: products of every SEW on one array
//
// Both 64-bit halves of a part are cut into 16-bit chunks, and 32 signed
// 17 x 17 multipliers form the chunk products in E5. A chunk carries its sign
// bit only when it is the top chunk of a signed element, so one array serves
// signed and unsigned forms, and at SEW 8 each multiplier takes one byte pair.
// E6 reduces the products and the accumulator in carry-save form, with the
// carries cut at the boundaries of the 2 x SEW products, and E7 adds, picks
// the low or high half and rounds and saturates vsmul.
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
  localparam int unsigned BLOCK_W = 2 * (CHUNK_W + 1);
  localparam int unsigned FIELD_W = 2 * 64;
  localparam int unsigned NUM_TERMS = CHUNKS * CHUNKS + 1;
  localparam int unsigned CSA_LEVELS = 6;

  // Terms left before each carry-save level, and the 3:2 groups it uses
  localparam int unsigned LEVEL_TERMS[CSA_LEVELS] = '{17, 12, 8, 6, 4, 3};
  localparam int unsigned LEVEL_GROUPS[CSA_LEVELS] = '{5, 4, 2, 2, 1, 1};

  typedef logic [BLOCK_W-1:0] block_t;

  typedef logic signed [CHUNK_W:0] operand_t;

  typedef struct packed {
    vpu_int_op_e                                       op;
    sew_e                                              width;
    vxrm_e                                             vxrm;
    logic [HALVES-1:0][CHUNKS-1:0][CHUNKS-1:0][CHUNK_W:0] x_block;
    logic [HALVES-1:0][CHUNKS-1:0][CHUNKS-1:0][CHUNK_W:0] y_block;
    logic [VLEN-1:0]                                   z;
  } mul_e5_t;

  typedef struct packed {
    vpu_int_op_e                                       op;
    sew_e                                              width;
    vxrm_e                                             vxrm;
    logic [HALVES-1:0][CHUNKS-1:0][CHUNKS-1:0][BLOCK_W-1:0] block;
    logic [VLEN-1:0]                                   z;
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

  // E4 also cuts the operands into the multiplier inputs, so that E5 holds the
  // 17 x 17 multiplies alone. An unused block gets zero operands.
  always_comb begin
    logic [VLEN-1:0] x;
    logic [VLEN-1:0] y;
    logic            x_signed;
    logic            y_signed;
    x = multiply_destination ? prepared_e4.old : prepared_e4.a;
    y = negate ? negated[prepared_e4.width] : prepared_e4.b;
    x_signed = prepared_e4.ctrl.vs2_signed;
    y_signed = prepared_e4.ctrl.vs1_signed;
    stage_e4.op = prepared_e4.ctrl.op;
    stage_e4.width = prepared_e4.width;
    stage_e4.vxrm = prepared_e4.vxrm;
    stage_e4.z = '0;
    if (prepared_e4.ctrl.op inside {VI_MACC, VI_NMSAC, VI_MADD, VI_NMSUB}) begin
      stage_e4.z = multiply_destination ? prepared_e4.a : prepared_e4.old;
    end

    for (int k = 0; k < HALVES; k++) begin
      for (int i = 0; i < CHUNKS; i++) begin
        for (int j = 0; j < CHUNKS; j++) begin
          logic [CHUNK_W-1:0] x_chunk;
          logic [CHUNK_W-1:0] y_chunk;
          logic [7:0]         x_byte;
          logic [7:0]         y_byte;
          logic               used;
          logic               x_top;
          logic               y_top;
          operand_t           x_operand;
          operand_t           y_operand;
          x_chunk = x[64*k+CHUNK_W*i+:CHUNK_W];
          y_chunk = y[64*k+CHUNK_W*j+:CHUNK_W];
          x_byte = x[64*k+8*(2*i+int'(j != i))+:8];
          y_byte = y[64*k+8*(2*i+int'(j != i))+:8];
          x_top = 1'b0;
          y_top = 1'b0;
          case (prepared_e4.width)
            SEW_8: used = j == i || j == (i ^ 1);
            SEW_16: begin
              used = j == i;
              x_top = 1'b1;
              y_top = 1'b1;
            end
            SEW_32: begin
              used = i / 2 == j / 2;
              x_top = i % 2 == 1;
              y_top = j % 2 == 1;
            end
            default: begin
              used = 1'b1;
              x_top = i == CHUNKS - 1;
              y_top = j == CHUNKS - 1;
            end
          endcase
          if (prepared_e4.width == SEW_8) begin
            x_operand = {{(CHUNK_W - 7) {x_signed & x_byte[7]}}, x_byte};
            y_operand = {{(CHUNK_W - 7) {y_signed & y_byte[7]}}, y_byte};
          end else begin
            x_operand = {x_signed & x_top & x_chunk[CHUNK_W-1], x_chunk};
            y_operand = {y_signed & y_top & y_chunk[CHUNK_W-1], y_chunk};
          end
          stage_e4.x_block[k][i][j] = used ? x_operand : '0;
          stage_e4.y_block[k][i][j] = used ? y_operand : '0;
        end
      end
    end
  end

  // E5: chunk products
  always_comb begin
    stage_e5.op = stage_e5_q.op;
    stage_e5.width = stage_e5_q.width;
    stage_e5.vxrm = stage_e5_q.vxrm;
    stage_e5.z = stage_e5_q.z;
    for (int k = 0; k < HALVES; k++) begin
      for (int i = 0; i < CHUNKS; i++) begin
        for (int j = 0; j < CHUNKS; j++) begin
          operand_t                  x_operand;
          operand_t                  y_operand;
          logic signed [BLOCK_W-1:0] block;
          x_operand = stage_e5_q.x_block[k][i][j];
          y_operand = stage_e5_q.y_block[k][i][j];
          block = x_operand * y_operand;
          stage_e5.block[k][i][j] = block;
        end
      end
    end
  end

  // E6: carry-save reduction per width, each chunk product sign-extended
  // within its own 2 x SEW field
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
            int     base;
            int     offset;
            block_t block;
            block = stage_e6_q.block[k][i][j];
            if (W == 8) begin
              base = 16 * (2 * i + int'(j != i));
              offset = 0;
            end else begin
              base = PRODUCT_W * (i / (W / CHUNK_W));
              offset = CHUNK_W * (i % (W / CHUNK_W) + j % (W / CHUNK_W));
            end
            work[i*CHUNKS+j] = '0;
            for (int b = 0; b < PRODUCT_W; b++) begin
              if (b >= offset) begin
                work[i*CHUNKS+j][base+b] = b - offset < BLOCK_W ? block[b-offset] : block[BLOCK_W-1];
              end
            end
          end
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
