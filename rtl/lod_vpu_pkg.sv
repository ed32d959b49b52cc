// Vector unit: lane operation encoding, lane requests and results, RVV decode
package lod_vpu_pkg;

  localparam int unsigned NUM_SEW = 4;
  localparam int unsigned PART_W = 3;
  localparam int unsigned SECTION_W = 3;
  localparam int unsigned IMMEDIATE_W = 5;
  localparam int unsigned MAX_ELEMENTS = lod_pkg::VLEN / 8;

  typedef lod_pkg::vsew_e sew_e;

  // Fixed-point rounding modes (vxrm)
  typedef enum logic [1:0] {
    VXRM_RNU = 2'd0,
    VXRM_RNE = 2'd1,
    VXRM_RDN = 2'd2,
    VXRM_ROD = 2'd3
  } vxrm_e;

  // RVV funct3 categories
  localparam logic [2:0] OPIVV = 3'b000;
  localparam logic [2:0] OPMVV = 3'b010;
  localparam logic [2:0] OPIVI = 3'b011;
  localparam logic [2:0] OPIVX = 3'b100;
  localparam logic [2:0] OPMVX = 3'b110;

  typedef enum logic [5:0] {
    VI_ADD    = 6'd0,
    VI_SUB    = 6'd1,
    VI_RSUB   = 6'd2,
    VI_ADC    = 6'd3,
    VI_SBC    = 6'd4,
    VI_MADC   = 6'd5,
    VI_MSBC   = 6'd6,
    VI_AND    = 6'd7,
    VI_OR     = 6'd8,
    VI_XOR    = 6'd9,
    VI_SLL    = 6'd10,
    VI_SRL    = 6'd11,
    VI_SRA    = 6'd12,
    VI_SEQ    = 6'd13,
    VI_SNE    = 6'd14,
    VI_SLTU   = 6'd15,
    VI_SLT    = 6'd16,
    VI_SLEU   = 6'd17,
    VI_SLE    = 6'd18,
    VI_SGTU   = 6'd19,
    VI_SGT    = 6'd20,
    VI_MINU   = 6'd21,
    VI_MIN    = 6'd22,
    VI_MAXU   = 6'd23,
    VI_MAX    = 6'd24,
    VI_MERGE  = 6'd25,
    VI_MOVE   = 6'd26,
    VI_EXTEND = 6'd27,
    VI_SADDU  = 6'd28,
    VI_SADD   = 6'd29,
    VI_SSUBU  = 6'd30,
    VI_SSUB   = 6'd31,
    VI_AADDU  = 6'd32,
    VI_AADD   = 6'd33,
    VI_ASUBU  = 6'd34,
    VI_ASUB   = 6'd35,
    VI_SSRL   = 6'd36,
    VI_SSRA   = 6'd37,
    VI_CLIPU  = 6'd38,
    VI_CLIP   = 6'd39,
    VI_MUL    = 6'd40,
    VI_MULH   = 6'd41,
    VI_MULHU  = 6'd42,
    VI_MULHSU = 6'd43,
    VI_MACC   = 6'd44,
    VI_NMSAC  = 6'd45,
    VI_MADD   = 6'd46,
    VI_NMSUB  = 6'd47,
    VI_SMUL   = 6'd48,
    VI_DIVU   = 6'd49,
    VI_DIV    = 6'd50,
    VI_REMU   = 6'd51,
    VI_REM    = 6'd52
  } vpu_int_op_e;

  typedef enum logic [1:0] {
    SRC_VECTOR    = 2'd0,
    SRC_SCALAR    = 2'd1,
    SRC_IMMEDIATE = 2'd2
  } vpu_source_e;

  typedef struct packed {
    logic         legal;
    vpu_int_op_e  op;
    vpu_source_e  source;
    logic         masked;
    logic         widen;
    logic         wide_source;
    logic         narrow;
    logic         vs2_signed;
    logic         vs1_signed;
    logic [1:0]   extend;
    logic         mask_result;
    logic         needs_v0;
    logic         divide;
  } vpu_int_ctrl_t;

  typedef struct packed {
    logic                       valid;
    vpu_int_ctrl_t              ctrl;
    sew_e                       sew;
    logic [PART_W-1:0]          part;
    logic [SECTION_W-1:0]       section;
    logic [lod_pkg::VLEN-1:0]            vs2;
    logic [lod_pkg::VLEN-1:0]            vs1;
    logic [lod_pkg::ELEN-1:0]            scalar;
    logic [IMMEDIATE_W-1:0]     immediate;
    logic [lod_pkg::VLEN-1:0]            old;
    logic [MAX_ELEMENTS-1:0]    mask;
    logic [MAX_ELEMENTS-1:0]    body;
    vxrm_e                      vxrm;
  } vpu_int_req_t;

  typedef struct packed {
    logic             valid;
    logic             write;
    logic [lod_pkg::VLEN-1:0]  data;
    logic             vxsat;
  } vpu_int_result_t;

  // Stage registers of a lane: operands at the operation width after E4, one
  // value per element after E5 and E6
  typedef struct packed {
    vpu_int_ctrl_t            ctrl;
    sew_e                     sew;
    sew_e                     width;
    logic [PART_W-1:0]        part;
    logic                     half;
    vxrm_e                    vxrm;
    logic [lod_pkg::VLEN-1:0]          a;
    logic [lod_pkg::VLEN-1:0]          b;
    logic [lod_pkg::VLEN-1:0]          old;
    logic [MAX_ELEMENTS-1:0]  active;
    logic [MAX_ELEMENTS-1:0]  v0;
    logic                     any_body;
    logic                     subtract;
    logic                     reverse;
    logic                     carry_v0;
    logic                     borrow_v0;
    logic                     signed_average;
    logic                     arithmetic_shift;
  } vpu_int_e5_t;

  typedef struct packed {
    vpu_int_ctrl_t            ctrl;
    sew_e                     sew;
    sew_e                     width;
    logic [PART_W-1:0]        part;
    logic                     half;
    logic [lod_pkg::VLEN-1:0]          old;
    logic [MAX_ELEMENTS-1:0]  active;
    logic                     any_body;
    logic [lod_pkg::VLEN-1:0]          value;
    logic [MAX_ELEMENTS-1:0]  increment;
    logic [MAX_ELEMENTS-1:0]  flag;
    logic [MAX_ELEMENTS-1:0]  saturate;
  } vpu_int_e6_t;

  // Operations whose v0 bit is an operand rather than a mask
  function automatic logic vpu_int_v0_operand(vpu_int_op_e op);
    return op inside {VI_ADC, VI_SBC, VI_MADC, VI_MSBC, VI_MERGE};
  endfunction

  // Lane control from the RVV fields of an OP-V instruction
  function automatic vpu_int_ctrl_t vpu_int_decode(logic [5:0] funct6, logic [2:0] funct3,
                                                   logic [4:0] vs1_field, logic vm);
    vpu_int_ctrl_t ctrl;
    logic          vector;
    logic          scalar;
    logic          immediate;
    logic          opi;
    logic          opm;

    ctrl = '0;
    ctrl.legal = 1'b1;
    ctrl.masked = !vm;
    opi = funct3 inside {OPIVV, OPIVX, OPIVI};
    opm = funct3 inside {OPMVV, OPMVX};
    vector = funct3 inside {OPIVV, OPMVV};
    scalar = funct3 inside {OPIVX, OPMVX};
    immediate = funct3 == OPIVI;
    ctrl.source = vector ? SRC_VECTOR : (scalar ? SRC_SCALAR : SRC_IMMEDIATE);

    // Integer operations (OPIVV, OPIVX, OPIVI)
    if (opi) begin
      case (funct6)
        6'b000000: ctrl.op = VI_ADD;
        6'b000010: begin
          ctrl.op = VI_SUB;
          ctrl.legal = !immediate;
        end
        6'b000011: begin
          ctrl.op = VI_RSUB;
          ctrl.legal = !vector;
        end
        6'b000100: begin
          ctrl.op = VI_MINU;
          ctrl.legal = !immediate;
        end
        6'b000101: begin
          ctrl.op = VI_MIN;
          ctrl.legal = !immediate;
        end
        6'b000110: begin
          ctrl.op = VI_MAXU;
          ctrl.legal = !immediate;
        end
        6'b000111: begin
          ctrl.op = VI_MAX;
          ctrl.legal = !immediate;
        end
        6'b001001: ctrl.op = VI_AND;
        6'b001010: ctrl.op = VI_OR;
        6'b001011: ctrl.op = VI_XOR;
        6'b010000: begin
          ctrl.op = VI_ADC;
          ctrl.legal = !vm;
        end
        6'b010001: ctrl.op = VI_MADC;
        6'b010010: begin
          ctrl.op = VI_SBC;
          ctrl.legal = !vm && !immediate;
        end
        6'b010011: begin
          ctrl.op = VI_MSBC;
          ctrl.legal = !immediate;
        end
        6'b010111: begin
          ctrl.op = vm ? VI_MOVE : VI_MERGE;
        end
        6'b011000: ctrl.op = VI_SEQ;
        6'b011001: ctrl.op = VI_SNE;
        6'b011010: begin
          ctrl.op = VI_SLTU;
          ctrl.legal = !immediate;
        end
        6'b011011: begin
          ctrl.op = VI_SLT;
          ctrl.legal = !immediate;
        end
        6'b011100: ctrl.op = VI_SLEU;
        6'b011101: ctrl.op = VI_SLE;
        6'b011110: begin
          ctrl.op = VI_SGTU;
          ctrl.legal = !vector;
        end
        6'b011111: begin
          ctrl.op = VI_SGT;
          ctrl.legal = !vector;
        end
        6'b100000: ctrl.op = VI_SADDU;
        6'b100001: ctrl.op = VI_SADD;
        6'b100010: begin
          ctrl.op = VI_SSUBU;
          ctrl.legal = !immediate;
        end
        6'b100011: begin
          ctrl.op = VI_SSUB;
          ctrl.legal = !immediate;
        end
        6'b100101: ctrl.op = VI_SLL;
        6'b100111: begin
          ctrl.op = VI_SMUL;
          ctrl.needs_v0 = 1'b1;
          ctrl.legal = !immediate;
        end
        6'b101000: ctrl.op = VI_SRL;
        6'b101001: ctrl.op = VI_SRA;
        6'b101010: ctrl.op = VI_SSRL;
        6'b101011: ctrl.op = VI_SSRA;
        6'b101100: ctrl.op = VI_SRL;
        6'b101101: ctrl.op = VI_SRA;
        6'b101110: ctrl.op = VI_CLIPU;
        6'b101111: ctrl.op = VI_CLIP;
        default: ctrl.legal = 1'b0;
      endcase

      ctrl.mask_result = ctrl.op inside {VI_MADC, VI_MSBC, VI_SEQ, VI_SNE, VI_SLTU, VI_SLT,
                                         VI_SLEU, VI_SLE, VI_SGTU, VI_SGT};

      // Signedness of compares, clamps and shifts is in the operation
      ctrl.vs1_signed = 1'b1;
      ctrl.vs2_signed = 1'b1;
      if (funct6[5:2] == 4'b1011) begin
        ctrl.narrow = 1'b1;
        ctrl.wide_source = 1'b1;
      end
    end

    // Multiply, divide, averaging, widening and extension (OPMVV, OPMVX)
    if (opm) begin
      ctrl.vs1_signed = 1'b1;
      ctrl.vs2_signed = 1'b1;
      case (funct6)
        6'b001000: ctrl.op = VI_AADDU;
        6'b001001: ctrl.op = VI_AADD;
        6'b001010: ctrl.op = VI_ASUBU;
        6'b001011: ctrl.op = VI_ASUB;
        6'b010010: begin
          ctrl.op = VI_EXTEND;
          ctrl.vs2_signed = vs1_field[0];
          ctrl.legal = vector && vs1_field[4:3] == 2'b00 && vs1_field[2:1] != 2'b00;
          case (vs1_field[2:1])
            2'b01: ctrl.extend = 2'd3;
            2'b10: ctrl.extend = 2'd2;
            default: ctrl.extend = 2'd1;
          endcase
        end
        6'b100000: ctrl.op = VI_DIVU;
        6'b100001: ctrl.op = VI_DIV;
        6'b100010: ctrl.op = VI_REMU;
        6'b100011: ctrl.op = VI_REM;
        6'b100100: begin
          ctrl.op = VI_MULHU;
          ctrl.vs1_signed = 1'b0;
          ctrl.vs2_signed = 1'b0;
        end
        6'b100101: ctrl.op = VI_MUL;
        6'b100110: begin
          ctrl.op = VI_MULHSU;
          ctrl.vs1_signed = 1'b0;
        end
        6'b100111: ctrl.op = VI_MULH;
        6'b101001: ctrl.op = VI_MADD;
        6'b101011: ctrl.op = VI_NMSUB;
        6'b101101: ctrl.op = VI_MACC;
        6'b101111: ctrl.op = VI_NMSAC;
        6'b110000, 6'b110100: begin
          ctrl.op = VI_ADD;
          ctrl.vs1_signed = 1'b0;
          ctrl.vs2_signed = 1'b0;
        end
        6'b110001, 6'b110101: ctrl.op = VI_ADD;
        6'b110010, 6'b110110: begin
          ctrl.op = VI_SUB;
          ctrl.vs1_signed = 1'b0;
          ctrl.vs2_signed = 1'b0;
        end
        6'b110011, 6'b110111: ctrl.op = VI_SUB;
        6'b111000: begin
          ctrl.op = VI_MUL;
          ctrl.vs1_signed = 1'b0;
          ctrl.vs2_signed = 1'b0;
        end
        6'b111010: begin
          ctrl.op = VI_MUL;
          ctrl.vs1_signed = 1'b0;
        end
        6'b111011: ctrl.op = VI_MUL;
        6'b111100: begin
          ctrl.op = VI_MACC;
          ctrl.vs1_signed = 1'b0;
          ctrl.vs2_signed = 1'b0;
        end
        6'b111101: ctrl.op = VI_MACC;
        6'b111110: begin
          ctrl.op = VI_MACC;
          ctrl.vs1_signed = 1'b0;
          ctrl.legal = scalar;
        end
        6'b111111: begin
          ctrl.op = VI_MACC;
          ctrl.vs2_signed = 1'b0;
        end
        default: ctrl.legal = 1'b0;
      endcase
      ctrl.needs_v0 = funct6[5] && funct6[5:3] != 3'b110;
      ctrl.divide = funct6[5:2] == 4'b1000;
      ctrl.widen = funct6[5:4] == 2'b11;
      ctrl.wide_source = funct6[5:2] == 4'b1101;
    end

    if (!opi && !opm) begin
      ctrl.legal = 1'b0;
    end
    return ctrl;
  endfunction

endpackage
