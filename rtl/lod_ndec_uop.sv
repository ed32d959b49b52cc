// One native micro-op word to one micro-op, for the class of its slot
module lod_ndec_uop
  import lod_pkg::*;
#(
  parameter slot_e SLOT = SLOT_ALU0
) (
  input  logic [31:0] word,
  input  logic [31:0] extension,
  input  logic [2:0]  frm,
  input  logic        firmware,
  output uop_t        uop,
  output logic        legal,
  output logic        is_ctrl,
  output logic        is_jal,
  output logic        is_exit,
  output logic        is_system,
  output ctrl_kind_e  ctrl_kind
);

  localparam logic [2:0] OPC_SYS_GROUP = 3'b111;
  localparam logic [5:0] LINK_A = 6'd1;
  localparam logic [5:0] LINK_B = 6'd5;

  logic        has_ext;
  logic        modifier;
  logic [5:0]  opcode;
  logic [5:0]  rd;
  logic [5:0]  rs1;
  logic [5:0]  rs2;
  logic [5:0]  function_bits;
  logic [31:0] imm_short_i;
  logic [31:0] imm_short_s;
  logic        link_rd;
  logic        link_rs1;
  logic        rounds;
  logic        rm_ok;
  logic [4:0]  alu_op;

  assign has_ext = word[0];
  assign modifier = word[1];
  assign opcode = word[7:2];
  assign rd = word[13:8];
  assign rs1 = word[19:14];
  assign rs2 = word[25:20];
  assign function_bits = word[31:26];
  assign imm_short_i = {{20{word[31]}}, word[31:20]};
  assign imm_short_s = {{20{word[31]}}, word[31:26], word[13:8]};
  assign link_rd = (rd == LINK_A) || (rd == LINK_B);
  assign link_rs1 = (rs1 == LINK_A) || (rs1 == LINK_B);
  assign alu_op = opcode[4:0];

  always_comb begin
    uop = '0;
    uop.valid = 1'b1;
    legal = 1'b0;
    is_ctrl = 1'b0;
    is_jal = 1'b0;
    is_exit = 1'b0;
    is_system = 1'b0;
    ctrl_kind = CT_NONE;
    rounds = 1'b0;
    rm_ok = 1'b1;

    unique case (SLOT)

      // ALU and firmware operations
      SLOT_ALU0, SLOT_ALU1: begin
        if (opcode[5:3] == OPC_SYS_GROUP) begin
          uop.unit = UNIT_SYS;
          is_system = 1'b1;
          legal = (SLOT == SLOT_ALU0) && firmware && !has_ext;
          if (opcode[2:0] <= 3'd2) begin
            uop.op = {4'b0000, opcode[1:0]};
            uop.imm = {20'd0, word[31:20]};
            uop.use_imm = modifier;
            uop.rs1 = rs1;
            uop.rs1_type = modifier ? RT_NONE : RT_INT;
            uop.rd = rd;
            uop.rd_type = RT_INT;
          end else begin
            uop.op = OP_W'(SYS_UINT_RETURN) + OP_W'(opcode[2:0] - 3'd3);
            legal = legal && !modifier;
            if (opcode[2:0] != 3'd3) begin
              uop.rs1 = rs1;
              uop.rs1_type = RT_INT;
            end
          end
        end else begin
          uop.unit = UNIT_ALU;
          uop.op = {1'b0, alu_op};
          uop.word = opcode[5];
          uop.rs1 = rs1;
          uop.rs1_type = RT_INT;
          uop.rs2 = rs2;
          uop.rs2_type = RT_INT;
          uop.rd = rd;
          uop.rd_type = RT_INT;
          uop.imm = has_ext ? extension : imm_short_i;
          uop.use_imm = has_ext || modifier;
          unique case (alu_op)

            // Immediate optional
            5'd0, 5'd2, 5'd3, 5'd4, 5'd5, 5'd6, 5'd7, 5'd8, 5'd9: begin
              legal = !(has_ext && modifier);
              if (opcode[5]) begin
                legal = legal && ((alu_op == 5'd0) || (alu_op == 5'd2) || (alu_op == 5'd6) ||
                                  (alu_op == 5'd7));
              end
            end

            // No immediate
            5'd1, 5'd12: begin
              legal = !has_ext && !modifier && (!opcode[5] || (alu_op == 5'd1));
              uop.use_imm = 1'b0;
              uop.imm = '0;
              if (alu_op == 5'd12) begin
                uop.rs2_type = RT_NONE;
              end
            end

            // Immediate required
            5'd10, 5'd11: begin
              legal = (has_ext != modifier) && !opcode[5];
              uop.rs1_type = RT_NONE;
            end

            // Compare and branch
            5'd16, 5'd17, 5'd18, 5'd19, 5'd20, 5'd21: begin
              legal = has_ext && !modifier && !opcode[5] && (rd == '0);
              uop.use_imm = 1'b0;
              uop.rd_type = RT_NONE;
              is_ctrl = 1'b1;
              ctrl_kind = CT_BRANCH;
            end

            // Direct native branch
            5'd22: begin
              legal = has_ext && !modifier && !opcode[5];
              uop.rs1_type = RT_NONE;
              is_ctrl = 1'b1;
              is_jal = 1'b1;
              ctrl_kind = link_rd ? CT_CALL : CT_JAL;
            end

            // Indirect native branch
            5'd23: begin
              legal = !(has_ext && modifier) && !opcode[5];
              uop.use_imm = 1'b1;
              is_ctrl = 1'b1;
              if (link_rd) begin
                ctrl_kind = CT_CALL;
              end else if ((rd == '0) && link_rs1) begin
                ctrl_kind = CT_RETURN;
              end else begin
                ctrl_kind = CT_JALR;
              end
            end

            // Exit to a guest address
            5'd24: begin
              legal = !(has_ext && modifier) && !opcode[5] && (rd == '0);
              uop.use_imm = 1'b1;
              uop.rd_type = RT_NONE;
              is_ctrl = 1'b1;
              is_exit = 1'b1;
              ctrl_kind = CT_EXIT;
            end

            default: legal = 1'b0;
          endcase
          if (uop.use_imm) begin
            uop.rs2_type = RT_NONE;
          end
          if (!uop.use_imm && !is_ctrl) begin
            uop.imm = '0;
          end
          if (!has_ext && !modifier) begin
            uop.imm = '0;
          end
        end
      end

      // Multiply and divide
      SLOT_MD: begin
        uop.unit = UNIT_MD;
        uop.op = {3'b000, opcode[2:0]};
        uop.word = opcode[5];
        uop.rs1 = rs1;
        uop.rs1_type = RT_INT;
        uop.rs2 = rs2;
        uop.rs2_type = RT_INT;
        uop.rd = rd;
        uop.rd_type = RT_INT;
        legal = !has_ext && !modifier && (opcode[4:3] == 2'b00) &&
                (!opcode[5] || (opcode[2:0] == 3'd0) || opcode[2]);
      end

      // FP, with the fused multiply-add form selected by R4
      SLOT_FP0, SLOT_FP1: begin
        uop.unit = UNIT_FPU;
        uop.rs1 = rs1;
        uop.rs1_type = RT_FP;
        uop.rs2 = rs2;
        uop.rs2_type = RT_FP;
        uop.rd = rd;
        uop.rd_type = RT_FP;
        if (modifier) begin
          uop.op = OP_W'(FP_MADD) + OP_W'(opcode[1:0]);
          uop.fp.fmt = fp_fmt_e'(opcode[2]);
          uop.fp.src_fmt = fp_fmt_e'(opcode[2]);
          uop.fp.rm = opcode[5:3];
          uop.rs3 = function_bits;
          uop.rs3_type = RT_FP;
          rounds = 1'b1;
          legal = 1'b1;
        end else begin
          uop.op = {1'b0, opcode[4:0]};
          uop.fp.fmt = fp_fmt_e'(opcode[5]);
          uop.fp.src_fmt = fp_fmt_e'(opcode[5]);
          uop.fp.rm = function_bits[2:0];
          legal = 1'b1;
          unique case (opcode[4:0])
            5'd0, 5'd1, 5'd2, 5'd7: rounds = 1'b1;
            5'd8: begin
              rounds = 1'b1;
              uop.rs2_type = RT_NONE;
            end
            5'd9, 5'd10, 5'd11, 5'd12, 5'd13: rounds = 1'b0;
            5'd14: begin
              uop.rs2_type = RT_NONE;
              uop.fp.src_fmt = fp_fmt_e'(function_bits[3]);
              rounds = (fp_fmt_e'(opcode[5]) == FMT_S);
            end
            5'd15: begin
              uop.rs2_type = RT_NONE;
              uop.rd_type = RT_INT;
              uop.fp.int_unsigned = function_bits[4];
              uop.fp.int_long = function_bits[5];
              rounds = 1'b1;
            end
            5'd16: begin
              uop.rs1_type = RT_INT;
              uop.rs2_type = RT_NONE;
              uop.fp.int_unsigned = function_bits[4];
              uop.fp.int_long = function_bits[5];
              rounds = 1'b1;
            end
            5'd17, 5'd22: begin
              uop.rs2_type = RT_NONE;
              uop.rd_type = RT_INT;
            end
            5'd18: begin
              uop.rs1_type = RT_INT;
              uop.rs2_type = RT_NONE;
            end
            5'd19, 5'd20, 5'd21: uop.rd_type = RT_INT;
            default: legal = 1'b0;
          endcase
        end
        if (rounds) begin
          rm_ok = (uop.fp.rm != 3'd5) && (uop.fp.rm != 3'd6) &&
                  ((uop.fp.rm != 3'd7) || (frm <= 3'd4));
        end
        legal = legal && !has_ext && rm_ok;
      end

      // Loads and stores
      default: begin
        uop.unit = UNIT_LSU;
        uop.op = opcode[5] ? MEM_STORE : MEM_LOAD;
        uop.use_imm = 1'b1;
        uop.rs1 = rs1;
        uop.rs1_type = RT_INT;
        uop.mem.size = mem_size_e'(opcode[1:0]);
        uop.mem.is_unsigned = opcode[2];
        uop.mem.native_class = opcode[4];
        if (opcode[5]) begin
          uop.rs2 = rs2;
          uop.rs2_type = opcode[3] ? RT_FP : RT_INT;
          uop.imm = imm_short_s;
        end else begin
          uop.rd = rd;
          uop.rd_type = opcode[3] ? RT_FP : RT_INT;
          uop.imm = imm_short_i;
        end
        if (modifier) begin
          uop.imm = {{16{extension[31]}}, extension[31:16]};
          uop.mem.protect = !opcode[5];
          uop.mem.alias_index = extension[ALIAS_INDEX_W-1:0];
          uop.mem.check = opcode[5];
          uop.mem.check_mask = opcode[5] ? extension[ALIAS_ENTRIES-1:0] : '0;
        end else if (has_ext) begin
          uop.imm = extension;
        end
        if (!uop.mem.protect) begin
          uop.mem.alias_index = '0;
        end
        legal = (has_ext || !modifier) &&
                !(opcode[2] && (opcode[5] || (opcode[1:0] == SIZE_D))) &&
                !(opcode[3] && (opcode[2] || !opcode[1]));
      end
    endcase

    if ((uop.rd_type == RT_INT) && (uop.rd == '0)) begin
      uop.rd_type = RT_NONE;
    end
    if (uop.rd_type == RT_NONE) begin
      uop.rd = '0;
    end
    if (uop.rs1_type == RT_NONE && !(uop.unit == UNIT_SYS && uop.use_imm)) begin
      uop.rs1 = '0;
    end
    if (uop.rs2_type == RT_NONE) begin
      uop.rs2 = '0;
    end
  end

endmodule
