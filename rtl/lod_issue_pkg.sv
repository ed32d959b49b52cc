// Internal types and helpers of the issue unit
package lod_issue_pkg;

  import lod_pkg::*;

  localparam int unsigned NUM_OPERANDS = 3;

  // Operand positions inside a slot
  localparam int unsigned OPND_A = 0;
  localparam int unsigned OPND_B = 1;
  localparam int unsigned OPND_C = 2;

  // Bypass sources: the stages IS to W, then the write register
  localparam int unsigned NUM_SOURCES = NUM_STAGES + 1;
  localparam int unsigned SRC_WR = NUM_STAGES;

  // Producer of an operand, one-hot in stage and slot, zero for a register read
  typedef struct packed {
    logic [NUM_SOURCES-1:0] stage;
    logic [NUM_SLOTS-1:0]   slot;
  } select_t;

  // A register value as a port or the bypass returns it
  typedef struct packed {
    logic [XLEN-1:0]  data;
    logic             invalid;
  } value_t;

  typedef struct packed {
    logic [XLEN-1:0]  data;
    logic             ready;
    logic             invalid;
  } bypass_t;

  // One slot's result as it travels with its producer
  typedef struct packed {
    logic [XLEN-1:0]  data;
    logic             ready;
    logic             pending;
    logic             invalid;
    logic             seen;
    excp_t            fault;
    logic [4:0]       flags;
  } result_t;

  // Per-bundle state that is created after issue
  typedef struct packed {
    logic             ctrl_taken;
    logic [XLEN-1:0]  ctrl_target;
    logic [XLEN-1:0]  sys_b;
  } stage_extra_t;

  typedef result_t [NUM_STAGES-1:0][NUM_SLOTS-1:0] result_array_t;
  typedef select_t [NUM_SLOTS-1:0][NUM_OPERANDS-1:0] slot_selects_t;
  typedef value_t [NUM_SLOTS-1:0][NUM_OPERANDS-1:0] slot_values_t;

  function automatic logic load_store_slot(input int unsigned slot);
    return slot == int'(SLOT_LS0) || slot == int'(SLOT_LS1);
  endfunction

  function automatic logic fp_slot(input int unsigned slot);
    return slot == int'(SLOT_FP0) || slot == int'(SLOT_FP1);
  endfunction

  // Read stage of each operand position
  function automatic logic [3:0] read_stage(input int unsigned slot, input int unsigned opnd);
    if (load_store_slot(slot)) begin
      return (opnd == OPND_A) ? ST_E1 : ST_E5;
    end
    return ST_E4;
  endfunction

  // Files an operand position can name, in either decoder
  function automatic logic reads_int_file(input int unsigned slot, input int unsigned opnd);
    if (fp_slot(slot)) begin
      return opnd == OPND_A;
    end
    return opnd != OPND_C;
  endfunction

  function automatic logic reads_fp_file(input int unsigned slot, input int unsigned opnd);
    if (fp_slot(slot)) begin
      return 1'b1;
    end
    return load_store_slot(slot) && opnd == OPND_B;
  endfunction

  // Stage and slot pairs where a result can be ready while the operand is in
  // its read stage; FP-only operands skip the slots that write integers only
  function automatic logic source_listed(input int unsigned slot, input int unsigned opnd,
                                         input int unsigned stage, input int unsigned producer);
    logic fp_only;
    logic producer_ls;
    logic producer_alu;
    fp_only = !reads_int_file(slot, opnd);
    producer_ls = load_store_slot(producer);
    producer_alu = producer == int'(SLOT_ALU0) || producer == int'(SLOT_ALU1);
    if (stage < int'(read_stage(slot, opnd)) || stage < int'(ST_E3)) begin
      return 1'b0;
    end
    if (fp_only && !producer_ls && !fp_slot(producer)) begin
      return 1'b0;
    end
    if (stage == int'(ST_E3)) begin
      return producer_ls;
    end
    if (stage == int'(ST_E4)) begin
      return producer_ls || (producer_alu && read_stage(slot, opnd) == ST_E1);
    end
    return 1'b1;
  endfunction

  // The helpers below take a whole micro-op and read a few of its fields
  /* verilator lint_off UNUSEDSIGNAL */

  // Register written by a micro-op, x0 excluded
  function automatic logic writes_register(input uop_t uop);
    return uop.valid && (uop.rd_type == RT_FP || (uop.rd_type == RT_INT && uop.rd != '0));
  endfunction

  function automatic logic [REG_W-1:0] operand_register(input uop_t uop, input int unsigned opnd);
    case (opnd)
      OPND_A:  return uop.rs1;
      OPND_B:  return uop.rs2;
      default: return uop.rs3;
    endcase
  endfunction

  function automatic reg_type_e operand_type(input uop_t uop, input int unsigned opnd);
    case (opnd)
      OPND_A:  return uop.rs1_type;
      OPND_B:  return uop.rs2_type;
      default: return uop.rs3_type;
    endcase
  endfunction

  // CSR immediates arrive in the rs1 field and never read a register
  function automatic logic system_immediate(input uop_t uop, input int unsigned slot,
                                            input int unsigned opnd);
    return slot == int'(SLOT_ALU0) && opnd == OPND_A && uop.unit == UNIT_SYS && uop.use_imm;
  endfunction

  // Only the FP slots have a third operand
  function automatic logic operand_used(input uop_t uop, input int unsigned slot,
                                        input int unsigned opnd);
    return uop.valid && operand_type(uop, opnd) != RT_NONE && !system_immediate(uop, slot, opnd) &&
      (opnd != OPND_C || fp_slot(slot));
  endfunction

  function automatic logic is_int_divide(input uop_t uop);
    return uop.valid && uop.unit == UNIT_MD && uop.op >= OP_W'(MD_DIV);
  endfunction

  function automatic logic is_fp_divsqrt(input uop_t uop);
    return uop.valid && uop.unit == UNIT_FPU && (uop.op == OP_W'(FP_DIV) || uop.op == OP_W'(FP_SQRT));
  endfunction

  function automatic logic writes_memory(input uop_t uop);
    return uop.valid && uop.unit == UNIT_LSU && uop.op != OP_W'(MEM_LOAD) && uop.op != OP_W'(MEM_LR);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Write register entry that writes a register; at most one matches
  function automatic logic write_hit(input reg_write_t write, input logic [REG_W-1:0] register,
                                     input reg_type_e register_type);
    return write.valid && write.rd_type == register_type && write.rd == register;
  endfunction

  function automatic logic [NUM_SLOTS-1:0] write_match(input reg_write_t [NUM_SLOTS-1:0] writes,
                                                       input logic [REG_W-1:0] register,
                                                       input reg_type_e register_type);
    logic [NUM_SLOTS-1:0] match;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      match[k] = write_hit(writes[k], register, register_type);
    end
    return match;
  endfunction

  // Only data and invalid bit are taken from the entries
  function automatic value_t write_value(input reg_write_t [NUM_SLOTS-1:0] writes,
                                         input logic [NUM_SLOTS-1:0] match);
    value_t value;
    value = '0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (match[k]) begin
        value.data = value.data | writes[k].data;
        value.invalid = value.invalid | writes[k].data_invalid;
      end
    end
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
