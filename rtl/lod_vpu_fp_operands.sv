// E4 of a vector FP pipe: each element's operands are picked out of the part,
// the scalar is unboxed and single operands are widened exactly, and the
// vector operation becomes one scalar FMA request per lane. Lane k computes
// the element whose result lands in word k of the destination (a double
// element j in lane 2j, a narrowed one in lane 2 * half + j, a SEW 64 compare
// in lane 2 * part[0] + j, so that mask bit b comes from lane b % 4). The
// estimates are computed here in full and written into the side record.
module lod_vpu_fp_operands
  import lod_pkg::*;
  import lod_vpu_fp_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The divide field belongs to the divider
  input  vfp_req_t               request_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output fp_req_t [LANES-1:0]    lane_request_e4,
  output vfp_side_t              side_e4
);

  localparam logic [63:0] BOX = 64'hffff_ffff_0000_0000;
  localparam logic [2:0] RM_RTZ = 3'b001;

  vfp_uop_t uop;
  logic     sew64;
  logic     sew16;
  logic     same;
  logic     narrow;
  logic     estimate;
  logic     lane_op;
  logic     convert;
  logic     float_source;

  assign uop = request_e4.uop;
  assign sew64 = request_e4.sew == VFP_SEW64;
  assign sew16 = request_e4.sew == VFP_SEW16;
  assign same = uop.shape == VFP_SAME;
  assign narrow = uop.shape == VFP_NARROW;
  assign estimate = (uop.op == VFP_REC7) | (uop.op == VFP_RSQRT7);
  assign lane_op = ~estimate & ~uop.divide;
  assign convert = (uop.op == VFP_CVT_XU_F) | (uop.op == VFP_CVT_X_F) | (uop.op == VFP_CVT_F_XU)
                   | (uop.op == VFP_CVT_F_X) | (uop.op == VFP_CVT_F_F);
  assign float_source = (uop.op == VFP_CVT_XU_F) | (uop.op == VFP_CVT_X_F);

  // Elements of the part, which of them are active, and the lanes they use
  logic             compare;
  logic             paired;
  logic             pair_half;
  logic             quad;
  logic [LANES-1:0] in_part;
  logic [LANES-1:0] active;
  logic [LANES-1:0] lane_active;

  assign compare = (uop.op == VFP_EQ) | (uop.op == VFP_NE) | (uop.op == VFP_LT) | (uop.op == VFP_LE)
                   | (uop.op == VFP_GT) | (uop.op == VFP_GE);
  assign quad = (same & ~sew64) | sew16;
  assign paired = (narrow & ~sew16) | (compare & sew64);
  assign pair_half = narrow ? request_e4.half : request_e4.part[0];
  assign in_part = quad ? 4'b1111 : 4'b0011;

  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      active[j] = in_part[j] & request_e4.body[j]
                  & (~uop.masked | request_e4.mask[j] | (uop.op == VFP_MERGE));
    end
    for (int k = 0; k < LANES; k++) begin
      if (quad) begin
        lane_active[k] = active[k];
      end else if (paired) begin
        lane_active[k] = (k / 2 == int'(pair_half)) & active[k%2];
      end else begin
        lane_active[k] = (k % 2 == 0) & active[k/2];
      end
    end
  end

  // Element operands
  logic [31:0]            scalar_single;
  logic [LANES-1:0][31:0] vs2_single;
  logic [LANES-1:0][31:0] vs1_single;
  logic [LANES-1:0][31:0] old_single;
  logic [1:0][63:0]       vs2_double;
  logic [1:0][63:0]       vs1_double;
  logic [1:0][63:0]       old_double;
  logic [1:0][63:0]       vs2_widened;
  logic [1:0][63:0]       op1_widened;

  assign scalar_single = unbox_single(request_e4.scalar);

  // Widening parts read the narrow sources from one half of the register
  always_comb begin
    for (int j = 0; j < LANES; j++) begin
      logic [1:0] index;
      index = same ? 2'(j) : {request_e4.half, j[0]};
      vs2_single[j] = request_e4.vs2[32*index+:32];
      vs1_single[j] = uop.scalar ? scalar_single : request_e4.vs1[32*index+:32];
      old_single[j] = request_e4.old[32*j+:32];
    end
    for (int j = 0; j < 2; j++) begin
      vs2_double[j] = request_e4.vs2[64*j+:64];
      vs1_double[j] = uop.scalar ? request_e4.scalar : request_e4.vs1[64*j+:64];
      old_double[j] = request_e4.old[64*j+:64];
    end
  end

  // Every single element is widened before the half is chosen, so that the
  // half and scalar selects sit after the normalize shift instead of before it
  logic [LANES-1:0][63:0] vs2_widened_all;
  logic [LANES-1:0][63:0] vs1_widened_all;
  logic [63:0]            scalar_widened;

  for (genvar j = 0; j < LANES; j++) begin : g_widen
    lod_vpu_fp_widen u_widen_vs2 (
      .single (request_e4.vs2[32*j+:32]),
      .double (vs2_widened_all[j])
    );

    lod_vpu_fp_widen u_widen_vs1 (
      .single (request_e4.vs1[32*j+:32]),
      .double (vs1_widened_all[j])
    );
  end

  lod_vpu_fp_widen u_widen_scalar (
    .single (scalar_single),
    .double (scalar_widened)
  );

  always_comb begin
    for (int j = 0; j < 2; j++) begin
      vs2_widened[j] = vs2_widened_all[{request_e4.half, j[0]}];
      op1_widened[j] = uop.scalar ? scalar_widened : vs1_widened_all[{request_e4.half, j[0]}];
    end
  end

  // 16-bit integer sources of a widening conversion at SEW 16, from one half
  logic [LANES-1:0][31:0] vs2_half;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [15:0] value;
      value = request_e4.vs2[16*(4*int'(request_e4.half)+k)+:16];
      vs2_half[k] = (uop.op == VFP_CVT_F_X) ? {{16{value[15]}}, value} : {16'h0, value};
    end
  end

  // Estimates at both widths
  logic [LANES-1:0][31:0] single_estimate;
  logic [LANES-1:0][4:0]  single_estimate_flags;
  logic [1:0][63:0]       double_estimate;
  logic [1:0][4:0]        double_estimate_flags;

  for (genvar j = 0; j < LANES; j++) begin : g_single_estimate
    lod_vpu_fp_estimate #(
      .EXP_W  (8),
      .FRAC_W (23)
    ) u_estimate (
      .value  (vs2_single[j]),
      .root   (uop.op == VFP_RSQRT7),
      .rm     (request_e4.frm),
      .result (single_estimate[j]),
      .flags  (single_estimate_flags[j])
    );
  end

  for (genvar j = 0; j < 2; j++) begin : g_double_estimate
    lod_vpu_fp_estimate #(
      .EXP_W  (11),
      .FRAC_W (52)
    ) u_estimate (
      .value  (vs2_double[j]),
      .root   (uop.op == VFP_RSQRT7),
      .rm     (request_e4.frm),
      .result (double_estimate[j]),
      .flags  (double_estimate_flags[j])
    );
  end

  // Lane requests
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      int unsigned j;
      logic [63:0] x2;
      logic [63:0] x1;
      logic [63:0] xd;
      logic [63:0] source;
      logic [63:0] pick;
      fp_req_t     lane;

      if (quad) j = k;
      else if (paired) j = k % 2;
      else j = k / 2;

      if (quad) begin
        x2 = BOX | 64'(vs2_single[j]);
        x1 = BOX | 64'(vs1_single[j]);
        xd = BOX | 64'(old_single[j]);
      end else begin
        x2 = (uop.shape == VFP_WIDE) ? vs2_widened[j[0]] : vs2_double[j[0]];
        x1 = same ? vs1_double[j[0]] : op1_widened[j[0]];
        xd = old_double[j[0]];
      end

      // Conversions read vs2 at its own width; a 16-bit integer is extended
      // to the 32 bits that the lane converts from
      case (uop.shape)
        VFP_SAME:   source = x2;
        VFP_NARROW: source = sew16 ? (BOX | 64'(request_e4.vs2[32*k+:32])) : vs2_double[j[0]];
        default:    source = BOX | 64'(vs2_single[j]);
      endcase
      if (sew16 && (uop.shape == VFP_WIDE)) begin
        source = 64'(vs2_half[k]);
      end

      pick = request_e4.mask[j] ? x1 : x2;

      lane = '0;
      lane.valid = request_e4.valid & uop.valid & lane_active[k] & lane_op;
      lane.uop.valid = 1'b1;
      lane.uop.unit = UNIT_FPU;
      lane.uop.fp.fmt = quad ? FMT_S : FMT_D;
      lane.uop.fp.src_fmt = lane.uop.fp.fmt;
      lane.rm = (uop.rtz | uop.rod) ? RM_RTZ : request_e4.frm;
      lane.a = x2;
      lane.b = x1;

      case (uop.op)
        VFP_ADD:  lane.uop.op = OP_W'(FP_ADD);
        VFP_SUB:  lane.uop.op = OP_W'(FP_SUB);
        VFP_RSUB: begin
          lane.uop.op = OP_W'(FP_SUB);
          lane.a = x1;
          lane.b = x2;
        end
        VFP_MUL:  lane.uop.op = OP_W'(FP_MUL);
        VFP_MACC, VFP_NMACC, VFP_MSAC, VFP_NMSAC, VFP_MADD, VFP_NMADD, VFP_MSUB, VFP_NMSUB: begin
          case (uop.op)
            VFP_MACC, VFP_MADD:   lane.uop.op = OP_W'(FP_MADD);
            VFP_NMACC, VFP_NMADD: lane.uop.op = OP_W'(FP_NMADD);
            VFP_MSAC, VFP_MSUB:   lane.uop.op = OP_W'(FP_MSUB);
            default:              lane.uop.op = OP_W'(FP_NMSUB);
          endcase
          lane.a = x1;
          if ((uop.op == VFP_MACC) | (uop.op == VFP_NMACC) | (uop.op == VFP_MSAC)
              | (uop.op == VFP_NMSAC)) begin
            lane.b = x2;
            lane.c = xd;
          end else begin
            lane.b = xd;
            lane.c = x2;
          end
        end
        VFP_MIN:   lane.uop.op = OP_W'(FP_MIN);
        VFP_MAX:   lane.uop.op = OP_W'(FP_MAX);
        VFP_SGNJ:  lane.uop.op = OP_W'(FP_SGNJ);
        VFP_SGNJN: lane.uop.op = OP_W'(FP_SGNJN);
        VFP_SGNJX: lane.uop.op = OP_W'(FP_SGNJX);
        VFP_EQ, VFP_NE: lane.uop.op = OP_W'(FP_EQ);
        VFP_LT:    lane.uop.op = OP_W'(FP_LT);
        VFP_LE:    lane.uop.op = OP_W'(FP_LE);
        VFP_GT, VFP_GE: begin
          lane.uop.op = (uop.op == VFP_GT) ? OP_W'(FP_LT) : OP_W'(FP_LE);
          lane.a = x1;
          lane.b = x2;
        end
        VFP_CLASS: lane.uop.op = OP_W'(FP_CLASS);
        VFP_MERGE: begin
          lane.uop.op = OP_W'(FP_SGNJ);
          lane.a = pick;
          lane.b = pick;
        end
        VFP_MOVE: begin
          lane.uop.op = OP_W'(FP_SGNJ);
          lane.a = x1;
          lane.b = x1;
        end
        default: begin
          lane.uop.op = float_source ? OP_W'(FP_CVT_IF)
                      : (uop.op == VFP_CVT_F_F) ? OP_W'(FP_CVT_FF) : OP_W'(FP_CVT_FI);
          lane.a = source;
        end
      endcase

      // Conversion formats: the float side decides, the integer side is 32
      // or 64 bits by the shape
      if (convert & ~same) begin
        lane.uop.fp.int_unsigned = (uop.op == VFP_CVT_XU_F) | (uop.op == VFP_CVT_F_XU);
        lane.uop.fp.int_long = (uop.shape == VFP_WIDE) == float_source;
        if (float_source) begin
          lane.uop.fp.fmt = narrow ? FMT_D : FMT_S;
        end else begin
          lane.uop.fp.fmt = narrow ? FMT_S : FMT_D;
        end
        lane.uop.fp.src_fmt = narrow ? FMT_D : FMT_S;
        if (sew16) begin
          lane.uop.fp.fmt = FMT_S;
        end
      end else if (convert) begin
        lane.uop.fp.int_unsigned = (uop.op == VFP_CVT_XU_F) | (uop.op == VFP_CVT_F_XU);
        lane.uop.fp.int_long = sew64;
      end

      lane_request_e4[k] = lane;
    end
  end

  // Side record: old destination with the estimates, placement for E7
  always_comb begin
    side_e4 = '0;
    side_e4.write = |(request_e4.body & in_part);
    side_e4.base = request_e4.old;
    side_e4.invert = uop.op == VFP_NE;
    side_e4.rod = uop.rod;
    side_e4.half = request_e4.half;
    side_e4.int_signed = uop.op == VFP_CVT_X_F;
    side_e4.mask_group = sew64 ? {1'b0, request_e4.part[PART_W-1:1]} : request_e4.part;

    if (compare) side_e4.place = PLACE_MASK;
    else if (sew16 && narrow) side_e4.place = PLACE_HALF;
    else if (quad || narrow) side_e4.place = PLACE_WORD;
    else side_e4.place = PLACE_DOUBLE;

    side_e4.take = lane_active & {LANES{lane_op}};

    if (estimate) begin
      for (int j = 0; j < LANES; j++) begin
        if (active[j] && !sew64) begin
          side_e4.base[32*j+:32] = single_estimate[j];
          side_e4.flags = side_e4.flags | single_estimate_flags[j];
        end
      end
      for (int j = 0; j < 2; j++) begin
        if (active[j] && sew64) begin
          side_e4.base[64*j+:64] = double_estimate[j];
          side_e4.flags = side_e4.flags | double_estimate_flags[j];
        end
      end
    end
  end

endmodule
