// One RV64G instruction to one micro-op, with the legality checks known at decode
module lod_gdec_decode
  import lod_pkg::*;
(
  input  logic [31:0] inst,
  input  priv_e       priv,
  input  logic        fs_off,
  input  logic        trap_vm,
  input  logic        timeout_wait,
  input  logic        trap_sret,
  input  logic [2:0]  frm,
  output uop_t        uop,
  output logic        legal,
  output slot_e       slot,
  output logic        pair_slot,
  output logic        is_system,
  output logic        is_ctrl,
  output logic        is_jal,
  output ctrl_kind_e  ctrl_kind,
  output logic        is_load,
  output logic        is_store
);

  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_MISC_MEM = 7'b0001111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_AMO = 7'b0101111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_MADD = 7'b1000011;
  localparam logic [6:0] OPC_MSUB = 7'b1000111;
  localparam logic [6:0] OPC_NMSUB = 7'b1001011;
  localparam logic [6:0] OPC_NMADD = 7'b1001111;
  localparam logic [6:0] OPC_OP_FP = 7'b1010011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;
  localparam logic [6:0] OPC_SYSTEM = 7'b1110011;

  localparam logic [31:0] INST_ECALL = 32'h0000_0073;
  localparam logic [31:0] INST_EBREAK = 32'h0010_0073;
  localparam logic [31:0] INST_SRET = 32'h1020_0073;
  localparam logic [31:0] INST_MRET = 32'h3020_0073;
  localparam logic [31:0] INST_WFI = 32'h1050_0073;

  localparam logic [11:0] CSR_FFLAGS = 12'h001;
  localparam logic [11:0] CSR_FRM = 12'h002;
  localparam logic [11:0] CSR_FCSR = 12'h003;

  logic [6:0]  opcode;
  logic [2:0]  funct3;
  logic [6:0]  funct7;
  logic [4:0]  funct5;
  logic [4:0]  rd;
  logic [4:0]  rs1;
  logic [4:0]  rs2;
  logic [4:0]  rs3;
  logic [1:0]  fmt;
  logic [31:0] imm_i;
  logic [31:0] imm_s;
  logic [31:0] imm_b;
  logic [31:0] imm_u;
  logic [31:0] imm_j;
  logic        fmt_ok;
  logic        rm_static_ok;
  logic        rm_ok;
  logic        link_rd;
  logic        link_rs1;
  logic        fp_inst;

  assign opcode = inst[6:0];
  assign funct3 = inst[14:12];
  assign funct7 = inst[31:25];
  assign funct5 = inst[31:27];
  assign rd = inst[11:7];
  assign rs1 = inst[19:15];
  assign rs2 = inst[24:20];
  assign rs3 = inst[31:27];
  assign fmt = inst[26:25];

  assign imm_i = {{20{inst[31]}}, inst[31:20]};
  assign imm_s = {{20{inst[31]}}, inst[31:25], inst[11:7]};
  assign imm_b = {{20{inst[31]}}, inst[7], inst[30:25], inst[11:8], 1'b0};
  assign imm_u = {inst[31:12], 12'b0};
  assign imm_j = {{12{inst[31]}}, inst[19:12], inst[20], inst[30:21], 1'b0};

  // Rounding mode: static 5 and 6 are reserved, dynamic needs a valid frm
  assign fmt_ok = (fmt == 2'b00) || (fmt == 2'b01);
  assign rm_static_ok = (funct3 != 3'd5) && (funct3 != 3'd6);
  assign rm_ok = rm_static_ok && ((funct3 != 3'd7) || (frm <= 3'd4));

  assign link_rd = (rd == 5'd1) || (rd == 5'd5);
  assign link_rs1 = (rs1 == 5'd1) || (rs1 == 5'd5);

  always_comb begin
    uop = '0;
    uop.valid = 1'b1;
    legal = 1'b0;
    slot = SLOT_ALU0;
    pair_slot = 1'b0;
    is_system = 1'b0;
    is_ctrl = 1'b0;
    is_jal = 1'b0;
    ctrl_kind = CT_NONE;
    is_load = 1'b0;
    is_store = 1'b0;
    fp_inst = 1'b0;

    unique case (opcode)

      // Integer register-immediate
      OPC_OP_IMM, OPC_OP_IMM_32: begin
        uop.unit = UNIT_ALU;
        uop.word = (opcode == OPC_OP_IMM_32);
        uop.use_imm = 1'b1;
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_INT;
        uop.imm = imm_i;
        pair_slot = 1'b1;
        unique case (funct3)
          3'd0: begin
            uop.op = ALU_ADD;
            legal = 1'b1;
          end
          3'd1: begin
            uop.op = ALU_SLL;
            uop.imm = {26'b0, inst[25:20]};
            legal = uop.word ? (funct7 == 7'b0000000) : (inst[31:26] == 6'b000000);
          end
          3'd2: begin
            uop.op = ALU_SLT;
            legal = !uop.word;
          end
          3'd3: begin
            uop.op = ALU_SLTU;
            legal = !uop.word;
          end
          3'd4: begin
            uop.op = ALU_XOR;
            legal = !uop.word;
          end
          3'd5: begin
            uop.op = inst[30] ? ALU_SRA : ALU_SRL;
            uop.imm = {26'b0, inst[25:20]};
            if (uop.word) begin
              legal = (funct7 == 7'b0000000) || (funct7 == 7'b0100000);
            end else begin
              legal = (inst[31:26] == 6'b000000) || (inst[31:26] == 6'b010000);
            end
          end
          3'd6: begin
            uop.op = ALU_OR;
            legal = !uop.word;
          end
          default: begin
            uop.op = ALU_AND;
            legal = !uop.word;
          end
        endcase
      end

      // Integer register-register and RV64M
      OPC_OP, OPC_OP_32: begin
        uop.word = (opcode == OPC_OP_32);
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rs2 = {1'b0, rs2};
        uop.rs2_type = RT_INT;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_INT;
        if (funct7 == 7'b0000001) begin
          uop.unit = UNIT_MD;
          uop.op = {3'b000, funct3};
          slot = SLOT_MD;
          legal = !uop.word || (funct3 == 3'd0) || funct3[2];
        end else begin
          uop.unit = UNIT_ALU;
          pair_slot = 1'b1;
          unique case (funct3)
            3'd0: uop.op = inst[30] ? ALU_SUB : ALU_ADD;
            3'd1: uop.op = ALU_SLL;
            3'd2: uop.op = ALU_SLT;
            3'd3: uop.op = ALU_SLTU;
            3'd4: uop.op = ALU_XOR;
            3'd5: uop.op = inst[30] ? ALU_SRA : ALU_SRL;
            3'd6: uop.op = ALU_OR;
            default: uop.op = ALU_AND;
          endcase
          if (funct7 == 7'b0000000) begin
            legal = !uop.word || (funct3 == 3'd0) || (funct3 == 3'd1) || (funct3 == 3'd5);
          end else if (funct7 == 7'b0100000) begin
            legal = (funct3 == 3'd0) || (funct3 == 3'd5);
          end
        end
      end

      OPC_LUI, OPC_AUIPC: begin
        uop.unit = UNIT_ALU;
        uop.op = (opcode == OPC_LUI) ? ALU_LUI : ALU_AUIPC;
        uop.use_imm = 1'b1;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_INT;
        uop.imm = imm_u;
        pair_slot = 1'b1;
        legal = 1'b1;
      end

      // Control transfers
      OPC_BRANCH: begin
        uop.unit = UNIT_ALU;
        unique case (funct3)
          3'd0: uop.op = ALU_BEQ;
          3'd1: uop.op = ALU_BNE;
          3'd4: uop.op = ALU_BLT;
          3'd5: uop.op = ALU_BGE;
          3'd6: uop.op = ALU_BLTU;
          default: uop.op = ALU_BGEU;
        endcase
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rs2 = {1'b0, rs2};
        uop.rs2_type = RT_INT;
        uop.imm = imm_b;
        pair_slot = 1'b1;
        is_ctrl = 1'b1;
        ctrl_kind = CT_BRANCH;
        legal = (funct3 != 3'd2) && (funct3 != 3'd3);
      end

      OPC_JAL: begin
        uop.unit = UNIT_ALU;
        uop.op = ALU_JAL;
        uop.use_imm = 1'b1;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_INT;
        uop.imm = imm_j;
        pair_slot = 1'b1;
        is_ctrl = 1'b1;
        is_jal = 1'b1;
        ctrl_kind = link_rd ? CT_CALL : CT_JAL;
        legal = 1'b1;
      end

      OPC_JALR: begin
        uop.unit = UNIT_ALU;
        uop.op = ALU_JALR;
        uop.use_imm = 1'b1;
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_INT;
        uop.imm = imm_i;
        pair_slot = 1'b1;
        is_ctrl = 1'b1;
        if (link_rd) begin
          ctrl_kind = CT_CALL;
        end else if ((rd == 5'd0) && link_rs1) begin
          ctrl_kind = CT_RETURN;
        end else begin
          ctrl_kind = CT_JALR;
        end
        legal = (funct3 == 3'd0);
      end

      // Loads and stores
      OPC_LOAD, OPC_LOAD_FP: begin
        uop.unit = UNIT_LSU;
        uop.op = MEM_LOAD;
        uop.use_imm = 1'b1;
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rd = {1'b0, rd};
        uop.imm = imm_i;
        uop.mem.size = mem_size_e'(funct3[1:0]);
        slot = SLOT_LS0;
        pair_slot = 1'b1;
        is_load = 1'b1;
        if (opcode == OPC_LOAD) begin
          uop.rd_type = RT_INT;
          uop.mem.is_unsigned = funct3[2];
          legal = (funct3 != 3'd7);
        end else begin
          uop.rd_type = RT_FP;
          fp_inst = 1'b1;
          legal = (funct3 == 3'd2) || (funct3 == 3'd3);
        end
      end

      OPC_STORE, OPC_STORE_FP: begin
        uop.unit = UNIT_LSU;
        uop.op = MEM_STORE;
        uop.use_imm = 1'b1;
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rs2 = {1'b0, rs2};
        uop.imm = imm_s;
        uop.mem.size = mem_size_e'(funct3[1:0]);
        slot = SLOT_LS0;
        pair_slot = 1'b1;
        is_store = 1'b1;
        if (opcode == OPC_STORE) begin
          uop.rs2_type = RT_INT;
          legal = !funct3[2];
        end else begin
          uop.rs2_type = RT_FP;
          fp_inst = 1'b1;
          legal = (funct3 == 3'd2) || (funct3 == 3'd3);
        end
      end

      // Atomics, alone in LS0
      OPC_AMO: begin
        uop.unit = UNIT_LSU;
        uop.use_imm = 1'b1;
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_INT;
        uop.rs2 = {1'b0, rs2};
        uop.rs2_type = RT_INT;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_INT;
        uop.mem.size = mem_size_e'(funct3[1:0]);
        uop.mem.aq = inst[26];
        uop.mem.rl = inst[25];
        slot = SLOT_LS0;
        is_system = 1'b1;
        legal = (funct3 == 3'd2) || (funct3 == 3'd3);
        unique case (funct5)
          5'b00010: begin
            uop.op = MEM_LR;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            legal = legal && (rs2 == 5'd0);
          end
          5'b00011: uop.op = MEM_SC;
          5'b00001: uop.op = MEM_AMOSWAP;
          5'b00000: uop.op = MEM_AMOADD;
          5'b00100: uop.op = MEM_AMOXOR;
          5'b01100: uop.op = MEM_AMOAND;
          5'b01000: uop.op = MEM_AMOOR;
          5'b10000: uop.op = MEM_AMOMIN;
          5'b10100: uop.op = MEM_AMOMAX;
          5'b11000: uop.op = MEM_AMOMINU;
          5'b11100: uop.op = MEM_AMOMAXU;
          default: legal = 1'b0;
        endcase
      end

      // Fused multiply-add
      OPC_MADD, OPC_MSUB, OPC_NMSUB, OPC_NMADD: begin
        uop.unit = UNIT_FPU;
        uop.op = OP_W'(FP_MADD) + OP_W'(opcode[3:2]);
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_FP;
        uop.rs2 = {1'b0, rs2};
        uop.rs2_type = RT_FP;
        uop.rs3 = {1'b0, rs3};
        uop.rs3_type = RT_FP;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_FP;
        uop.fp.fmt = fp_fmt_e'(fmt[0]);
        uop.fp.src_fmt = fp_fmt_e'(fmt[0]);
        uop.fp.rm = funct3;
        slot = SLOT_FP0;
        pair_slot = 1'b1;
        fp_inst = 1'b1;
        legal = fmt_ok && rm_ok;
      end

      OPC_OP_FP: begin
        uop.unit = UNIT_FPU;
        uop.rs1 = {1'b0, rs1};
        uop.rs1_type = RT_FP;
        uop.rs2 = {1'b0, rs2};
        uop.rs2_type = RT_FP;
        uop.rd = {1'b0, rd};
        uop.rd_type = RT_FP;
        uop.fp.fmt = fp_fmt_e'(fmt[0]);
        uop.fp.src_fmt = fp_fmt_e'(fmt[0]);
        uop.fp.rm = funct3;
        slot = SLOT_FP0;
        pair_slot = 1'b1;
        fp_inst = 1'b1;
        unique case (funct5)
          5'b00000: begin
            uop.op = FP_ADD;
            legal = fmt_ok && rm_ok;
          end
          5'b00001: begin
            uop.op = FP_SUB;
            legal = fmt_ok && rm_ok;
          end
          5'b00010: begin
            uop.op = FP_MUL;
            legal = fmt_ok && rm_ok;
          end
          5'b00011: begin
            uop.op = FP_DIV;
            legal = fmt_ok && rm_ok;
          end
          5'b01011: begin
            uop.op = FP_SQRT;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            legal = fmt_ok && rm_ok && (rs2 == 5'd0);
          end
          5'b00100: begin
            uop.op = OP_W'(FP_SGNJ) + OP_W'(funct3[1:0]);
            legal = fmt_ok && (funct3 <= 3'd2);
          end
          5'b00101: begin
            uop.op = funct3[0] ? FP_MAX : FP_MIN;
            legal = fmt_ok && (funct3 <= 3'd1);
          end
          5'b01000: begin
            uop.op = FP_CVT_FF;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            uop.fp.src_fmt = fp_fmt_e'(rs2[0]);
            if (fmt == 2'b00) begin
              legal = (rs2 == 5'd1) && rm_ok;
            end else begin
              legal = (fmt == 2'b01) && (rs2 == 5'd0);
            end
          end
          5'b10100: begin
            uop.rd_type = RT_INT;
            unique case (funct3)
              3'd0: uop.op = FP_LE;
              3'd1: uop.op = FP_LT;
              default: uop.op = FP_EQ;
            endcase
            legal = fmt_ok && (funct3 <= 3'd2);
          end
          5'b11000: begin
            uop.op = FP_CVT_IF;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            uop.rd_type = RT_INT;
            uop.fp.int_long = rs2[1];
            uop.fp.int_unsigned = rs2[0];
            legal = fmt_ok && rm_ok && (rs2[4:2] == 3'b000);
          end
          5'b11010: begin
            uop.op = FP_CVT_FI;
            uop.rs1_type = RT_INT;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            uop.fp.int_long = rs2[1];
            uop.fp.int_unsigned = rs2[0];
            legal = fmt_ok && rm_ok && (rs2[4:2] == 3'b000);
          end
          5'b11100: begin
            uop.op = funct3[0] ? FP_CLASS : FP_MV_XF;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            uop.rd_type = RT_INT;
            legal = fmt_ok && (rs2 == 5'd0) && (funct3 <= 3'd1);
          end
          5'b11110: begin
            uop.op = FP_MV_FX;
            uop.rs1_type = RT_INT;
            uop.rs2 = '0;
            uop.rs2_type = RT_NONE;
            legal = fmt_ok && (rs2 == 5'd0) && (funct3 == 3'd0);
          end
          default: legal = 1'b0;
        endcase
      end

      // Fences, alone in ALU0
      OPC_MISC_MEM: begin
        uop.unit = UNIT_SYS;
        uop.op = funct3[0] ? SYS_FENCE_I : SYS_FENCE;
        uop.imm = funct3[0] ? 32'd0 : {20'd0, inst[31:20]};
        is_system = 1'b1;
        legal = (funct3 <= 3'd1);
      end

      // CSR access and privileged instructions, alone in ALU0
      OPC_SYSTEM: begin
        uop.unit = UNIT_SYS;
        is_system = 1'b1;
        if (funct3 == 3'd0) begin
          if (inst == INST_ECALL) begin
            uop.op = SYS_ECALL;
            legal = 1'b1;
          end else if (inst == INST_EBREAK) begin
            uop.op = SYS_EBREAK;
            legal = 1'b1;
          end else if (inst == INST_MRET) begin
            uop.op = SYS_MRET;
            legal = (priv == PRIV_M);
          end else if (inst == INST_SRET) begin
            uop.op = SYS_SRET;
            legal = (priv == PRIV_M) || ((priv == PRIV_S) && !trap_sret);
          end else if (inst == INST_WFI) begin
            uop.op = SYS_WFI;
            legal = (priv == PRIV_M) || ((priv == PRIV_S) && !timeout_wait);
          end else if ((funct7 == 7'b0001001) && (rd == 5'd0)) begin
            uop.op = SYS_SFENCE_VMA;
            uop.rs1 = {1'b0, rs1};
            uop.rs1_type = RT_INT;
            uop.rs2 = {1'b0, rs2};
            uop.rs2_type = RT_INT;
            legal = (priv == PRIV_M) || ((priv == PRIV_S) && !trap_vm);
          end
        end else begin
          uop.op = {4'b0000, funct3[1:0] - 2'd1};
          uop.imm = {20'd0, inst[31:20]};
          uop.rs1 = {1'b0, rs1};
          uop.rs1_type = funct3[2] ? RT_NONE : RT_INT;
          uop.use_imm = funct3[2];
          uop.rd = {1'b0, rd};
          uop.rd_type = RT_INT;
          legal = (funct3 != 3'd4);
          if ((inst[31:20] == CSR_FFLAGS) || (inst[31:20] == CSR_FRM) ||
              (inst[31:20] == CSR_FCSR)) begin
            fp_inst = 1'b1;
          end
        end
      end

      default: legal = 1'b0;
    endcase

    // FP state off: every FP instruction and FP CSR access is illegal
    if (fp_inst && fs_off) begin
      legal = 1'b0;
    end

    // An integer destination of x0 writes nothing
    if ((uop.rd_type == RT_INT) && (uop.rd == '0)) begin
      uop.rd_type = RT_NONE;
    end
  end

endmodule
