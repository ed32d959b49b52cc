// Legality and part layout of one V instruction. We classify the instruction,
// give each register operand its element width and EMUL from vtype, and check
// the illegal cases of the interface specification in one pass. The result is
// the crack state that lod_gdec_vector registers and steps through part by
// part, with each operand's register given as base + (part >> shift).
module lod_gdec_vector_decode
  import lod_pkg::*;
  import lod_gdec_vector_pkg::*;
(
  input  logic [31:0]          instr,
  input  vtype_t               vtype,
  input  logic [VSTART_W-1:0]  vstart,
  input  logic                 vs_off,
  input  logic                 fs_off,
  input  logic [2:0]           frm,
  output logic                 is_vector,
  output vec_crack_t           crack
);

  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP_V = 7'b1010111;

  localparam logic [2:0] OPIVV = 3'd0;
  localparam logic [2:0] OPFVV = 3'd1;
  localparam logic [2:0] OPMVV = 3'd2;
  localparam logic [2:0] OPIVI = 3'd3;
  localparam logic [2:0] OPIVX = 3'd4;
  localparam logic [2:0] OPFVF = 3'd5;
  localparam logic [2:0] OPMVX = 3'd6;
  localparam logic [2:0] OPCFG = 3'd7;

  // Element widths as log2 of bits; 0 stands for a mask
  localparam logic [2:0] EEW_MASK = 3'd0;
  localparam logic [1:0] SHIFT_FIXED = 2'd3;

  typedef enum logic [4:0] {
    VK_SINGLE,
    VK_MULTIPLY,
    VK_DIVIDE,
    VK_MOVE,
    VK_COMPARE,
    VK_MASK_LOGIC,
    VK_POP_FIRST,
    VK_SET_FIRST,
    VK_IOTA,
    VK_ID,
    VK_TO_SCALAR,
    VK_FROM_SCALAR,
    VK_WHOLE_MOVE,
    VK_REDUCTION,
    VK_WIDE_REDUCTION,
    VK_WIDEN,
    VK_WIDEN_MULTIPLY,
    VK_WIDEN_WIDE,
    VK_NARROW,
    VK_EXTEND,
    VK_UNARY,
    VK_GATHER,
    VK_GATHER16,
    VK_SLIDE_UP,
    VK_SLIDE_DOWN,
    VK_COMPRESS
  } vkind_e;

  typedef struct packed {
    logic        valid;
    logic [4:0]  base;
    logic [2:0]  eew;
    logic        single;
  } group_t;

  logic [6:0] opcode;
  logic [2:0] funct3;
  logic [5:0] funct6;
  logic       vm;
  logic [4:0] vd;
  logic [4:0] vs1;
  logic [4:0] vs2;
  logic       is_load;
  logic       is_store;
  logic       is_memory;
  logic       is_arith;
  logic       is_config;
  logic       floating;

  // vtype in force
  logic              vill;
  logic [2:0]        sew_log;
  logic signed [3:0] lmul_log;

  vkind_e     kind;
  logic       assigned;
  logic       reserved;
  logic       width_bad;
  logic       vs1_vector;
  logic       pair_parts;
  logic       overlap_forbidden;
  logic       v0_dest_checked;
  logic       whole_access;
  logic [2:0] memory_eew;
  logic       segment;
  logic [3:0] nf_count;

  group_t     dest;
  group_t     source_a;
  group_t     source_b;
  logic [2:0] width_log;
  logic [3:0] part_count;
  reg_type_e  rd_kind;
  reg_type_e  rs1_kind;
  reg_type_e  rs2_kind;

  logic emul_bad;
  logic align_bad;
  logic v0_bad;
  logic overlap_bad;
  logic segment_bad;

  // Helpers read only some fields of a group
  /* verilator lint_off UNUSEDSIGNAL */
  // Number of registers of a group, log2; negative EMUL counts as one register
  function automatic logic signed [4:0] emul_log(input group_t group, input logic [2:0] sew,
                                                 input logic signed [3:0] lmul);
    if (group.eew == EEW_MASK || group.single) return 5'sd0;
    return 5'(signed'({2'b00, group.eew})) - 5'(signed'({2'b00, sew})) + 5'(lmul);
  endfunction

  function automatic logic [3:0] group_regs(input logic signed [4:0] log_regs);
    if (log_regs <= 0) return 4'd1;
    return 4'd1 << log_regs[1:0];
  endfunction

  function automatic logic misaligned(input group_t group, input logic signed [4:0] log_regs);
    if (!group.valid || log_regs <= 0) return 1'b0;
    case (log_regs[1:0])
      2'd1: return group.base[0];
      2'd2: return |group.base[1:0];
      default: return |group.base[2:0];
    endcase
  endfunction

  function automatic logic groups_overlap(input group_t first, input logic [3:0] first_regs,
                                          input group_t second, input logic [3:0] second_regs);
    return first.valid && second.valid &&
           ({1'b0, first.base} < {1'b0, second.base} + 6'(second_regs)) &&
           ({1'b0, second.base} < {1'b0, first.base} + 6'(first_regs));
  endfunction

  // An overlapping source of another EEW is allowed in the lowest register of
  // a wider source, or in the highest register of a wider destination
  function automatic logic source_ok(input group_t dest_group, input logic signed [4:0] dest_emul,
                                     input group_t source, input logic signed [4:0] source_emul);
    if (dest_group.eew == source.eew) return 1'b1;
    if (dest_group.eew < source.eew) return dest_group.base == source.base;
    return (source_emul >= 0) && ({1'b0, dest_group.base} + 6'(group_regs(
      dest_emul
    )) == {1'b0, source.base} + 6'(group_regs(
      source_emul
    )));
  endfunction

  // Shift from the part number to the register within a group
  function automatic logic [1:0] operand_shift(input group_t group, input logic [2:0] widest);
    if (!group.valid || group.eew == EEW_MASK || group.single) return SHIFT_FIXED;
    return 2'(widest - group.eew);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic vtype_supported(input logic [2:0] vsew, input logic [2:0] vlmul);
    if (vsew[2] || vlmul == 3'd4) return 1'b0;
    return (vlmul[2] == 1'b0) || ({1'b0, vsew[1:0]} <= 3'(3'(vlmul) + 3'd3));
  endfunction

  // Fields
  assign opcode = instr[6:0];
  assign funct3 = instr[14:12];
  assign funct6 = instr[31:26];
  assign vm = instr[25];
  assign vd = instr[11:7];
  assign vs1 = instr[19:15];
  assign vs2 = instr[24:20];
  assign is_load = (opcode == OPC_LOAD_FP) && ((funct3 == 3'd0) || funct3[2]) && (funct3 != 3'd4);
  assign is_store = (opcode == OPC_STORE_FP) && ((funct3 == 3'd0) || funct3[2]) && (funct3 != 3'd4);
  assign is_memory = is_load || is_store;
  assign is_config = (opcode == OPC_OP_V) && (funct3 == OPCFG);
  assign is_arith = (opcode == OPC_OP_V) && (funct3 != OPCFG);
  assign is_vector = is_memory || (opcode == OPC_OP_V);
  assign floating = (funct3 == OPFVV) || (funct3 == OPFVF);
  assign memory_eew = 3'd3 + {1'b0, funct3[1:0]};

  assign vill = vtype.vill || !vtype_supported(vtype.vsew, vtype.vlmul);
  assign sew_log = 3'd3 + {1'b0, vtype.vsew[1:0]};
  assign lmul_log = 4'(signed'(vtype.vlmul));

  // Class and assigned funct6 of each OP-V group
  always_comb begin
    kind = VK_SINGLE;
    assigned = 1'b0;
    unique case (funct3)
      OPIVV, OPIVX, OPIVI: begin
        unique case (funct6)
          6'h00, 6'h09, 6'h0A, 6'h0B, 6'h20, 6'h21, 6'h25, 6'h28, 6'h29, 6'h2A, 6'h2B:
            assigned = 1'b1;
          6'h02, 6'h04, 6'h05, 6'h06, 6'h07, 6'h22, 6'h23, 6'h12:
            assigned = (funct3 != OPIVI);
          6'h03: assigned = (funct3 != OPIVV);
          6'h10: assigned = 1'b1;
          6'h11, 6'h18, 6'h19, 6'h1C, 6'h1D: begin
            assigned = 1'b1;
            kind = VK_COMPARE;
          end
          6'h13, 6'h1A, 6'h1B: begin
            assigned = (funct3 != OPIVI);
            kind = VK_COMPARE;
          end
          6'h1E, 6'h1F: begin
            assigned = (funct3 != OPIVV);
            kind = VK_COMPARE;
          end
          6'h17: begin
            assigned = 1'b1;
            kind = vm ? VK_MOVE : VK_SINGLE;
          end
          6'h27: begin
            assigned = 1'b1;
            kind = (funct3 == OPIVI) ? VK_WHOLE_MOVE : VK_MULTIPLY;
          end
          6'h2C, 6'h2D, 6'h2E, 6'h2F: begin
            assigned = 1'b1;
            kind = VK_NARROW;
          end
          6'h30, 6'h31: begin
            assigned = (funct3 == OPIVV);
            kind = VK_WIDE_REDUCTION;
          end
          6'h0C: begin
            assigned = 1'b1;
            kind = VK_GATHER;
          end
          6'h0E: begin
            assigned = 1'b1;
            kind = (funct3 == OPIVV) ? VK_GATHER16 : VK_SLIDE_UP;
          end
          6'h0F: begin
            assigned = (funct3 != OPIVV);
            kind = VK_SLIDE_DOWN;
          end
          default: assigned = 1'b0;
        endcase
      end
      OPMVV, OPMVX: begin
        unique case (funct6)
          6'h00, 6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07: begin
            assigned = (funct3 == OPMVV);
            kind = VK_REDUCTION;
          end
          6'h08, 6'h09, 6'h0A, 6'h0B: assigned = 1'b1;
          6'h0E: begin
            assigned = (funct3 == OPMVX);
            kind = VK_SLIDE_UP;
          end
          6'h0F: begin
            assigned = (funct3 == OPMVX);
            kind = VK_SLIDE_DOWN;
          end
          6'h10: begin
            assigned = 1'b1;
            if (funct3 == OPMVX) kind = VK_FROM_SCALAR;
            else kind = (vs1 == 5'h00) ? VK_TO_SCALAR : VK_POP_FIRST;
          end
          6'h12: begin
            assigned = (funct3 == OPMVV);
            kind = VK_EXTEND;
          end
          6'h14: begin
            assigned = (funct3 == OPMVV);
            kind = (vs1 == 5'h10) ? VK_IOTA : (vs1 == 5'h11) ? VK_ID : VK_SET_FIRST;
          end
          6'h17: begin
            assigned = (funct3 == OPMVV);
            kind = VK_COMPRESS;
          end
          6'h18, 6'h19, 6'h1A, 6'h1B, 6'h1C, 6'h1D, 6'h1E, 6'h1F: begin
            assigned = (funct3 == OPMVV);
            kind = VK_MASK_LOGIC;
          end
          6'h20, 6'h21, 6'h22, 6'h23: begin
            assigned = 1'b1;
            kind = VK_DIVIDE;
          end
          6'h24, 6'h25, 6'h26, 6'h27, 6'h29, 6'h2B, 6'h2D, 6'h2F: begin
            assigned = 1'b1;
            kind = VK_MULTIPLY;
          end
          6'h30, 6'h31, 6'h32, 6'h33: begin
            assigned = 1'b1;
            kind = VK_WIDEN;
          end
          6'h34, 6'h35, 6'h36, 6'h37: begin
            assigned = 1'b1;
            kind = VK_WIDEN_WIDE;
          end
          6'h38, 6'h3A, 6'h3B, 6'h3C, 6'h3D, 6'h3F: begin
            assigned = 1'b1;
            kind = VK_WIDEN_MULTIPLY;
          end
          6'h3E: begin
            assigned = (funct3 == OPMVX);
            kind = VK_WIDEN_MULTIPLY;
          end
          default: assigned = 1'b0;
        endcase
      end
      OPFVV, OPFVF: begin
        unique case (funct6)
          6'h00, 6'h02, 6'h04, 6'h06, 6'h08, 6'h09, 6'h0A, 6'h24, 6'h28, 6'h29, 6'h2A, 6'h2B,
          6'h2C, 6'h2D, 6'h2E, 6'h2F:
            assigned = 1'b1;
          6'h01, 6'h03, 6'h05, 6'h07: begin
            assigned = (funct3 == OPFVV);
            kind = VK_REDUCTION;
          end
          6'h31, 6'h33: begin
            assigned = (funct3 == OPFVV);
            kind = VK_WIDE_REDUCTION;
          end
          6'h0E: begin
            assigned = (funct3 == OPFVF);
            kind = VK_SLIDE_UP;
          end
          6'h0F: begin
            assigned = (funct3 == OPFVF);
            kind = VK_SLIDE_DOWN;
          end
          6'h10: begin
            assigned = 1'b1;
            kind = (funct3 == OPFVF) ? VK_FROM_SCALAR : VK_TO_SCALAR;
          end
          6'h12: begin
            assigned = (funct3 == OPFVV);
            kind = vs1[3] ? VK_WIDEN : vs1[4] ? VK_NARROW : VK_UNARY;
          end
          6'h13: begin
            assigned = (funct3 == OPFVV);
            kind = (vs1 == 5'h00) ? VK_DIVIDE : VK_UNARY;
          end
          6'h17: begin
            assigned = (funct3 == OPFVF);
            kind = vm ? VK_MOVE : VK_SINGLE;
          end
          6'h18, 6'h19, 6'h1B, 6'h1C: begin
            assigned = 1'b1;
            kind = VK_COMPARE;
          end
          6'h1D, 6'h1F: begin
            assigned = (funct3 == OPFVF);
            kind = VK_COMPARE;
          end
          6'h20: begin
            assigned = 1'b1;
            kind = VK_DIVIDE;
          end
          6'h21, 6'h27: begin
            assigned = (funct3 == OPFVF);
            kind = (funct6 == 6'h21) ? VK_DIVIDE : VK_SINGLE;
          end
          6'h30, 6'h32, 6'h38, 6'h3C, 6'h3D, 6'h3E, 6'h3F: begin
            assigned = 1'b1;
            kind = VK_WIDEN;
          end
          6'h34, 6'h36: begin
            assigned = 1'b1;
            kind = VK_WIDEN_WIDE;
          end
          default: assigned = 1'b0;
        endcase
      end
      default: assigned = 1'b0;
    endcase
  end

  // Reserved encodings and element widths
  always_comb begin
    reserved = is_arith && !assigned;
    width_bad = 1'b0;
    if (is_arith) begin
      unique case (kind)
        VK_SINGLE:
          reserved |= (funct6 == 6'h10 || funct6 == 6'h12) && !floating && vm;
        VK_MOVE: reserved |= (vs2 != 5'd0);
        VK_MASK_LOGIC, VK_WHOLE_MOVE, VK_TO_SCALAR, VK_FROM_SCALAR, VK_COMPRESS:
          reserved |= !vm;
        VK_POP_FIRST: reserved |= (vs1 != 5'h10) && (vs1 != 5'h11);
        VK_SET_FIRST: reserved |= (vs1 != 5'h01) && (vs1 != 5'h02) && (vs1 != 5'h03);
        VK_ID: reserved |= (vs2 != 5'd0);
        VK_EXTEND: reserved |= (vs1[4:1] == 4'd0) || (vs1[4:3] != 2'd0);
        default: reserved |= 1'b0;
      endcase
      if (kind == VK_WHOLE_MOVE)
        reserved |= (vs1 != 5'd0) && (vs1 != 5'd1) && (vs1 != 5'd3) && (vs1 != 5'd7);
      if (kind == VK_FROM_SCALAR) reserved |= (vs2 != 5'd0);
      if (kind == VK_TO_SCALAR && floating) reserved |= (vs1 != 5'd0);
      if (floating && funct6 == 6'h12) begin
        reserved |= (vs1[2:0] == 3'd4 || vs1[2:0] == 3'd5) && !vs1[3] && !vs1[4];
        reserved |= vs1[3] && (vs1[2:0] == 3'd5);
        reserved |= vs1[4] && vs1[3];
      end
      if (floating && funct6 == 6'h13)
        reserved |= (vs1 != 5'h00) && (vs1 != 5'h04) && (vs1 != 5'h05) && (vs1 != 5'h10);

      // Element widths
      if (floating) begin
        if (funct6 == 6'h12 && vs1[3]) begin
          // vfwcvt: an FP source needs SEW 32, an integer source SEW 16 or 32
          width_bad = !((vtype.vsew[1:0] == 2'd2) ||
                        ((vtype.vsew[1:0] == 2'd1) && (vs1[2:0] == 3'd2 || vs1[2:0] == 3'd3)));
        end else if (funct6 == 6'h12 && vs1[4]) begin
          // vfncvt: an FP result needs SEW 32, an integer result SEW 16 or 32
          width_bad = !((vtype.vsew[1:0] == 2'd2) ||
                        ((vtype.vsew[1:0] == 2'd1) &&
                         !(vs1[2:0] == 3'd2 || vs1[2:0] == 3'd3 || vs1[2:0] == 3'd4 ||
                           vs1[2:0] == 3'd5)));
        end else if (kind == VK_WIDEN || kind == VK_WIDEN_WIDE || kind == VK_WIDE_REDUCTION) begin
          width_bad = (vtype.vsew[1:0] != 2'd2);
        end else begin
          width_bad = !vtype.vsew[1];
        end
      end else begin
        if (kind == VK_WIDEN || kind == VK_WIDEN_WIDE || kind == VK_WIDEN_MULTIPLY ||
            kind == VK_NARROW || kind == VK_WIDE_REDUCTION)
          width_bad = (vtype.vsew[1:0] == 2'd3);
        if (kind == VK_EXTEND) width_bad = {1'b0, vtype.vsew[1:0]} < (3'd4 - {1'b0, vs1[2:1]});
      end
    end
  end

  // Operand groups
  always_comb begin
    dest = '0;
    source_a = '0;
    source_b = '0;
    vs1_vector = 1'b0;
    pair_parts = 1'b0;
    overlap_forbidden = 1'b0;
    v0_dest_checked = 1'b0;
    whole_access = 1'b0;
    segment = 1'b0;
    nf_count = {1'b0, instr[31:29]} + 4'd1;
    rd_kind = RT_VEC;
    rs1_kind = RT_VEC;
    rs2_kind = RT_VEC;

    if (is_arith) begin
      vs1_vector = (funct3 == OPIVV) || (funct3 == OPMVV) || (funct3 == OPFVV);
      if (floating && (funct6 == 6'h10 || funct6 == 6'h12 || funct6 == 6'h13)) vs1_vector = 1'b0;
      if ((funct3 == OPMVV) && (funct6 == 6'h10 || funct6 == 6'h12 || funct6 == 6'h14))
        vs1_vector = 1'b0;
      unique case (funct3)
        OPIVX, OPMVX: rs1_kind = RT_INT;
        OPFVF: rs1_kind = RT_FP;
        OPIVI: rs1_kind = RT_NONE;
        default: rs1_kind = vs1_vector ? RT_VEC : RT_NONE;
      endcase
      dest = '{valid: 1'b1, base: vd, eew: sew_log, single: 1'b0};
      source_a = '{valid: 1'b1, base: vs2, eew: sew_log, single: 1'b0};
      source_b = '{valid: vs1_vector, base: vs1, eew: sew_log, single: 1'b0};
      v0_dest_checked = 1'b1;
      pair_parts = 1'b1;
      unique case (kind)
        VK_MULTIPLY, VK_DIVIDE: pair_parts = 1'b0;
        VK_MOVE: begin
          source_a.valid = 1'b0;
          rs2_kind = RT_NONE;
        end
        VK_COMPARE: begin
          dest.eew = EEW_MASK;
          pair_parts = 1'b0;
          v0_dest_checked = 1'b0;
        end
        VK_MASK_LOGIC: begin
          dest.eew = EEW_MASK;
          source_a.eew = EEW_MASK;
          source_b.eew = EEW_MASK;
          v0_dest_checked = 1'b0;
        end
        VK_POP_FIRST, VK_TO_SCALAR: begin
          dest.valid = 1'b0;
          rd_kind = (kind == VK_TO_SCALAR && floating) ? RT_FP : RT_INT;
          rs1_kind = RT_NONE;
          source_a.eew = (kind == VK_POP_FIRST) ? EEW_MASK : sew_log;
          source_a.single = (kind == VK_TO_SCALAR);
          v0_dest_checked = 1'b0;
        end
        VK_SET_FIRST: begin
          dest.eew = EEW_MASK;
          source_a.eew = EEW_MASK;
          rs1_kind = RT_NONE;
          overlap_forbidden = 1'b1;
        end
        VK_IOTA, VK_ID: begin
          source_a.eew = EEW_MASK;
          source_a.valid = (kind == VK_IOTA);
          rs1_kind = RT_NONE;
          rs2_kind = (kind == VK_IOTA) ? RT_VEC : RT_NONE;
          overlap_forbidden = 1'b1;
          pair_parts = 1'b0;
        end
        VK_FROM_SCALAR: begin
          dest.single = 1'b1;
          source_a.valid = 1'b0;
          rs2_kind = RT_NONE;
        end
        VK_WHOLE_MOVE: begin
          rs1_kind = RT_NONE;
          pair_parts = 1'b0;
        end
        VK_REDUCTION, VK_WIDE_REDUCTION: begin
          dest.single = 1'b1;
          source_b.single = 1'b1;
          pair_parts = 1'b0;
          v0_dest_checked = 1'b0;
        end
        VK_WIDEN, VK_WIDEN_MULTIPLY: begin
          dest.eew = sew_log + 3'd1;
          pair_parts = (kind == VK_WIDEN);
        end
        VK_WIDEN_WIDE: begin
          dest.eew = sew_log + 3'd1;
          source_a.eew = sew_log + 3'd1;
        end
        VK_NARROW: begin
          source_a.eew = sew_log + 3'd1;
          pair_parts = 1'b0;
        end
        VK_EXTEND: begin
          source_a.eew = sew_log - (3'd4 - {1'b0, vs1[2:1]});
          rs1_kind = RT_NONE;
        end
        VK_GATHER, VK_SLIDE_UP, VK_COMPRESS: begin
          overlap_forbidden = 1'b1;
          pair_parts = 1'b0;
          if (kind == VK_COMPRESS) source_b.eew = EEW_MASK;
        end
        VK_GATHER16: begin
          source_b.eew = 3'd4;
          overlap_forbidden = 1'b1;
          pair_parts = 1'b0;
        end
        VK_SLIDE_DOWN: pair_parts = 1'b0;
        default: pair_parts = 1'b1;
      endcase
      if (kind == VK_UNARY) rs1_kind = RT_NONE;
      if (kind == VK_POP_FIRST || kind == VK_SET_FIRST || kind == VK_IOTA || kind == VK_ID ||
          kind == VK_EXTEND)
        rs1_kind = RT_NONE;
    end else if (is_memory) begin
      rd_kind = is_store ? RT_NONE : RT_VEC;
      rs1_kind = RT_INT;
      rs2_kind = RT_NONE;
      pair_parts = 1'b1;
      dest = '{valid: 1'b1, base: vd, eew: sew_log, single: 1'b0};
      unique case (instr[27:26])
        2'd0: begin
          dest.eew = memory_eew;
          if (vs2 == 5'h08) whole_access = 1'b1;
          if (vs2 == 5'h0B) begin
            dest.eew = 3'd3;
            dest.single = 1'b1;
          end
        end
        2'd2: begin
          dest.eew = memory_eew;
          rs2_kind = RT_INT;
        end
        default: begin
          source_b = '{valid: 1'b1, base: vs2, eew: memory_eew,
                       single: 1'b0};
          rs2_kind = RT_VEC;
        end
      endcase
      v0_dest_checked = is_load;
      segment = !whole_access && (instr[31:29] != 3'd0);
    end
  end

  // Widest operand and part count
  logic signed [4:0] dest_log;
  logic signed [4:0] source_a_log;
  logic signed [4:0] source_b_log;
  logic [3:0]        dest_regs;
  logic [3:0]        source_a_regs;
  logic [3:0]        source_b_regs;
  logic signed [4:0] widest_log;
  logic [6:0]        segment_regs;
  logic [2:0]        whole_count;

  assign whole_count = is_arith ? vs1[2:0] : instr[31:29];

  always_comb begin
    dest_log = emul_log(dest, sew_log, lmul_log);
    source_a_log = emul_log(source_a, sew_log, lmul_log);
    source_b_log = emul_log(source_b, sew_log, lmul_log);
    if (whole_access || (is_arith && kind == VK_WHOLE_MOVE)) begin
      dest_log = (whole_count == 3'd7) ? 5'sd3 : (whole_count == 3'd3) ? 5'sd2 :
                 (whole_count == 3'd1) ? 5'sd1 : 5'sd0;
      source_a_log = dest_log;
    end
    dest_regs = group_regs(dest_log);
    source_a_regs = group_regs(source_a_log);
    source_b_regs = group_regs(source_b_log);
    segment_regs = 7'(dest_regs) * 7'(nf_count);

    width_log = 3'd3;
    if (dest.valid && dest.eew != EEW_MASK && !dest.single) width_log = dest.eew;
    if (source_a.valid && source_a.eew != EEW_MASK && !source_a.single && source_a.eew > width_log)
      width_log = source_a.eew;
    if (source_b.valid && source_b.eew != EEW_MASK && !source_b.single && source_b.eew > width_log)
      width_log = source_b.eew;
    if (is_arith && (kind == VK_REDUCTION || kind == VK_WIDE_REDUCTION || kind == VK_COMPARE))
      width_log = sew_log;

    widest_log = 5'(signed'({2'b00, width_log})) - 5'(signed'({2'b00, sew_log})) + 5'(lmul_log);
    if (whole_access || (is_arith && kind == VK_WHOLE_MOVE)) widest_log = dest_log;
    if (is_arith && (kind == VK_MASK_LOGIC || kind == VK_POP_FIRST || kind == VK_SET_FIRST ||
                     kind == VK_TO_SCALAR || kind == VK_FROM_SCALAR))
      widest_log = 5'sd0;
    if (is_memory && !whole_access && instr[27:26] == 2'd0 && vs2 == 5'h0B) widest_log = 5'sd0;
    part_count = group_regs(widest_log);
  end

  // Group checks
  always_comb begin
    emul_bad = (dest.valid && dest_log > 5'sd3) || (source_a.valid && source_a_log > 5'sd3) ||
               (source_b.valid && source_b_log > 5'sd3);
    align_bad = misaligned(dest, dest_log) || misaligned(source_a, source_a_log) ||
                misaligned(source_b, source_b_log);
    segment_bad = segment && ((segment_regs > 7'd8) || (7'(vd) + segment_regs > 7'd32));
    v0_bad = v0_dest_checked && !vm && (dest.eew != EEW_MASK || kind == VK_SET_FIRST) &&
             (vd == 5'd0);

    overlap_bad = 1'b0;
    if (is_arith && dest.valid && !dest.single) begin
      if (groups_overlap(dest, dest_regs, source_a, source_a_regs))
        overlap_bad |= overlap_forbidden || !source_ok(dest, dest_log, source_a, source_a_log);
      if (groups_overlap(dest, dest_regs, source_b, source_b_regs))
        overlap_bad |= overlap_forbidden || !source_ok(dest, dest_log, source_b, source_b_log);
    end
    if (is_load && source_b.valid) begin
      if (segment) begin
        overlap_bad = ({2'b00, vd} < 7'(vs2) + 7'(source_b_regs)) &&
                      (7'(vs2) < 7'(vd) + segment_regs);
      end else if (groups_overlap(dest, dest_regs, source_b, source_b_regs)) begin
        overlap_bad = !source_ok(dest, dest_log, source_b, source_b_log);
      end
    end
  end


  // Immediate offset of a slide or vrgather.vi in whole source registers, taken
  // from vtype alone to keep it off the decode path (the widest EEW is SEW)
  logic [3:0]          offset_registers;
  logic                offset_partial;
  logic [2:0]          offset_shift;
  logic [2:0]          lmul_last;

  assign offset_shift = 3'd4 - {1'b0, vtype.vsew[1:0]};
  assign offset_registers = 4'(vs1 >> offset_shift);
  assign offset_partial = |(vs1 & ((5'd1 << offset_shift) - 5'd1));
  assign lmul_last = vtype.vlmul[2] ? 3'd0 : 3'((4'd1 << vtype.vlmul[1:0]) - 4'd1);

  // Crack state
  logic                illegal;
  logic                config_reserved;
  logic [10:0]         config_vtype;
  logic                config_supported;
  logic                config_keep;
  logic signed [3:0]   ratio_log;
  logic signed [3:0]   config_ratio_log;
  logic                config_vill;
  logic [VPART_W-1:0]  start_part;
  logic [2:0]          element_shift;
  logic [2:0]          span_log;
  logic [2:0]          store_range_log;
  logic signed [4:0]   range_count_log;
  logic [3:0]          range_count;
  logic [VSTART_W-1:0] start_element_part;
  logic                memory_reserved;

  assign config_vtype = instr[31] ? {1'b0, instr[29:20]} : instr[30:20];
  assign config_supported = (config_vtype[10:8] == 3'd0) &&
                            vtype_supported(config_vtype[5:3], config_vtype[2:0]);
  assign config_reserved = instr[31] && !instr[30] && (instr[30:25] != 6'd0);

  // vsetvli x0, x0 keeps vl only at the SEW/LMUL ratio in force, and sets vill
  // otherwise. We compare vsew minus vlmul as signed log2 values, so fractional
  // LMUL compares exactly. An unsupported vtype on either side gives vill
  // whatever the ratio.
  assign config_keep = !instr[31] && (vs1 == 5'd0) && (vd == 5'd0);
  assign ratio_log = 4'(signed'({1'b0, vtype.vsew[1:0]})) - lmul_log;
  assign config_ratio_log = 4'(signed'({1'b0, config_vtype[4:3]})) -
                            4'(signed'(config_vtype[2:0]));
  assign config_vill = !config_supported ||
                       (config_keep && (vill || (config_ratio_log != ratio_log)));

  // A segment store range holds at most 16 / NF segments, so that its store
  // buffer entries fit in half the buffer
  always_comb begin
    if (nf_count == 4'd2) store_range_log = 3'd3;
    else if (nf_count <= 4'd4) store_range_log = 3'd2;
    else store_range_log = 3'd1;
    element_shift = 3'd7 - width_log;
    range_count = part_count;
    if (segment && is_store && (store_range_log < element_shift)) begin
      element_shift = store_range_log;
      range_count_log = 5'(lmul_log) + 5'sd7 - 5'(signed'({2'b00, sew_log})) -
                        5'(signed'({2'b00, store_range_log}));
      range_count = group_regs(range_count_log);
    end else begin
      range_count_log = 5'sd0;
    end
    span_log = 3'd7 - element_shift;
  end

  assign start_element_part = vstart >> element_shift;

  always_comb begin
    start_part = '0;
    if (is_memory) begin
      if (start_element_part > VSTART_W'(range_count - 4'd1))
        start_part = VPART_W'(range_count - 4'd1);
      else start_part = start_element_part[VPART_W-1:0];
    end
  end

  // Loads and stores: mew, unit-stride kinds and whole-register forms
  always_comb begin
    memory_reserved = 1'b0;
    if (is_memory) begin
      memory_reserved = instr[28];
      if (instr[27:26] == 2'd0) begin
        unique case (vs2)
          5'h00: memory_reserved |= 1'b0;
          5'h08:
            memory_reserved |= !vm || (is_store && funct3 != 3'd0) ||
                               !(instr[31:29] == 3'd0 || instr[31:29] == 3'd1 ||
                                 instr[31:29] == 3'd3 || instr[31:29] == 3'd7);
          5'h0B: memory_reserved |= !vm || (funct3 != 3'd0) || (instr[31:29] != 3'd0);
          5'h10: memory_reserved |= is_store;
          default: memory_reserved = 1'b1;
        endcase
      end
    end
  end

  assign illegal = vs_off || (is_config && config_reserved) ||
                   (!is_config && (
                      (vill && !whole_access) ||
                      (is_arith && (vstart != '0)) ||
                      (is_arith && floating && (fs_off || frm > 3'd4)) ||
                      reserved || width_bad || emul_bad || align_bad || segment_bad || v0_bad ||
                      overlap_bad || memory_reserved));

  always_comb begin
    crack = '0;
    crack.illegal = illegal;
    crack.memory = is_memory;
    crack.paired = pair_parts;
    crack.store = is_store;
    crack.segment = segment;

    // Pairwise permutations
    crack.pairs = PAIR_NONE;
    if (is_arith) begin
      unique case (kind)
        VK_SLIDE_UP:
          crack.pairs = (funct3 == OPIVI) ? PAIR_UP_IMMEDIATE :
                        (funct3 == OPIVX) ? PAIR_UP : PAIR_UP_ONE;
        VK_SLIDE_DOWN:
          crack.pairs = (funct3 == OPIVI) ? PAIR_DOWN_IMMEDIATE :
                        (funct3 == OPIVX) ? PAIR_DOWN : PAIR_DOWN_ONE;
        VK_GATHER, VK_GATHER16: crack.pairs = PAIR_ALL;
        VK_COMPRESS: crack.pairs = PAIR_DOWN;
        default: crack.pairs = PAIR_NONE;
      endcase
    end
    crack.pairs_single = (funct3 == OPIVI);
    crack.last_source = lmul_last;
    crack.offset_registers = offset_registers;
    crack.offset_partial = offset_partial;
    crack.first_source = 3'd0;
    if (crack.pairs == PAIR_ALL && crack.pairs_single)
      crack.first_source = (offset_registers > {1'b0, lmul_last}) ? lmul_last : offset_registers[2:0];
    if (crack.pairs == PAIR_DOWN_IMMEDIATE && offset_registers <= {1'b0, lmul_last})
      crack.first_source = offset_registers[2:0];
    crack.setvl.valid = is_config && !illegal;
    crack.setvl.from_register = instr[31] && !instr[30];
    crack.setvl.vtype = config_vill ? vtype_t'({1'b1, 8'd0}) :
                                      vtype_t'({1'b0, config_vtype[7:0]});
    if (instr[31:30] == 2'b11) crack.setvl.avl = AVL_IMMEDIATE;
    else if (vs1 != 5'd0) crack.setvl.avl = AVL_REGISTER;
    else if (vd != 5'd0) crack.setvl.avl = AVL_VLMAX;
    else crack.setvl.avl = AVL_KEEP;

    crack.attr.funct6 = funct6;
    crack.attr.funct3 = funct3;
    crack.attr.vm = vm;
    crack.attr.mode = is_memory ? vmem_mode_e'(instr[27:26]) : VMODE_UNIT;
    if (is_memory && instr[27:26] == 2'd0) begin
      unique case (vs2)
        5'h08: crack.attr.unit_kind = VUNIT_WHOLE;
        5'h0B: crack.attr.unit_kind = VUNIT_MASK;
        5'h10: crack.attr.unit_kind = VUNIT_FIRST;
        default: crack.attr.unit_kind = VUNIT_NORMAL;
      endcase
    end
    crack.attr.nf = is_memory ? instr[31:29] : 3'd0;
    crack.attr.sew = vsew_e'(vtype.vsew[1:0]);
    crack.attr.lmul = vtype.vlmul;
    crack.attr.eew = is_memory ? vsew_e'(funct3[1:0]) : SEW_8;
    crack.attr.ta = vtype.vta;
    crack.attr.ma = vtype.vma;
    crack.attr.vstart = vstart;
    crack.attr.vtype = vtype;
    crack.attr.avl = crack.setvl.avl;

    crack.last_part = VPART_W'(range_count - 4'd1);
    crack.start_part = start_part;
    crack.element_shift = element_shift;
    crack.last_field = segment ? instr[31:29] : 3'd0;
    crack.field_shift = (dest_log > 5'sd0) ? dest_log[1:0] : 2'd0;

    crack.rd = '{base: vd, shift: operand_shift(dest, span_log), kind: rd_kind};
    crack.rs3 = '{base: vd, shift: operand_shift(dest, span_log), kind: rd_kind};
    if (is_store) crack.rs3.kind = RT_VEC;
    if (is_arith && (kind == VK_POP_FIRST || kind == VK_TO_SCALAR)) begin
      crack.rd.shift = SHIFT_FIXED;
      crack.rs3 = '{base: 5'd0, shift: SHIFT_FIXED, kind: RT_NONE};
    end
    crack.rs1 = '{base: vs1, shift: operand_shift(source_b, span_log), kind: rs1_kind};
    if (rs1_kind != RT_VEC || is_memory) crack.rs1.shift = SHIFT_FIXED;
    crack.rs2 = '{base: vs2, shift: operand_shift(source_a, span_log), kind: rs2_kind};
    if (is_memory)
      crack.rs2.shift = (rs2_kind == RT_VEC) ? operand_shift(source_b, span_log) : SHIFT_FIXED;
    if (rs2_kind != RT_VEC) crack.rs2.shift = SHIFT_FIXED;
  end

endmodule
