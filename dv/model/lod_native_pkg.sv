// Native bundle encoding, bundle builder and reference decoder
package lod_native_pkg;
  import lod_pkg::*;

  // Header fields
  localparam int unsigned HDR_LEN_LSB = 0;
  localparam int unsigned HDR_SLOTS_LSB = 4;
  localparam int unsigned HDR_COMMIT_BIT = 11;
  localparam int unsigned HDR_GPC_LSB = 12;
  localparam int unsigned HDR_GCOUNT_LSB = 18;
  localparam int unsigned HDR_RSV_LSB = 26;
  localparam int unsigned MAX_BUNDLE_WORDS = 8;

  // Micro-op classes by OPC
  localparam logic [5:0] OPC_ADD = 6'h00;
  localparam logic [5:0] OPC_SUB = 6'h01;
  localparam logic [5:0] OPC_LUI = 6'h0A;
  localparam logic [5:0] OPC_AUIPC = 6'h0B;
  localparam logic [5:0] OPC_PASS_A = 6'h0C;
  localparam logic [5:0] OPC_BEQ = 6'h10;
  localparam logic [5:0] OPC_JAL = 6'h16;
  localparam logic [5:0] OPC_JALR = 6'h17;
  localparam logic [5:0] OPC_EXIT = 6'h18;
  localparam logic [5:0] OPC_CSRRW = 6'h38;
  localparam logic [5:0] OPC_UINT_RETURN = 6'h3B;
  localparam logic [5:0] OPC_TLC_INVAL = 6'h3C;
  localparam logic [5:0] OPC_DCACHE_CLEAN = 6'h3F;

  localparam int NO_TARGET = -1;

  // One micro-op as the builder lays it out
  typedef struct {
    int          slot;
    logic        x;
    logic        m;
    logic [5:0]  opc;
    logic [5:0]  rd;
    logic [5:0]  rs1;
    logic [5:0]  rs2;
    logic [5:0]  f;
    logic [31:0] ext;
    int          target;
  } native_op_t;

  typedef struct {
    native_op_t  ops[$];
    logic        commit;
    logic [5:0]  guest_pc_reg;
    logic [7:0]  guest_count;
    bit          target;
  } native_bundle_t;

  // What the reference decoder returns besides the bundle
  typedef struct {
    int          words;
    bit          illegal;
    string       reason;
  } decode_info_t;

  // ---------------------------------------------------------------------------
  // Micro-op constructors
  // ---------------------------------------------------------------------------

  function automatic native_op_t op_blank(int slot);
    native_op_t op;
    op.slot = slot;
    op.x = 1'b0;
    op.m = 1'b0;
    op.opc = '0;
    op.rd = '0;
    op.rs1 = '0;
    op.rs2 = '0;
    op.f = '0;
    op.ext = '0;
    op.target = NO_TARGET;
    return op;
  endfunction

  function automatic bit fits12(logic [31:0] value);
    return $signed(value) >= -2048 && $signed(value) <= 2047;
  endfunction

  function automatic logic [31:0] op_word(native_op_t op);
    return {op.f, op.rs2, op.rs1, op.rd, op.opc, op.m, op.x};
  endfunction

  // Short I immediate in bits 31:20, or the extension word
  function automatic native_op_t with_imm_i(native_op_t op, logic [31:0] imm, bit force_ext);
    if (!force_ext && fits12(imm)) begin
      op.m = 1'b1;
      op.rs2 = imm[5:0];
      op.f = imm[11:6];
    end else begin
      op.x = 1'b1;
      op.ext = imm;
    end
    return op;
  endfunction

  function automatic native_op_t alu_reg(int slot, logic [5:0] opc, logic [5:0] rd, logic [5:0] rs1,
                                         logic [5:0] rs2);
    native_op_t op;
    op = op_blank(slot);
    op.opc = opc;
    op.rd = rd;
    op.rs1 = rs1;
    op.rs2 = rs2;
    return op;
  endfunction

  function automatic native_op_t alu_imm(int slot, logic [5:0] opc, logic [5:0] rd, logic [5:0] rs1,
                                         logic [31:0] imm, bit force_ext = 1'b0);
    native_op_t op;
    op = op_blank(slot);
    op.opc = opc;
    op.rd = rd;
    op.rs1 = (opc == OPC_LUI || opc == OPC_AUIPC) ? 6'd0 : rs1;
    return with_imm_i(op, imm, force_ext);
  endfunction

  function automatic native_op_t pass_a(int slot, logic [5:0] rd, logic [5:0] rs1);
    return alu_reg(slot, OPC_PASS_A, rd, rs1, 6'd0);
  endfunction

  // Branches and JAL take their offset from the extension word; target is a bundle index
  function automatic native_op_t branch(int slot, alu_op_e kind, logic [5:0] rs1, logic [5:0] rs2,
                                        int target, logic [31:0] offset = '0);
    native_op_t op;
    op = op_blank(slot);
    op.opc = 6'(kind);
    op.rs1 = rs1;
    op.rs2 = rs2;
    op.x = 1'b1;
    op.ext = offset;
    op.target = target;
    return op;
  endfunction

  function automatic native_op_t jal(int slot, logic [5:0] rd, int target, logic [31:0] offset = '0);
    native_op_t op;
    op = op_blank(slot);
    op.opc = OPC_JAL;
    op.rd = rd;
    op.x = 1'b1;
    op.ext = offset;
    op.target = target;
    return op;
  endfunction

  function automatic native_op_t jalr(int slot, logic [5:0] rd, logic [5:0] rs1, logic [31:0] imm);
    native_op_t op;
    op = op_blank(slot);
    op.opc = OPC_JALR;
    op.rd = rd;
    op.rs1 = rs1;
    if (imm != 0) op = with_imm_i(op, imm, 1'b0);
    return op;
  endfunction

  function automatic native_op_t exit_to(int slot, logic [5:0] rs1, logic [31:0] imm);
    native_op_t op;
    op = op_blank(slot);
    op.opc = OPC_EXIT;
    op.rs1 = rs1;
    if (imm != 0) op = with_imm_i(op, imm, 1'b0);
    return op;
  endfunction

  function automatic native_op_t md(md_op_e kind, bit word, logic [5:0] rd, logic [5:0] rs1, logic [5:0] rs2);
    native_op_t op;
    op = op_blank(SLOT_MD);
    op.opc = {word, 2'b00, 3'(kind)};
    op.rd = rd;
    op.rs1 = rs1;
    op.rs2 = rs2;
    return op;
  endfunction

  function automatic logic [5:0] mem_opc(bit store, mem_size_e size, bit is_unsigned, bit fp, bit native_class);
    return {store, native_class, fp, is_unsigned, 2'(size)};
  endfunction

  function automatic native_op_t load(int slot, mem_size_e size, bit is_unsigned, bit fp, bit native_class,
                                      logic [5:0] rd, logic [5:0] rs1, logic [31:0] offset,
                                      bit force_ext = 1'b0);
    native_op_t op;
    op = op_blank(slot);
    op.opc = mem_opc(1'b0, size, is_unsigned, fp, native_class);
    op.rd = rd;
    op.rs1 = rs1;
    if (!force_ext && fits12(offset)) begin
      op.rs2 = offset[5:0];
      op.f = offset[11:6];
    end else begin
      op.x = 1'b1;
      op.ext = offset;
    end
    return op;
  endfunction

  function automatic native_op_t store(int slot, mem_size_e size, bit fp, bit native_class, logic [5:0] rs2,
                                       logic [5:0] rs1, logic [31:0] offset, bit force_ext = 1'b0);
    native_op_t op;
    op = op_blank(slot);
    op.opc = mem_opc(1'b1, size, 1'b0, fp, native_class);
    op.rs1 = rs1;
    op.rs2 = rs2;
    if (!force_ext && fits12(offset)) begin
      op.rd = offset[5:0];
      op.f = offset[11:6];
    end else begin
      op.x = 1'b1;
      op.ext = offset;
    end
    return op;
  endfunction

  function automatic native_op_t load_protected(int slot, mem_size_e size, bit is_unsigned, bit fp,
                                                bit native_class, logic [5:0] rd, logic [5:0] rs1,
                                                logic [15:0] offset, logic [3:0] alias_index);
    native_op_t op;
    op = load(slot, size, is_unsigned, fp, native_class, rd, rs1, '0);
    op.m = 1'b1;
    op.x = 1'b1;
    op.ext = {offset, 12'd0, alias_index};
    return op;
  endfunction

  function automatic native_op_t store_checking(int slot, mem_size_e size, bit fp, bit native_class,
                                                logic [5:0] rs2, logic [5:0] rs1, logic [15:0] offset,
                                                logic [15:0] check_mask);
    native_op_t op;
    op = store(slot, size, fp, native_class, rs2, rs1, '0);
    op.m = 1'b1;
    op.x = 1'b1;
    op.ext = {offset, check_mask};
    return op;
  endfunction

  function automatic native_op_t fp_op(int slot, fp_op_e kind, fp_fmt_e fmt, logic [5:0] rd, logic [5:0] rs1,
                                       logic [5:0] rs2, logic [2:0] rm, fp_fmt_e src_fmt = FMT_S,
                                       bit int_unsigned = 1'b0, bit int_long = 1'b0);
    native_op_t op;
    op = op_blank(slot);
    op.opc = {1'(fmt), 5'(kind)};
    op.rd = rd;
    op.rs1 = rs1;
    op.rs2 = rs2;
    op.f = {int_long, int_unsigned, (kind == FP_CVT_FF) ? 1'(src_fmt) : 1'(fmt), rm};
    return op;
  endfunction

  function automatic native_op_t fp_fma(int slot, fp_op_e kind, fp_fmt_e fmt, logic [5:0] rd, logic [5:0] rs1,
                                        logic [5:0] rs2, logic [5:0] rs3, logic [2:0] rm);
    native_op_t op;
    op = op_blank(slot);
    op.m = 1'b1;
    op.opc = {rm, 1'(fmt), 2'(6'(kind) - 6'(FP_MADD))};
    op.rd = rd;
    op.rs1 = rs1;
    op.rs2 = rs2;
    op.f = rs3;
    return op;
  endfunction

  function automatic native_op_t csr_op(sys_op_e kind, logic [5:0] rd, logic [5:0] rs1, logic [11:0] csr,
                                        bit imm_form);
    native_op_t op;
    op = op_blank(SLOT_ALU0);
    op.opc = OPC_CSRRW + 6'(kind);
    op.m = imm_form;
    op.rd = rd;
    op.rs1 = rs1;
    op.rs2 = csr[5:0];
    op.f = csr[11:6];
    return op;
  endfunction

  function automatic native_op_t firmware_op(sys_op_e kind, logic [5:0] rs1);
    native_op_t op;
    op = op_blank(SLOT_ALU0);
    op.opc = OPC_UINT_RETURN + 6'(6'(kind) - 6'(SYS_UINT_RETURN));
    op.rs1 = (kind == SYS_UINT_RETURN) ? 6'd0 : rs1;
    return op;
  endfunction

  // ---------------------------------------------------------------------------
  // Bundle encoding
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] header_word(int unsigned len, logic [6:0] slots, logic commit,
                                              logic [5:0] guest_pc_reg, logic [7:0] guest_count);
    logic [31:0] header;
    header = '0;
    header[3:0] = 4'(len);
    header[10:4] = slots;
    header[HDR_COMMIT_BIT] = commit;
    header[17:12] = guest_pc_reg;
    header[25:18] = guest_count;
    return header;
  endfunction

  function automatic int unsigned bundle_words(native_bundle_t bundle);
    int unsigned count;
    count = 1;
    foreach (bundle.ops[i]) count += bundle.ops[i].x ? 2 : 1;
    return count;
  endfunction

  // Words of a bundle at an address; branch targets must already be resolved into ext
  function automatic void encode_bundle(native_bundle_t bundle, ref logic [31:0] words[$]);
    logic [6:0] slots;
    words.delete();
    slots = '0;
    foreach (bundle.ops[i]) slots[bundle.ops[i].slot] = 1'b1;
    words.push_back(header_word(bundle_words(bundle), slots, bundle.commit, bundle.guest_pc_reg,
                                bundle.guest_count));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      foreach (bundle.ops[i]) begin
        if (bundle.ops[i].slot == slot) begin
          words.push_back(op_word(bundle.ops[i]));
          if (bundle.ops[i].x) words.push_back(bundle.ops[i].ext);
        end
      end
    end
  endfunction

  function automatic native_bundle_t bundle_of(native_op_t ops[$], bit commit = 1'b0,
                                               logic [5:0] guest_pc_reg = '0, logic [7:0] guest_count = '0);
    native_bundle_t bundle;
    bundle.ops = ops;
    bundle.commit = commit;
    bundle.guest_pc_reg = guest_pc_reg;
    bundle.guest_count = guest_count;
    bundle.target = 1'b0;
    return bundle;
  endfunction

  function automatic native_bundle_t empty_bundle(bit commit = 1'b0);
    native_op_t none[$];
    return bundle_of(none, commit);
  endfunction

  // ---------------------------------------------------------------------------
  // Routine layout
  // ---------------------------------------------------------------------------

  // A native routine: bundles laid out from a base address, with padding so that every
  // entry point and branch target ends inside its first 32-byte fetch block
  class lod_native_routine;
    logic [PADDR_W-1:0] base;
    native_bundle_t     bundles[$];
    logic [PADDR_W-1:0] address[$];
    logic [31:0]        image[$];
    int unsigned        padding_words;

    function new(logic [PADDR_W-1:0] base);
      this.base = base;
    endfunction

    function int add(native_bundle_t bundle);
      bundles.push_back(bundle);
      return bundles.size() - 1;
    endfunction

    function void layout();
      logic [PADDR_W-1:0] position;
      logic [31:0] words[$];
      bit is_target[];

      is_target = new[bundles.size()];
      foreach (bundles[i]) is_target[i] = bundles[i].target || i == 0;
      foreach (bundles[i]) begin
        foreach (bundles[i].ops[j]) begin
          if (bundles[i].ops[j].target != NO_TARGET) is_target[bundles[i].ops[j].target] = 1'b1;
        end
      end

      // Addresses, with empty bundles in front of a target that would straddle
      address.delete();
      image.delete();
      padding_words = 0;
      position = base;
      foreach (bundles[i]) begin
        int unsigned bytes;
        bytes = 4 * bundle_words(bundles[i]);
        if (is_target[i] && 32'(position[4:0]) + bytes > FETCH_BYTES) begin
          while (position[4:0] != 0) begin
            image.push_back(header_word(1, '0, 1'b0, '0, '0));
            position += 4;
            padding_words++;
          end
        end
        address.push_back(position);
        position += bytes;
        image.push_back(32'hx);
        for (int k = 1; k < int'(bytes / 4); k++) image.push_back(32'hx);
      end

      // Branch offsets, then the words themselves
      foreach (bundles[i]) begin
        int unsigned first;
        foreach (bundles[i].ops[j]) begin
          if (bundles[i].ops[j].target != NO_TARGET) begin
            bundles[i].ops[j].ext = 32'(address[bundles[i].ops[j].target] - address[i]);
          end
        end
        encode_bundle(bundles[i], words);
        first = (address[i] - base) / 4;
        foreach (words[k]) image[first + k] = words[k];
      end
    endfunction

    function logic [PADDR_W-1:0] end_address();
      return base + PADDR_W'(4 * image.size());
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Translation lookup tables
  // ---------------------------------------------------------------------------

  function automatic logic [PADDR_W-1:0] hash_bucket(logic [PADDR_W-1:0] hash_base, int unsigned hash_size_log2,
                                                     logic [39:0] guest_va);
    logic [15:0] fold;
    logic [15:0] mask;
    int unsigned bits;
    bits = hash_size_log2 > 16 ? 16 : hash_size_log2;
    fold = guest_va[16:1] ^ guest_va[32:17] ^ {9'b0, guest_va[39:33]};
    mask = 16'((32'd1 << bits) - 1);
    return hash_base + PADDR_W'(fold & mask) * 64;
  endfunction

  function automatic void lookup_entry(logic [39:0] guest_va, priv_e priv, logic [PADDR_W-1:0] native_address,
                                       logic [PPN_W-1:0] guest_ppn, output logic [63:0] word0,
                                       output logic [63:0] word1);
    word0 = {22'd0, guest_va[39:1], 2'(priv), 1'b1};
    word1 = {guest_ppn, native_address[39:4]};
  endfunction

  function automatic logic [PADDR_W-1:0] bitmap_byte(logic [PADDR_W-1:0] bitmap_base, logic [PPN_W-1:0] ppn);
    return bitmap_base + PADDR_W'(ppn >> 3);
  endfunction

  // Hash table and bitmap contents as the firmware would write them. A memory model
  // copies each bucket from bucket_words and each bitmap byte from bitmap_bytes.
  class lod_lookup_table;
    logic [PADDR_W-1:0] hash_base;
    int unsigned        hash_size_log2;
    logic [PADDR_W-1:0] bitmap_base;
    logic [63:0]        buckets[logic [PADDR_W-1:0]][$];
    logic [7:0]         bitmap[logic [PADDR_W-1:0]];

    function new(logic [PADDR_W-1:0] hash_base, int unsigned hash_size_log2, logic [PADDR_W-1:0] bitmap_base);
      this.hash_base = hash_base;
      this.hash_size_log2 = hash_size_log2;
      this.bitmap_base = bitmap_base;
    endfunction

    // Returns 0 when the bucket already holds four entries
    function bit add(logic [39:0] guest_va, priv_e priv, logic [PADDR_W-1:0] native_address,
                     logic [PPN_W-1:0] guest_ppn);
      logic [PADDR_W-1:0] bucket;
      logic [63:0] word0;
      logic [63:0] word1;
      logic [PADDR_W-1:0] byte_address;
      bucket = hash_bucket(hash_base, hash_size_log2, guest_va);
      if (buckets.exists(bucket) && buckets[bucket].size() >= 8) return 1'b0;
      lookup_entry(guest_va, priv, native_address, guest_ppn, word0, word1);
      buckets[bucket].push_back(word0);
      buckets[bucket].push_back(word1);
      byte_address = bitmap_byte(bitmap_base, guest_ppn);
      if (!bitmap.exists(byte_address)) bitmap[byte_address] = '0;
      bitmap[byte_address][guest_ppn[2:0]] = 1'b1;
      return 1'b1;
    endfunction

    // The eight double words of a bucket, unused entries zero
    function void bucket_words(logic [PADDR_W-1:0] bucket, output logic [63:0] words[8]);
      foreach (words[i]) words[i] = '0;
      if (!buckets.exists(bucket)) return;
      for (int i = 0; i < buckets[bucket].size(); i++) words[i] = buckets[bucket][i];
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Reference decoder
  // ---------------------------------------------------------------------------

  function automatic logic [31:0] sext12(logic [11:0] value);
    return {{20{value[11]}}, value};
  endfunction

  function automatic logic [31:0] sext16(logic [15:0] value);
    return {{16{value[15]}}, value};
  endfunction

  function automatic bit fp_rounds(fp_op_e kind, fp_fmt_e fmt);
    case (kind)
      FP_ADD, FP_SUB, FP_MUL, FP_DIV, FP_SQRT, FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD, FP_CVT_IF, FP_CVT_FI:
        return 1'b1;
      FP_CVT_FF:
        return fmt == FMT_S;
      default:
        return 1'b0;
    endcase
  endfunction

  function automatic bit rm_legal(logic [2:0] rm, logic [2:0] frm);
    if (rm == 3'd5 || rm == 3'd6) return 1'b0;
    if (rm == 3'd7 && frm > 3'd4) return 1'b0;
    return 1'b1;
  endfunction

  // Integer destination 0 becomes no destination
  function automatic void set_int_rd(ref uop_t uop, input logic [5:0] rd);
    if (rd == 0) begin
      uop.rd_type = RT_NONE;
      uop.rd = '0;
    end else begin
      uop.rd_type = RT_INT;
      uop.rd = rd;
    end
  endfunction

  function automatic void set_fp_rd(ref uop_t uop, input logic [5:0] rd);
    uop.rd_type = RT_FP;
    uop.rd = rd;
  endfunction

  function automatic void set_src(ref uop_t uop, input int which, input reg_type_e kind, input logic [5:0] reg_number);
    case (which)
      1: begin
        uop.rs1_type = kind;
        uop.rs1 = kind == RT_NONE ? 6'd0 : reg_number;
      end
      2: begin
        uop.rs2_type = kind;
        uop.rs2 = kind == RT_NONE ? 6'd0 : reg_number;
      end
      default: begin
        uop.rs3_type = kind;
        uop.rs3 = kind == RT_NONE ? 6'd0 : reg_number;
      end
    endcase
  endfunction

  // Decode one micro-op; returns 0 for an unknown opcode or a form the tables do not allow
  function automatic bit decode_uop(int slot, logic [31:0] word, logic [31:0] ext, bit firmware, logic [2:0] frm,
                                    output uop_t uop, output bit is_ctrl, output ctrl_kind_e kind,
                                    output bit is_sys);
    logic       x;
    logic       m;
    logic [5:0] opc;
    logic [5:0] rd;
    logic [5:0] rs1;
    logic [5:0] rs2;
    logic [5:0] f;
    logic [31:0] short_i;
    logic [31:0] short_s;

    x = word[0];
    m = word[1];
    opc = word[7:2];
    rd = word[13:8];
    rs1 = word[19:14];
    rs2 = word[25:20];
    f = word[31:26];
    short_i = sext12(word[31:20]);
    short_s = sext12({f, rd});

    uop = '0;
    uop.valid = 1'b1;
    uop.seq = 1'b0;
    is_ctrl = 1'b0;
    kind = CT_NONE;
    is_sys = 1'b0;

    case (slot)
      SLOT_LS0, SLOT_LS1: begin
        bit store_op;
        bit fp_data;
        mem_size_e size;
        store_op = opc[5];
        fp_data = opc[3];
        size = mem_size_e'(opc[1:0]);
        uop.unit = UNIT_LSU;
        uop.op = store_op ? OP_W'(MEM_STORE) : OP_W'(MEM_LOAD);
        uop.use_imm = 1'b1;
        uop.mem.size = size;
        uop.mem.native_class = opc[4];
        if (opc[2] && (store_op || size == SIZE_D || fp_data)) return 1'b0;
        if (fp_data && (size == SIZE_B || size == SIZE_H)) return 1'b0;
        uop.mem.is_unsigned = opc[2];
        set_src(uop, 1, RT_INT, rs1);
        if (store_op) set_src(uop, 2, fp_data ? RT_FP : RT_INT, rs2);
        else if (fp_data) set_fp_rd(uop, rd);
        else set_int_rd(uop, rd);
        if (m) begin
          if (!x) return 1'b0;
          uop.imm = sext16(ext[31:16]);
          if (store_op) begin
            uop.mem.check = 1'b1;
            uop.mem.check_mask = ext[15:0];
          end else begin
            uop.mem.protect = 1'b1;
            uop.mem.alias_index = ext[3:0];
          end
        end else if (x) begin
          uop.imm = ext;
        end else begin
          uop.imm = store_op ? short_s : short_i;
        end
        return 1'b1;
      end

      SLOT_ALU0, SLOT_ALU1: begin
        if (opc >= OPC_CSRRW) begin
          // Firmware operations
          if (slot != SLOT_ALU0 || !firmware || x) return 1'b0;
          is_sys = 1'b1;
          uop.unit = UNIT_SYS;
          if (opc <= 6'h3A) begin
            uop.op = OP_W'(opc - OPC_CSRRW);
            uop.imm = {20'd0, word[31:20]};
            set_int_rd(uop, rd);
            if (m) begin
              uop.use_imm = 1'b1;
              uop.rs1 = rs1;
              uop.rs1_type = RT_NONE;
            end else begin
              set_src(uop, 1, RT_INT, rs1);
            end
          end else begin
            if (m) return 1'b0;
            uop.op = OP_W'(6'(SYS_UINT_RETURN) + (opc - OPC_UINT_RETURN));
            if (opc != OPC_UINT_RETURN) set_src(uop, 1, RT_INT, rs1);
          end
          return 1'b1;
        end

        uop.unit = UNIT_ALU;
        uop.op = OP_W'(opc[4:0]);
        uop.word = opc[5];
        if (x && m) return 1'b0;
        case (opc)
          6'h00, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07, 6'h08, 6'h09, 6'h20, 6'h22, 6'h26, 6'h27: begin
            set_src(uop, 1, RT_INT, rs1);
            set_int_rd(uop, rd);
            if (x || m) begin
              uop.use_imm = 1'b1;
              uop.imm = x ? ext : short_i;
            end else begin
              set_src(uop, 2, RT_INT, rs2);
            end
          end
          6'h01, 6'h21: begin
            if (x || m) return 1'b0;
            set_src(uop, 1, RT_INT, rs1);
            set_src(uop, 2, RT_INT, rs2);
            set_int_rd(uop, rd);
          end
          OPC_LUI, OPC_AUIPC: begin
            if (!(x || m)) return 1'b0;
            set_int_rd(uop, rd);
            uop.use_imm = 1'b1;
            uop.imm = x ? ext : short_i;
          end
          OPC_PASS_A: begin
            if (x || m) return 1'b0;
            set_src(uop, 1, RT_INT, rs1);
            set_int_rd(uop, rd);
          end
          6'h10, 6'h11, 6'h12, 6'h13, 6'h14, 6'h15: begin
            if (!x || rd != 0) return 1'b0;
            set_src(uop, 1, RT_INT, rs1);
            set_src(uop, 2, RT_INT, rs2);
            uop.imm = ext;
            is_ctrl = 1'b1;
            kind = CT_BRANCH;
          end
          OPC_JAL: begin
            if (!x) return 1'b0;
            set_int_rd(uop, rd);
            uop.use_imm = 1'b1;
            uop.imm = ext;
            is_ctrl = 1'b1;
            kind = (rd == 1 || rd == 5) ? CT_CALL : CT_JAL;
          end
          OPC_JALR: begin
            set_src(uop, 1, RT_INT, rs1);
            set_int_rd(uop, rd);
            uop.use_imm = 1'b1;
            uop.imm = x ? ext : (m ? short_i : 32'd0);
            is_ctrl = 1'b1;
            if (rd == 1 || rd == 5) kind = CT_CALL;
            else if (rd == 0 && (rs1 == 1 || rs1 == 5)) kind = CT_RETURN;
            else kind = CT_JALR;
          end
          OPC_EXIT: begin
            if (rd != 0) return 1'b0;
            set_src(uop, 1, RT_INT, rs1);
            uop.use_imm = 1'b1;
            uop.imm = x ? ext : (m ? short_i : 32'd0);
            is_ctrl = 1'b1;
            kind = CT_EXIT;
          end
          default: return 1'b0;
        endcase
        return 1'b1;
      end

      SLOT_MD: begin
        if (m || x) return 1'b0;
        if (!(opc <= 6'h07 || opc == 6'h20 || (opc >= 6'h24 && opc <= 6'h27))) return 1'b0;
        uop.unit = UNIT_MD;
        uop.op = OP_W'(opc[2:0]);
        uop.word = opc[5];
        set_src(uop, 1, RT_INT, rs1);
        set_src(uop, 2, RT_INT, rs2);
        set_int_rd(uop, rd);
        return 1'b1;
      end

      default: begin
        fp_op_e op;
        if (x) return 1'b0;
        uop.unit = UNIT_FPU;
        if (m) begin
          op = fp_op_e'(6'(FP_MADD) + 6'(opc[1:0]));
          uop.fp.fmt = fp_fmt_e'(opc[2]);
          uop.fp.src_fmt = fp_fmt_e'(opc[2]);
          uop.fp.rm = opc[5:3];
          set_src(uop, 1, RT_FP, rs1);
          set_src(uop, 2, RT_FP, rs2);
          set_src(uop, 3, RT_FP, f);
          set_fp_rd(uop, rd);
        end else begin
          if (opc[4:0] > 5'(FP_CLASS) || (opc[4:0] >= 5'(FP_MADD) && opc[4:0] <= 5'(FP_NMADD))) return 1'b0;
          op = fp_op_e'(6'(opc[4:0]));
          uop.fp.fmt = fp_fmt_e'(opc[5]);
          uop.fp.rm = f[2:0];
          uop.fp.src_fmt = (op == FP_CVT_FF) ? fp_fmt_e'(f[3]) : fp_fmt_e'(opc[5]);
          if (op == FP_CVT_IF || op == FP_CVT_FI) begin
            uop.fp.int_unsigned = f[4];
            uop.fp.int_long = f[5];
          end
          case (op)
            FP_ADD, FP_SUB, FP_MUL, FP_DIV, FP_SGNJ, FP_SGNJN, FP_SGNJX, FP_MIN, FP_MAX: begin
              set_src(uop, 1, RT_FP, rs1);
              set_src(uop, 2, RT_FP, rs2);
              set_fp_rd(uop, rd);
            end
            FP_SQRT, FP_CVT_FF: begin
              set_src(uop, 1, RT_FP, rs1);
              set_fp_rd(uop, rd);
            end
            FP_CVT_IF, FP_MV_XF, FP_CLASS: begin
              set_src(uop, 1, RT_FP, rs1);
              set_int_rd(uop, rd);
            end
            FP_CVT_FI, FP_MV_FX: begin
              set_src(uop, 1, RT_INT, rs1);
              set_fp_rd(uop, rd);
            end
            default: begin
              set_src(uop, 1, RT_FP, rs1);
              set_src(uop, 2, RT_FP, rs2);
              set_int_rd(uop, rd);
            end
          endcase
        end
        uop.op = OP_W'(op);
        if (fp_rounds(op, uop.fp.fmt) && !rm_legal(uop.fp.rm, frm)) return 1'b0;
        return 1'b1;
      end
    endcase
  endfunction

  function automatic void illegal_bundle(ref bundle_t bundle, ref decode_info_t info, input string reason);
    bundle.slot = '0;
    bundle.commit.valid = 1'b0;
    bundle.has_ctrl = 1'b0;
    bundle.serialize = 1'b0;
    bundle.fault.valid = 1'b1;
    bundle.fault.cause = EVT_ILLEGAL_BUNDLE;
    bundle.fault.tval = bundle.pc;
    info.illegal = 1'b1;
    info.reason = reason;
  endfunction

  // Expected bundle_t for the words at a bundle address. words holds at least
  // MAX_BUNDLE_WORDS entries; the caller adds prediction and fetch faults.
  function automatic bundle_t decode_bundle(logic [31:0] words[$], logic [XLEN-1:0] pc, bit firmware,
                                            logic [2:0] frm, output decode_info_t info);
    bundle_t bundle;
    logic [31:0] header;
    int unsigned len;
    logic [6:0] slots;
    int unsigned index;
    int unsigned controls;
    bit has_sys;
    int unsigned op_count;

    info.words = 0;
    info.illegal = 1'b0;
    info.reason = "";
    bundle = '0;
    bundle.valid = 1'b1;
    bundle.native = 1'b1;
    bundle.pc = pc;
    bundle.pc_second = pc;
    header = words[0];
    len = header[3:0];
    slots = header[10:4];
    bundle.inst_first = header;
    bundle.commit.valid = header[HDR_COMMIT_BIT];
    bundle.commit.guest_pc_reg = header[17:12];
    bundle.commit.guest_count = header[25:18];
    bundle.pred.kind = CT_NONE;

    if (pc[1:0] != 0) begin
      illegal_bundle(bundle, info, "bundle address not 4-byte aligned");
      return bundle;
    end
    if (len == 0 || len > MAX_BUNDLE_WORDS) begin
      illegal_bundle(bundle, info, "LEN out of range");
      return bundle;
    end
    info.words = len;
    bundle.pc_next = pc + XLEN'(4 * len);
    if (header[31:26] != 0) begin
      illegal_bundle(bundle, info, "RSV not zero");
      return bundle;
    end

    index = 1;
    controls = 0;
    has_sys = 1'b0;
    op_count = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic [31:0] word;
      logic [31:0] ext;
      uop_t uop;
      bit is_ctrl;
      bit is_sys;
      ctrl_kind_e kind;
      if (!slots[slot]) continue;
      if (index >= len) begin
        illegal_bundle(bundle, info, "LEN shorter than the micro-ops");
        return bundle;
      end
      word = words[index];
      index++;
      ext = '0;
      if (word[0]) begin
        if (index >= len) begin
          illegal_bundle(bundle, info, "LEN shorter than the extension words");
          return bundle;
        end
        ext = words[index];
        index++;
      end
      if (op_count == 0) bundle.inst_second = word;
      op_count++;
      if (!decode_uop(slot, word, ext, firmware, frm, uop, is_ctrl, kind, is_sys)) begin
        illegal_bundle(bundle, info, $sformatf("unknown opcode in slot %0d", slot));
        return bundle;
      end
      bundle.slot[slot] = uop;
      if (is_ctrl) begin
        controls++;
        bundle.pred.kind = kind;
        bundle.has_ctrl = 1'b1;
        if (kind == CT_EXIT && !header[HDR_COMMIT_BIT]) begin
          illegal_bundle(bundle, info, "EXIT without the commit attribute");
          return bundle;
        end
      end
      if (is_sys) has_sys = 1'b1;
    end
    if (index != len) begin
      illegal_bundle(bundle, info, "LEN longer than the micro-ops");
      return bundle;
    end
    if (controls > 1) begin
      illegal_bundle(bundle, info, "more than one control transfer");
      return bundle;
    end
    if (has_sys && op_count > 1) begin
      illegal_bundle(bundle, info, "firmware operation with another micro-op");
      return bundle;
    end

    // One register written twice
    for (int i = 0; i < NUM_SLOTS; i++) begin
      for (int j = i + 1; j < NUM_SLOTS; j++) begin
        if (bundle.slot[i].valid && bundle.slot[j].valid && bundle.slot[i].rd_type != RT_NONE &&
            bundle.slot[i].rd_type == bundle.slot[j].rd_type && bundle.slot[i].rd == bundle.slot[j].rd) begin
          illegal_bundle(bundle, info, "register written twice");
          return bundle;
        end
      end
    end

    // Divide or square root in both FP pipes, which share one unit
    if (bundle.slot[SLOT_FP0].valid && bundle.slot[SLOT_FP1].valid &&
        (bundle.slot[SLOT_FP0].op == OP_W'(FP_DIV) || bundle.slot[SLOT_FP0].op == OP_W'(FP_SQRT)) &&
        (bundle.slot[SLOT_FP1].op == OP_W'(FP_DIV) || bundle.slot[SLOT_FP1].op == OP_W'(FP_SQRT))) begin
      illegal_bundle(bundle, info, "divide or square root in both FP pipes");
      return bundle;
    end

    bundle.serialize = has_sys;
    return bundle;
  endfunction

endpackage
