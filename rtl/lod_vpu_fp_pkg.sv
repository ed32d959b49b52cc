// Vector FP lanes: operation encoding, part request and result, RVV decode
package lod_vpu_fp_pkg;

  localparam int unsigned LANES = 4;
  localparam int unsigned PART_W = 3;

  typedef enum logic [5:0] {
    VFP_ADD      = 6'd0,
    VFP_SUB      = 6'd1,
    VFP_RSUB     = 6'd2,
    VFP_MUL      = 6'd3,
    VFP_MACC     = 6'd4,
    VFP_NMACC    = 6'd5,
    VFP_MSAC     = 6'd6,
    VFP_NMSAC    = 6'd7,
    VFP_MADD     = 6'd8,
    VFP_NMADD    = 6'd9,
    VFP_MSUB     = 6'd10,
    VFP_NMSUB    = 6'd11,
    VFP_MIN      = 6'd12,
    VFP_MAX      = 6'd13,
    VFP_SGNJ     = 6'd14,
    VFP_SGNJN    = 6'd15,
    VFP_SGNJX    = 6'd16,
    VFP_EQ       = 6'd17,
    VFP_NE       = 6'd18,
    VFP_LT       = 6'd19,
    VFP_LE       = 6'd20,
    VFP_GT       = 6'd21,
    VFP_GE       = 6'd22,
    VFP_CLASS    = 6'd23,
    VFP_CVT_XU_F = 6'd24,
    VFP_CVT_X_F  = 6'd25,
    VFP_CVT_F_XU = 6'd26,
    VFP_CVT_F_X  = 6'd27,
    VFP_CVT_F_F  = 6'd28,
    VFP_MERGE    = 6'd29,
    VFP_MOVE     = 6'd30,
    VFP_REC7     = 6'd31,
    VFP_RSQRT7   = 6'd32,
    VFP_DIV      = 6'd33,
    VFP_RDIV     = 6'd34,
    VFP_SQRT     = 6'd35
  } vfp_op_e;

  typedef enum logic [1:0] {
    VFP_SAME   = 2'd0,
    VFP_WIDE   = 2'd1,
    VFP_WIDE_W = 2'd2,
    VFP_NARROW = 2'd3
  } vfp_shape_e;

  // SEW 16 only for the conversions between 16-bit integers and single
  typedef enum logic [1:0] {
    VFP_SEW32 = 2'd0,
    VFP_SEW64 = 2'd1,
    VFP_SEW16 = 2'd2
  } vfp_sew_e;

  typedef struct packed {
    logic       valid;
    vfp_op_e    op;
    vfp_shape_e shape;
    logic       scalar;
    logic       rtz;
    logic       rod;
    logic       masked;
    logic       divide;
  } vfp_uop_t;

  typedef struct packed {
    logic                  valid;
    vfp_uop_t              uop;
    vfp_sew_e              sew;
    logic [PART_W-1:0]     part;
    logic                  half;
    logic [2:0]            frm;
    logic [lod_pkg::VLEN-1:0]       vs2;
    logic [lod_pkg::VLEN-1:0]       vs1;
    logic [63:0]           scalar;
    logic [lod_pkg::VLEN-1:0]       old;
    logic [LANES-1:0]      mask;
    logic [LANES-1:0]      body;
  } vfp_req_t;

  typedef struct packed {
    logic            valid;
    logic            write;
    logic [lod_pkg::VLEN-1:0] data;
    logic [4:0]      flags;
  } vfp_result_t;

  // Where the lane results go: lane k into word k, a double from lane k into
  // words k and k + 1, compare bits into the mask, or a 16-bit integer from
  // lane k into halfword 4 * half + k
  typedef enum logic [1:0] {
    PLACE_WORD   = 2'd0,
    PLACE_DOUBLE = 2'd1,
    PLACE_MASK   = 2'd2,
    PLACE_HALF   = 2'd3
  } vfp_place_e;

  // Part record beside the lanes from E4 to E7: the old destination with the
  // estimate results already in place, and what E7 needs to merge the lanes
  typedef struct packed {
    logic             write;
    logic [lod_pkg::VLEN-1:0]  base;
    logic [LANES-1:0] take;
    logic [4:0]       flags;
    vfp_place_e       place;
    logic [PART_W-1:0] mask_group;
    logic              half;
    logic              int_signed;
    logic             invert;
    logic             rod;
  } vfp_side_t;

  // RVV major fields
  localparam logic [2:0] FUNCT3_OPFVV = 3'b001;
  localparam logic [2:0] FUNCT3_OPFVF = 3'b101;

  localparam logic [31:0] SINGLE_QNAN = 32'h7fc0_0000;

  // Single operand from an f register: not NaN-boxed reads as the canonical NaN
  function automatic logic [31:0] unbox_single(logic [63:0] value);
    return (&value[63:32]) ? value[31:0] : SINGLE_QNAN;
  endfunction

  function automatic vfp_uop_t vfp_uop(vfp_op_e op, vfp_shape_e shape, logic scalar, logic vm);
    vfp_uop_t uop;
    uop.valid = 1'b1;
    uop.op = op;
    uop.shape = shape;
    uop.scalar = scalar;
    uop.rtz = 1'b0;
    uop.rod = 1'b0;
    uop.masked = ~vm;
    uop.divide = (op == VFP_DIV) | (op == VFP_RDIV) | (op == VFP_SQRT);
    return uop;
  endfunction

  // Conversions under VFUNARY0, selected by vs1
  function automatic vfp_uop_t vfp_decode_convert(logic [4:0] vs1, logic vm);
    vfp_uop_t   uop;
    vfp_op_e    op;
    vfp_shape_e shape;
    logic       known;

    known = 1'b1;
    case (vs1[4:3])
      2'b00:   shape = VFP_SAME;
      2'b01:   shape = VFP_WIDE;
      2'b10:   shape = VFP_NARROW;
      default: shape = VFP_SAME;
    endcase
    case (vs1[2:0])
      3'b000, 3'b110: op = VFP_CVT_XU_F;
      3'b001, 3'b111: op = VFP_CVT_X_F;
      3'b010:         op = VFP_CVT_F_XU;
      3'b011:         op = VFP_CVT_F_X;
      default:        op = VFP_CVT_F_F;
    endcase

    // f.f exists only widening and narrowing, rod only narrowing
    if (vs1[4:3] == 2'b11) known = 1'b0;
    if ((vs1[2:0] == 3'b100) && (shape == VFP_SAME)) known = 1'b0;
    if ((vs1[2:0] == 3'b101) && (shape != VFP_NARROW)) known = 1'b0;

    uop = vfp_uop(op, shape, 1'b0, vm);
    uop.rtz = vs1[2:1] == 2'b11;
    uop.rod = vs1[2:0] == 3'b101;
    uop.valid = known;
    return uop;
  endfunction

  // Decode of one OPFVV or OPFVF instruction; valid is low for anything the
  // lanes do not execute (reductions, moves between f and vector registers,
  // slides and reserved encodings)
  function automatic vfp_uop_t vfp_decode(logic [5:0] funct6, logic [2:0] funct3, logic [4:0] vs1,
                                          logic vm);
    vfp_uop_t uop;
    logic     vf;
    logic     vv;

    vf = funct3 == FUNCT3_OPFVF;
    vv = funct3 == FUNCT3_OPFVV;
    uop = '0;

    if (vv | vf) begin
      case (funct6)
        6'b000000: uop = vfp_uop(VFP_ADD, VFP_SAME, vf, vm);
        6'b000010: uop = vfp_uop(VFP_SUB, VFP_SAME, vf, vm);
        6'b000100: uop = vfp_uop(VFP_MIN, VFP_SAME, vf, vm);
        6'b000110: uop = vfp_uop(VFP_MAX, VFP_SAME, vf, vm);
        6'b001000: uop = vfp_uop(VFP_SGNJ, VFP_SAME, vf, vm);
        6'b001001: uop = vfp_uop(VFP_SGNJN, VFP_SAME, vf, vm);
        6'b001010: uop = vfp_uop(VFP_SGNJX, VFP_SAME, vf, vm);
        6'b010010: if (vv) uop = vfp_decode_convert(vs1, vm);
        6'b010011: begin
          if (vv) begin
            case (vs1)
              5'b00000: uop = vfp_uop(VFP_SQRT, VFP_SAME, 1'b0, vm);
              5'b00100: uop = vfp_uop(VFP_RSQRT7, VFP_SAME, 1'b0, vm);
              5'b00101: uop = vfp_uop(VFP_REC7, VFP_SAME, 1'b0, vm);
              5'b10000: uop = vfp_uop(VFP_CLASS, VFP_SAME, 1'b0, vm);
              default:  uop = '0;
            endcase
          end
        end
        6'b010111: begin
          if (vf) uop = vfp_uop(vm ? VFP_MOVE : VFP_MERGE, VFP_SAME, 1'b1, vm);
        end
        6'b011000: uop = vfp_uop(VFP_EQ, VFP_SAME, vf, vm);
        6'b011001: uop = vfp_uop(VFP_LE, VFP_SAME, vf, vm);
        6'b011011: uop = vfp_uop(VFP_LT, VFP_SAME, vf, vm);
        6'b011100: uop = vfp_uop(VFP_NE, VFP_SAME, vf, vm);
        6'b011101: if (vf) uop = vfp_uop(VFP_GT, VFP_SAME, 1'b1, vm);
        6'b011111: if (vf) uop = vfp_uop(VFP_GE, VFP_SAME, 1'b1, vm);
        6'b100000: uop = vfp_uop(VFP_DIV, VFP_SAME, vf, vm);
        6'b100001: if (vf) uop = vfp_uop(VFP_RDIV, VFP_SAME, 1'b1, vm);
        6'b100100: uop = vfp_uop(VFP_MUL, VFP_SAME, vf, vm);
        6'b100111: if (vf) uop = vfp_uop(VFP_RSUB, VFP_SAME, 1'b1, vm);
        6'b101000: uop = vfp_uop(VFP_MADD, VFP_SAME, vf, vm);
        6'b101001: uop = vfp_uop(VFP_NMADD, VFP_SAME, vf, vm);
        6'b101010: uop = vfp_uop(VFP_MSUB, VFP_SAME, vf, vm);
        6'b101011: uop = vfp_uop(VFP_NMSUB, VFP_SAME, vf, vm);
        6'b101100: uop = vfp_uop(VFP_MACC, VFP_SAME, vf, vm);
        6'b101101: uop = vfp_uop(VFP_NMACC, VFP_SAME, vf, vm);
        6'b101110: uop = vfp_uop(VFP_MSAC, VFP_SAME, vf, vm);
        6'b101111: uop = vfp_uop(VFP_NMSAC, VFP_SAME, vf, vm);
        6'b110000: uop = vfp_uop(VFP_ADD, VFP_WIDE, vf, vm);
        6'b110010: uop = vfp_uop(VFP_SUB, VFP_WIDE, vf, vm);
        6'b110100: uop = vfp_uop(VFP_ADD, VFP_WIDE_W, vf, vm);
        6'b110110: uop = vfp_uop(VFP_SUB, VFP_WIDE_W, vf, vm);
        6'b111000: uop = vfp_uop(VFP_MUL, VFP_WIDE, vf, vm);
        6'b111100: uop = vfp_uop(VFP_MACC, VFP_WIDE, vf, vm);
        6'b111101: uop = vfp_uop(VFP_NMACC, VFP_WIDE, vf, vm);
        6'b111110: uop = vfp_uop(VFP_MSAC, VFP_WIDE, vf, vm);
        6'b111111: uop = vfp_uop(VFP_NMSAC, VFP_WIDE, vf, vm);
        default:   uop = '0;
      endcase
    end

    // vfmerge needs vm = 0 and vfmv.v.f needs vs2 = v0, which the caller checks
    return uop;
  endfunction

endpackage
