// Transaction-level reference model of native bundles, commit and rollback
package lod_native_model_pkg;
  import lod_pkg::*;
  import lod_native_pkg::*;

  typedef enum int {
    MODEL_NONE,
    MODEL_COMMIT,
    MODEL_ROLLBACK,
    MODEL_EXIT,
    MODEL_FIRMWARE_EXCEPTION,
    MODEL_UNSUPPORTED
  } model_event_e;

  typedef struct {
    model_event_e      kind;
    bit                interrupt;
    cause_e            cause;
    logic [XLEN-1:0]   address;
    string             detail;
  } model_result_t;

  function automatic model_result_t no_event();
    model_result_t result;
    result.kind = MODEL_NONE;
    result.interrupt = 1'b0;
    result.cause = EXC_ILLEGAL_INST;
    result.address = '0;
    result.detail = "";
    return result;
  endfunction

  typedef struct {
    logic [XLEN-1:0]   address;
    int unsigned       size;
    logic [63:0]       data;
    logic [REGION_W-1:0] region;
  } gated_store_t;

  typedef struct {
    bit                valid;
    logic [XLEN-1:0]   address;
    int unsigned       size;
    logic [REGION_W-1:0] region;
  } alias_entry_t;

  typedef struct {
    reg_type_e         kind;
    logic [REG_W-1:0]  rd;
    logic [63:0]       value;
  } reg_update_t;

  class lod_native_model;
    // Working state
    logic [63:0]         x[NUM_WORK_REGS];
    logic [63:0]         f[NUM_WORK_REGS];
    logic [4:0]          fflags;
    logic [2:0]          frm;
    logic [XLEN-1:0]     native_pc;
    logic [XLEN-1:0]     guest_pc;
    bit                  native_mode;
    bit                  firmware;
    logic [63:0]         minstret;
    logic [REGION_W-1:0] region;

    // Memory as committed stores left it, the gated stores and the alias table
    logic [7:0]          memory[logic [PADDR_W-1:0]];
    gated_store_t        gated[$];
    alias_entry_t        alias_table[ALIAS_ENTRIES];

    // Translation cache range for the guest-class access check
    logic [PADDR_W-1:0]  tc_base;
    logic [PADDR_W-1:0]  tc_mask;

    // Checkpoint
    logic [63:0]         shadow_x[NUM_ARCH_REGS];
    logic [63:0]         shadow_f[NUM_ARCH_REGS];
    logic [4:0]          shadow_fflags;
    logic [2:0]          shadow_frm;
    logic [XLEN-1:0]     checkpoint_guest_pc;
    logic [XLEN-1:0]     checkpoint_native;

    int unsigned         bundles;
    int unsigned         commits;
    int unsigned         rollbacks;

    // Beside the core: bytes the model has not seen written are learned from the
    // core's load results, and operations it does not model take the core's value
    bit                  learn_loads;
    bit                  given_valid[NUM_SLOTS];
    logic [63:0]         given_value[NUM_SLOTS];
    reg_update_t         last_updates[$];
    int unsigned         learned_loads;
    int unsigned         given_results;

    function new();
      reset();
    endfunction

    function void reset();
      foreach (x[i]) x[i] = '0;
      foreach (f[i]) f[i] = '0;
      fflags = '0;
      frm = '0;
      native_pc = '0;
      guest_pc = '0;
      native_mode = 1'b0;
      firmware = 1'b0;
      minstret = '0;
      region = '0;
      memory.delete();
      gated.delete();
      foreach (alias_table[i]) alias_table[i].valid = 1'b0;
      tc_base = '0;
      tc_mask = '0;
      bundles = 0;
      commits = 0;
      rollbacks = 0;
      learn_loads = 1'b0;
      foreach (given_valid[i]) given_valid[i] = 1'b0;
      learned_loads = 0;
      given_results = 0;
      take_checkpoint('0, '0);
    endfunction

    // Enter native mode at a routine, as a lookup hit does, with the current state as checkpoint
    function void enter_native(logic [XLEN-1:0] native_address, logic [XLEN-1:0] guest_address);
      native_mode = 1'b1;
      native_pc = native_address;
      guest_pc = guest_address;
      take_checkpoint(guest_address, native_address);
    endfunction

    // -------------------------------------------------------------------------
    // Memory
    // -------------------------------------------------------------------------

    function logic [7:0] read_committed_byte(logic [PADDR_W-1:0] address);
      if (memory.exists(address)) return memory[address];
      return 8'h00;
    endfunction

    function void write_byte(logic [PADDR_W-1:0] address, logic [7:0] value);
      memory[address] = value;
    endfunction

    function void write_word(logic [PADDR_W-1:0] address, logic [31:0] value);
      for (int i = 0; i < 4; i++) write_byte(address + PADDR_W'(i), value[8*i +: 8]);
    endfunction

    function void write_dword(logic [PADDR_W-1:0] address, logic [63:0] value);
      for (int i = 0; i < 8; i++) write_byte(address + PADDR_W'(i), value[8*i +: 8]);
    endfunction

    function logic [63:0] read_committed(logic [PADDR_W-1:0] address, int unsigned size);
      logic [63:0] value;
      value = '0;
      for (int i = 0; i < int'(size); i++) value[8*i +: 8] = read_committed_byte(address + PADDR_W'(i));
      return value;
    endfunction

    function void load_routine(lod_native_routine routine);
      foreach (routine.image[i]) write_word(routine.base + PADDR_W'(4 * i), routine.image[i]);
    endfunction

    function bit in_tc_range(logic [XLEN-1:0] address);
      if (tc_mask == 0) return 1'b0;
      return (address[PADDR_W-1:0] & tc_mask) == (tc_base & tc_mask);
    endfunction

    // -------------------------------------------------------------------------
    // Checkpoint, commit and rollback
    // -------------------------------------------------------------------------

    function void take_checkpoint(logic [XLEN-1:0] next_guest_pc, logic [XLEN-1:0] next_native);
      for (int i = 0; i < NUM_ARCH_REGS; i++) begin
        shadow_x[i] = x[i];
        shadow_f[i] = f[i];
      end
      shadow_fflags = fflags;
      shadow_frm = frm;
      checkpoint_guest_pc = next_guest_pc;
      checkpoint_native = next_native;
    endfunction

    // The gated stores and alias entries of the region become permanent
    function void commit_region(logic [XLEN-1:0] next_guest_pc, logic [XLEN-1:0] next_native,
                                logic [7:0] guest_count);
      take_checkpoint(next_guest_pc, next_native);
      minstret += 64'(guest_count);
      while (gated.size() != 0 && gated[0].region == region) begin
        gated_store_t entry;
        entry = gated.pop_front();
        for (int i = 0; i < int'(entry.size); i++) write_byte(entry.address[PADDR_W-1:0] + PADDR_W'(i), entry.data[8*i +: 8]);
      end
      foreach (alias_table[i]) if (alias_table[i].region == region) alias_table[i].valid = 1'b0;
      region++;
      commits++;
    endfunction

    // Restore the checkpoint, discard the gated stores and continue in guest mode
    function model_result_t rollback(cause_e cause, string detail = "");
      model_result_t result;
      result = no_event();
      for (int i = 1; i < NUM_ARCH_REGS; i++) begin
        x[i] = shadow_x[i];
        f[i] = shadow_f[i];
      end
      f[0] = shadow_f[0];
      fflags = shadow_fflags;
      frm = shadow_frm;
      gated.delete();
      foreach (alias_table[i]) alias_table[i].valid = 1'b0;
      native_mode = 1'b0;
      guest_pc = checkpoint_guest_pc;
      region++;
      rollbacks++;
      result.kind = MODEL_ROLLBACK;
      result.cause = cause;
      result.address = checkpoint_guest_pc;
      result.detail = detail;
      return result;
    endfunction

    // An interrupt in native mode rolls the region back first
    function model_result_t interrupt();
      model_result_t result;
      result = no_event();
      if (native_mode && !firmware) begin
        result = rollback(EXC_ILLEGAL_INST, "interrupt");
        result.interrupt = 1'b1;
      end
      return result;
    endfunction

    function model_result_t fault(cause_e cause, logic [XLEN-1:0] address, string detail);
      model_result_t result;
      result = no_event();
      if (firmware) begin
        result.kind = MODEL_FIRMWARE_EXCEPTION;
        result.cause = cause;
        result.address = address;
        result.detail = detail;
        return result;
      end
      return rollback(cause, detail);
    endfunction

    // -------------------------------------------------------------------------
    // Execution
    // -------------------------------------------------------------------------

    function model_result_t step();
      logic [31:0] words[$];
      for (int i = 0; i < MAX_BUNDLE_WORDS; i++) begin
        words.push_back(read_committed(native_pc[PADDR_W-1:0] + PADDR_W'(4 * i), 4));
      end
      return execute_words(words, native_pc);
    endfunction

    function model_result_t execute_words(logic [31:0] words[$], logic [XLEN-1:0] pc);
      bundle_t bundle;
      decode_info_t info;
      while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
      bundle = decode_bundle(words, pc, firmware, frm, info);
      if (info.illegal) return fault(EVT_ILLEGAL_BUNDLE, pc, info.reason);
      return execute(bundle);
    endfunction

    static function logic [63:0] extend(logic [63:0] value, int unsigned size, bit is_unsigned);
      case (size)
        1: return is_unsigned ? {56'd0, value[7:0]} : {{56{value[7]}}, value[7:0]};
        2: return is_unsigned ? {48'd0, value[15:0]} : {{48{value[15]}}, value[15:0]};
        4: return is_unsigned ? {32'd0, value[31:0]} : {{32{value[31]}}, value[31:0]};
        default: return value;
      endcase
    endfunction

    static function bit overlaps(logic [XLEN-1:0] a, int unsigned a_size, logic [XLEN-1:0] b, int unsigned b_size);
      return a < b + XLEN'(b_size) && b < a + XLEN'(a_size);
    endfunction

    // Load through the gated stores: forward from the youngest overlapping store when it
    // covers every byte, otherwise a gated overlap cannot be served and rolls back
    function bit read_data(logic [XLEN-1:0] address, int unsigned size, output logic [63:0] value);
      for (int i = gated.size() - 1; i >= 0; i--) begin
        if (overlaps(address, size, gated[i].address, gated[i].size)) begin
          if (address >= gated[i].address && address + XLEN'(size) <= gated[i].address + XLEN'(gated[i].size)) begin
            value = gated[i].data >> (8 * (address - gated[i].address));
            value = extend(value, size, 1'b1);
            return 1'b1;
          end
          return 1'b0;
        end
      end
      value = read_committed(address[PADDR_W-1:0], size);
      return 1'b1;
    endfunction

    function bit known(logic [XLEN-1:0] address, int unsigned size);
      for (int i = 0; i < int'(size); i++) begin
        if (!memory.exists(address[PADDR_W-1:0] + PADDR_W'(i))) return 1'b0;
      end
      return 1'b1;
    endfunction

    function bit gated_overlap(logic [XLEN-1:0] address, int unsigned size);
      foreach (gated[i]) if (overlaps(address, size, gated[i].address, gated[i].size)) return 1'b1;
      return 1'b0;
    endfunction

    static function logic [63:0] alu(uop_t uop, logic [63:0] a, logic [63:0] b, logic [XLEN-1:0] pc);
      logic [63:0] result;
      logic [5:0] shift;
      shift = uop.word ? {1'b0, b[4:0]} : b[5:0];
      case (alu_op_e'(uop.op))
        ALU_ADD: result = a + b;
        ALU_SUB: result = a - b;
        ALU_SLL: result = uop.word ? 64'(a[31:0] << shift) : a << shift;
        ALU_SLT: result = 64'($signed(a) < $signed(b));
        ALU_SLTU: result = 64'(a < b);
        ALU_XOR: result = a ^ b;
        ALU_SRL: result = uop.word ? 64'(a[31:0] >> shift) : a >> shift;
        ALU_SRA: result = uop.word ? 64'($signed(a[31:0]) >>> shift) : 64'($signed(a) >>> shift);
        ALU_OR: result = a | b;
        ALU_AND: result = a & b;
        ALU_LUI: result = b;
        ALU_AUIPC: result = pc + b;
        ALU_PASS_A: result = a;
        default: result = '0;
      endcase
      if (uop.word) result = {{32{result[31]}}, result[31:0]};
      return result;
    endfunction

    static function bit branch_taken(alu_op_e op, logic [63:0] a, logic [63:0] b);
      case (op)
        ALU_BEQ: return a == b;
        ALU_BNE: return a != b;
        ALU_BLT: return $signed(a) < $signed(b);
        ALU_BGE: return $signed(a) >= $signed(b);
        ALU_BLTU: return a < b;
        ALU_BGEU: return a >= b;
        default: return 1'b0;
      endcase
    endfunction

    static function logic [63:0] muldiv(uop_t uop, logic [63:0] a, logic [63:0] b);
      logic [127:0] product;
      logic [63:0] result;
      logic [63:0] ua;
      logic [63:0] ub;
      if (uop.word) begin
        ua = md_op_e'(uop.op) inside {MD_DIVU, MD_REMU} ? {32'd0, a[31:0]} : {{32{a[31]}}, a[31:0]};
        ub = md_op_e'(uop.op) inside {MD_DIVU, MD_REMU} ? {32'd0, b[31:0]} : {{32{b[31]}}, b[31:0]};
      end else begin
        ua = a;
        ub = b;
      end
      case (md_op_e'(uop.op))
        MD_MUL: result = ua * ub;
        MD_MULH: begin
          product = 128'($signed({{64{a[63]}}, a}) * $signed({{64{b[63]}}, b}));
          result = product[127:64];
        end
        MD_MULHSU: begin
          product = 128'($signed({{64{a[63]}}, a}) * $signed({64'd0, b}));
          result = product[127:64];
        end
        MD_MULHU: begin
          product = {64'd0, a} * {64'd0, b};
          result = product[127:64];
        end
        MD_DIV: begin
          if (ub == 0) result = '1;
          else if (uop.word && ua[31:0] == 32'h8000_0000 && ub[31:0] == 32'hFFFF_FFFF) result = ua;
          else if (!uop.word && ua == 64'h8000_0000_0000_0000 && ub == '1) result = ua;
          else result = 64'($signed(ua) / $signed(ub));
        end
        MD_DIVU: result = ub == 0 ? '1 : ua / ub;
        MD_REM: begin
          if (ub == 0) result = ua;
          else if (uop.word && ua[31:0] == 32'h8000_0000 && ub[31:0] == 32'hFFFF_FFFF) result = '0;
          else if (!uop.word && ua == 64'h8000_0000_0000_0000 && ub == '1) result = '0;
          else result = 64'($signed(ua) % $signed(ub));
        end
        default: result = ub == 0 ? ua : ua % ub;
      endcase
      if (uop.word) result = {{32{result[31]}}, result[31:0]};
      return result;
    endfunction

    // FP subset: moves, sign injection, and double arithmetic in round to nearest even.
    // Flags are not modelled; anything else is reported as unsupported.
    function bit fp_execute(uop_t uop, logic [63:0] a, logic [63:0] b, output logic [63:0] result);
      bit single;
      logic [63:0] sign;
      single = uop.fp.fmt == FMT_S;
      sign = single ? 64'h8000_0000 : 64'h8000_0000_0000_0000;
      if (single && fp_op_e'(uop.op) inside {FP_SGNJ, FP_SGNJN, FP_SGNJX}) begin
        if (a[63:32] != '1) a = 64'hFFFF_FFFF_7FC0_0000;
        if (b[63:32] != '1) b = 64'hFFFF_FFFF_7FC0_0000;
      end
      case (fp_op_e'(uop.op))
        FP_MV_XF: result = single ? {{32{a[31]}}, a[31:0]} : a;
        FP_MV_FX: result = single ? {32'hFFFF_FFFF, a[31:0]} : a;
        FP_SGNJ: result = (a & ~sign) | (b & sign);
        FP_SGNJN: result = (a & ~sign) | (~b & sign);
        FP_SGNJX: result = a ^ (b & sign);
        FP_ADD, FP_SUB, FP_MUL, FP_DIV: begin
          real ra;
          real rb;
          real rr;
          if (single || (uop.fp.rm != 0 && !(uop.fp.rm == 7 && frm == 0))) return 1'b0;
          ra = $bitstoreal(a);
          rb = $bitstoreal(b);
          case (fp_op_e'(uop.op))
            FP_ADD: rr = ra + rb;
            FP_SUB: rr = ra - rb;
            FP_MUL: rr = ra * rb;
            default: rr = ra / rb;
          endcase
          result = $realtobits(rr);
          if (result[62:52] == '1 && result[51:0] != 0) result = 64'h7FF8_0000_0000_0000;
        end
        default: return 1'b0;
      endcase
      // FMV.X.W goes to an integer register, sign-extended rather than NaN-boxed
      if (single && fp_op_e'(uop.op) != FP_MV_XF) result[63:32] = '1;
      return 1'b1;
    endfunction

    function model_result_t execute(bundle_t bundle);
      model_result_t result;
      logic [63:0] old_x[NUM_WORK_REGS];
      logic [63:0] old_f[NUM_WORK_REGS];
      logic [XLEN-1:0] address[NUM_LS];
      int unsigned size[NUM_LS];
      logic [63:0] load_value[NUM_LS];
      bit load_done[NUM_LS];
      logic [63:0] alu_value[NUM_SLOTS];
      bit alu_done[NUM_SLOTS];
      reg_update_t updates[$];
      logic [XLEN-1:0] next_pc;
      bit leave;
      logic [XLEN-1:0] exit_target;
      bit commit_point;

      result = no_event();
      bundles++;
      last_updates.delete();
      old_x = x;
      old_f = f;
      next_pc = bundle.pc_next;
      leave = 1'b0;
      exit_target = '0;
      foreach (load_done[i]) load_done[i] = 1'b0;
      foreach (alu_done[i]) alu_done[i] = 1'b0;

      // Addresses from the registers before the bundle
      for (int pipe = 0; pipe < NUM_LS; pipe++) begin
        uop_t uop;
        uop = bundle.slot[pipe];
        address[pipe] = '0;
        size[pipe] = 0;
        if (!uop.valid) continue;
        address[pipe] = old_x[uop.rs1] + {{32{uop.imm[31]}}, uop.imm};
        size[pipe] = 1 << uop.mem.size;
        if (address[pipe] % size[pipe] != 0) begin
          return fault(uop.op == MEM_STORE ? EXC_STORE_MISALIGNED : EXC_LOAD_MISALIGNED, address[pipe],
                       "misaligned access");
        end
        if (address[pipe] >= (64'd1 << PADDR_W)) begin
          return fault(uop.op == MEM_STORE ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS, address[pipe], "address over 2^40");
        end
        if (native_mode && !firmware && address[pipe][PADDR_W-1:0] < MEMORY_BASE) begin
          return fault(EVT_DEVICE_NATIVE, address[pipe], "device access in native mode");
        end
        if (!uop.mem.native_class && in_tc_range(address[pipe])) begin
          return fault(uop.op == MEM_STORE ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS, address[pipe],
                       "guest-class access to the translation cache");
        end
        if (uop.mem.native_class && !native_mode) begin
          return fault(EXC_ILLEGAL_INST, address[pipe], "native-class access outside native mode");
        end
      end

      // A load in LS1 overlapping a store in LS0 makes the bundle illegal
      if (bundle.slot[SLOT_LS0].valid && bundle.slot[SLOT_LS1].valid && bundle.slot[SLOT_LS0].op == MEM_STORE &&
          bundle.slot[SLOT_LS1].op == MEM_LOAD && overlaps(address[0], size[0], address[1], size[1])) begin
        return fault(EVT_ILLEGAL_BUNDLE, bundle.pc, "LS1 load overlaps LS0 store");
      end

      // A native bundle reads one device at most: a second device load, in LS1, makes it illegal
      if (bundle.slot[SLOT_LS0].valid && bundle.slot[SLOT_LS1].valid && bundle.slot[SLOT_LS0].op == MEM_LOAD &&
          bundle.slot[SLOT_LS1].op == MEM_LOAD && address[0][PADDR_W-1:0] < MEMORY_BASE &&
          address[1][PADDR_W-1:0] < MEMORY_BASE) begin
        return fault(EVT_ILLEGAL_BUNDLE, address[1], "device loads in LS0 and LS1");
      end

      // Loads read memory as it was before the bundle. A device register need
      // not return what was written to it, so a device load takes the core's value.
      for (int pipe = 0; pipe < NUM_LS; pipe++) begin
        uop_t uop;
        logic [63:0] value;
        uop = bundle.slot[pipe];
        if (!uop.valid || uop.op != MEM_LOAD) continue;
        if (address[pipe][PADDR_W-1:0] < MEMORY_BASE) begin
          value = given_valid[pipe] ? given_value[pipe] : '0;
        end else if (!read_data(address[pipe], size[pipe], value)) begin
          return fault(EVT_NO_FORWARD, address[pipe], "load partly overlaps a gated store");
        end else if (learn_loads && !known(address[pipe], size[pipe]) && !gated_overlap(address[pipe], size[pipe])) begin
          if (given_valid[pipe]) begin
            value = given_value[pipe];
            for (int i = 0; i < int'(size[pipe]); i++) begin
              write_byte(address[pipe][PADDR_W-1:0] + PADDR_W'(i), value[8*i +: 8]);
            end
            learned_loads++;
          end
        end
        value = extend(value, size[pipe], uop.mem.is_unsigned);
        if (uop.rd_type == RT_FP && size[pipe] == 4) value[63:32] = '1;
        load_value[pipe] = value;
        load_done[pipe] = 1'b1;
        if (uop.rd_type != RT_NONE) updates.push_back('{uop.rd_type, uop.rd, value});
      end

      // ALU, multiply/divide and FP, reading load results of this bundle
      for (int slot = SLOT_ALU0; slot < NUM_SLOTS; slot++) begin
        uop_t uop;
        logic [63:0] a;
        logic [63:0] b;
        logic [63:0] value;
        uop = bundle.slot[slot];
        if (!uop.valid) continue;
        a = operand(bundle, load_done, load_value, alu_done, alu_value, uop.rs1_type, uop.rs1, 1'b0, old_x, old_f);
        b = operand(bundle, load_done, load_value, alu_done, alu_value, uop.rs2_type, uop.rs2, 1'b0, old_x, old_f);
        if (uop.use_imm && uop.unit == UNIT_ALU) b = {{32{uop.imm[31]}}, uop.imm};
        case (uop.unit)
          UNIT_ALU: begin
            alu_op_e op;
            op = alu_op_e'(uop.op);
            if (op inside {ALU_BEQ, ALU_BNE, ALU_BLT, ALU_BGE, ALU_BLTU, ALU_BGEU}) begin
              b = operand(bundle, load_done, load_value, alu_done, alu_value, uop.rs2_type, uop.rs2, 1'b0, old_x,
                          old_f);
              if (branch_taken(op, a, b)) next_pc = bundle.pc + {{32{uop.imm[31]}}, uop.imm};
              continue;
            end
            if (op == ALU_JAL) begin
              value = bundle.pc_next;
              next_pc = bundle.pc + {{32{uop.imm[31]}}, uop.imm};
            end else if (op == ALU_JALR) begin
              value = bundle.pc_next;
              next_pc = (a + {{32{uop.imm[31]}}, uop.imm}) & ~64'd1;
            end else if (op == ALU_EXIT) begin
              leave = 1'b1;
              exit_target = a + {{32{uop.imm[31]}}, uop.imm};
              continue;
            end else begin
              value = alu(uop, a, b, bundle.pc);
            end
            alu_value[slot] = value;
            alu_done[slot] = 1'b1;
          end
          UNIT_MD: value = muldiv(uop, a, b);
          UNIT_FPU: begin
            if (!fp_execute(uop, a, b, value)) begin
              if (!given_valid[slot]) begin
                result.kind = MODEL_UNSUPPORTED;
                result.detail = $sformatf("FP operation %0d not modelled", uop.op);
                return result;
              end
              value = given_value[slot];
              given_results++;
            end
          end
          default: begin
            if (!given_valid[slot] && uop.rd_type != RT_NONE) begin
              result.kind = MODEL_UNSUPPORTED;
              result.detail = "firmware operation not modelled";
              return result;
            end
            value = given_value[slot];
            given_results++;
          end
        endcase
        if (uop.rd_type != RT_NONE) updates.push_back('{uop.rd_type, uop.rd, value});
      end

      // Memory effects in program order: LS0 before LS1
      for (int pipe = 0; pipe < NUM_LS; pipe++) begin
        uop_t uop;
        uop = bundle.slot[pipe];
        if (!uop.valid) continue;
        if (uop.op == MEM_LOAD) begin
          if (uop.mem.protect && native_mode) begin
            alias_table[uop.mem.alias_index] = '{1'b1, address[pipe], size[pipe], region};
          end
        end else begin
          logic [63:0] data;
          data = operand(bundle, load_done, load_value, alu_done, alu_value, uop.rs2_type, uop.rs2, 1'b1, old_x,
                         old_f);
          if (uop.mem.check && native_mode) begin
            for (int i = 0; i < ALIAS_ENTRIES; i++) begin
              if (uop.mem.check_mask[i] && alias_table[i].valid &&
                  overlaps(address[pipe], size[pipe], alias_table[i].address, alias_table[i].size)) begin
                return fault(EVT_ALIAS_FAULT, address[pipe], $sformatf("checking store hits alias entry %0d", i));
              end
            end
          end
          data = extend(data, size[pipe], 1'b1);
          if (native_mode && !firmware) begin
            if (gated.size() >= SB_ENTRIES) return fault(EVT_SB_FULL_GATED, address[pipe], "store buffer full");
            gated.push_back('{address[pipe], size[pipe], data, region});
          end else begin
            for (int i = 0; i < int'(size[pipe]); i++) begin
              write_byte(address[pipe][PADDR_W-1:0] + PADDR_W'(i), data[8*i +: 8]);
            end
          end
        end
      end

      // Write-back
      last_updates = updates;
      foreach (updates[i]) begin
        if (updates[i].kind == RT_INT && updates[i].rd != 0) x[updates[i].rd] = updates[i].value;
        if (updates[i].kind == RT_FP) f[updates[i].rd] = updates[i].value;
      end

      // Commit point: the checkpoint includes this bundle's writes
      commit_point = bundle.commit.valid || firmware || !native_mode;
      if (commit_point) begin
        logic [XLEN-1:0] next_guest;
        // Firmware bundles leave the guest checkpoint PC alone, so a return to
        // native mode still rolls back to the interrupted commit point's PC
        if (bundle.commit.valid) begin
          next_guest = x[bundle.commit.guest_pc_reg];
        end else if (firmware) begin
          next_guest = checkpoint_guest_pc;
        end else begin
          next_guest = guest_pc;
        end
        commit_region(next_guest, next_pc, bundle.commit.valid ? bundle.commit.guest_count : 8'd0);
        result.kind = MODEL_COMMIT;
        result.address = next_guest;
      end
      native_pc = next_pc;
      if (leave) begin
        native_mode = 1'b0;
        guest_pc = exit_target;
        result.kind = MODEL_EXIT;
        result.address = exit_target;
      end
      return result;
    endfunction

    // Operand value with the same-bundle rules: a load result feeds ALU, multiply, FP and
    // store data; an ALU result feeds store data only
    function logic [63:0] operand(bundle_t bundle, bit load_done[NUM_LS], logic [63:0] load_value[NUM_LS],
                                  bit alu_done[NUM_SLOTS], logic [63:0] alu_value[NUM_SLOTS], reg_type_e kind,
                                  logic [REG_W-1:0] number, bit store_data, logic [63:0] old_x[NUM_WORK_REGS],
                                  logic [63:0] old_f[NUM_WORK_REGS]);
      if (kind == RT_NONE) return '0;
      if (kind == RT_INT && number == 0) return '0;
      for (int pipe = 0; pipe < NUM_LS; pipe++) begin
        if (load_done[pipe] && bundle.slot[pipe].rd_type == kind && bundle.slot[pipe].rd == number) begin
          return load_value[pipe];
        end
      end
      if (store_data && kind == RT_INT) begin
        for (int slot = SLOT_ALU0; slot <= SLOT_ALU1; slot++) begin
          if (alu_done[slot] && bundle.slot[slot].rd_type == RT_INT && bundle.slot[slot].rd == number) begin
            return alu_value[slot];
          end
        end
      end
      return kind == RT_INT ? old_x[number] : old_f[number];
    endfunction
  endclass

endpackage
