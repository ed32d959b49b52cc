// Vector integer lane, E4: operands brought to the operation width
//
// We pick the narrow source elements of a widening, narrowing or extending
// part by its section and extend them, and splat the scalar or immediate at
// the operation width. Every extension width has its own candidate, selected
// by SEW at the end, so no element lane depends on a shift by SEW.
module lod_vpu_int_prepare
  import lod_pkg::*;
  import lod_vpu_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the first bit of the section is needed past E4
  input  vpu_int_req_t  req,
  /* verilator lint_on UNUSEDSIGNAL */
  output vpu_int_e5_t   prepared
);

  localparam int unsigned WIDTHS = NUM_SEW;

  // Extension candidates: destination width 8 << d, factor 2^f
  logic [WIDTHS-1:0][WIDTHS-1:0][VLEN-1:0] vs2_extended;
  logic [WIDTHS-1:0][VLEN-1:0]             vs1_extended;
  logic [WIDTHS-1:0][1:0][VLEN-1:0]        scalar_splat;
  logic [WIDTHS-1:0][VLEN-1:0]             immediate_splat;
  logic                                    immediate_unsigned;

  assign immediate_unsigned = req.ctrl.op inside {VI_SLL, VI_SRL, VI_SRA, VI_SSRL, VI_SSRA,
                                                  VI_CLIPU, VI_CLIP};

  for (genvar d = 0; d < WIDTHS; d++) begin : g_width
    localparam int unsigned DEST_W = 8 << d;
    localparam int unsigned COUNT = VLEN / DEST_W;

    for (genvar f = 0; f < WIDTHS; f++) begin : g_factor
      if (f == 0 || f > d) begin : g_none
        assign vs2_extended[d][f] = req.vs2;
      end else begin : g_extend
        localparam int unsigned SOURCE_W = DEST_W >> f;
        logic [f-1:0] section;
        assign section = req.section[f-1:0];
        always_comb begin
          for (int i = 0; i < COUNT; i++) begin
            logic [SOURCE_W-1:0] element;
            element = req.vs2[(int'(section) * COUNT + i) * SOURCE_W+:SOURCE_W];
            vs2_extended[d][f][i*DEST_W+:DEST_W] =
              {{(DEST_W - SOURCE_W) {req.ctrl.vs2_signed & element[SOURCE_W-1]}}, element};
          end
        end
      end
    end

    // vs1 and the scalar only ever widen by two
    if (d == 0) begin : g_vs1_same
      assign vs1_extended[d] = req.vs1;
    end else begin : g_vs1_widen
      localparam int unsigned SOURCE_W = DEST_W / 2;
      always_comb begin
        for (int i = 0; i < COUNT; i++) begin
          logic [SOURCE_W-1:0] element;
          element = req.vs1[(int'(req.section[0]) * COUNT + i) * SOURCE_W+:SOURCE_W];
          vs1_extended[d][i*DEST_W+:DEST_W] =
            {{(DEST_W - SOURCE_W) {req.ctrl.vs1_signed & element[SOURCE_W-1]}}, element};
        end
      end
    end

    always_comb begin
      logic [DEST_W-1:0] same;
      logic [DEST_W-1:0] widened;
      logic [DEST_W-1:0] immediate;
      same = req.scalar[DEST_W-1:0];
      widened = same;
      if (d > 0) begin
        widened = DEST_W'(req.scalar[DEST_W/2-1:0]);
        if (req.ctrl.vs1_signed && req.scalar[DEST_W/2-1]) begin
          widened = widened | ({DEST_W{1'b1}} << (DEST_W / 2));
        end
      end
      immediate = DEST_W'(req.immediate);
      if (!immediate_unsigned && req.immediate[IMMEDIATE_W-1]) begin
        immediate = immediate | ({DEST_W{1'b1}} << IMMEDIATE_W);
      end
      scalar_splat[d][0] = {COUNT{same}};
      scalar_splat[d][1] = {COUNT{widened}};
      immediate_splat[d] = {COUNT{immediate}};
    end
  end

  // Selection by width
  always_comb begin
    logic                    double_width;
    logic [MAX_ELEMENTS-1:0] active;
    sew_e                    width;

    double_width = req.ctrl.widen | req.ctrl.narrow;
    width = double_width ? sew_e'(req.sew + 1'b1) : req.sew;

    prepared.ctrl = req.ctrl;
    prepared.sew = req.sew;
    prepared.width = width;
    prepared.part = req.part;
    prepared.half = req.section[0];
    prepared.vxrm = req.vxrm;
    prepared.old = req.old;
    prepared.v0 = req.mask;
    prepared.any_body = |req.body;

    // Adder and shifter controls, decoded here to keep them off the E5 adder
    prepared.reverse = req.ctrl.op == VI_RSUB;
    prepared.subtract = req.ctrl.op inside {VI_SUB, VI_RSUB, VI_SBC, VI_MSBC, VI_SSUBU, VI_SSUB,
                                            VI_ASUBU, VI_ASUB, VI_SEQ, VI_SNE, VI_SLTU, VI_SLT,
                                            VI_SLEU, VI_SLE, VI_SGTU, VI_SGT, VI_MINU, VI_MIN,
                                            VI_MAXU, VI_MAX};
    prepared.carry_v0 = req.ctrl.op == VI_ADC || (req.ctrl.op == VI_MADC && req.ctrl.masked);
    prepared.borrow_v0 = req.ctrl.op == VI_SBC || (req.ctrl.op == VI_MSBC && req.ctrl.masked);
    prepared.signed_average = req.ctrl.op inside {VI_AADD, VI_ASUB};
    prepared.arithmetic_shift = req.ctrl.op inside {VI_SRA, VI_SSRA, VI_CLIP};

    if (req.ctrl.widen && !req.ctrl.wide_source) begin
      prepared.a = vs2_extended[width][1];
    end else if (req.ctrl.op == VI_EXTEND) begin
      prepared.a = vs2_extended[width][req.ctrl.extend];
    end else begin
      prepared.a = req.vs2;
    end

    case (req.ctrl.source)
      SRC_SCALAR: prepared.b = scalar_splat[width][double_width];
      SRC_IMMEDIATE: prepared.b = immediate_splat[width];
      default: prepared.b = double_width ? vs1_extended[width] : req.vs1;
    endcase

    // Active elements, at the operation width
    active = req.body;
    if (req.ctrl.masked && !vpu_int_v0_operand(req.ctrl.op)) begin
      active = active & req.mask;
    end
    prepared.active = active;
    if (req.ctrl.narrow) begin
      prepared.active = '0;
      case (req.sew)
        SEW_8: prepared.active[7:0] = req.section[0] ? active[15:8] : active[7:0];
        SEW_16: prepared.active[3:0] = req.section[0] ? active[7:4] : active[3:0];
        default: prepared.active[1:0] = req.section[0] ? active[3:2] : active[1:0];
      endcase
    end
  end

endmodule
