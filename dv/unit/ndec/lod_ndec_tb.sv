// Unit testbench of lod_ndec against the reference decoder
module lod_ndec_tb;
  import lod_pkg::*;
  import lod_native_pkg::*;

  localparam int unsigned QUEUE_BLOCKS = 4;
  localparam int unsigned MAX_REPORTS = 30;
  localparam int unsigned PAD_WORDS = 16;
  localparam int unsigned STALL_LIMIT = 400;

  typedef enum int {
    STREAM_RANDOM,
    STREAM_JAL_PREDICTED,
    STREAM_JAL_UNPREDICTED,
    STREAM_FALSE_PREDICTION
  } stream_kind_e;

  // One expected bundle: decoded value and where it came from
  typedef struct {
    bundle_t       bundle;
    decode_info_t  info;
    int            first_block;
    int            last_block;
    bit            check_meta;
    bit            check_pred;
    bit            corrected_ok;
    logic [XLEN-1:0] corrected_target;
  } expected_t;

  logic clk;
  logic rst_n;

  csr_cfg_t             csr_cfg;
  fetch_block_t [1:0]   fetch_dec_window;
  fetch_consume_t       ndec_fetch_consume;
  redirect_t            ndec_fetch_redirect;
  bundle_t              ndec_issue_bundle;
  logic                 ndec_gdec_flush;
  logic                 issue_dec_stall;
  logic                 issue_dec_flush;

  lod_ndec u_ndec (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_cfg             (csr_cfg),
    .fetch_dec_window    (fetch_dec_window),
    .ndec_fetch_consume  (ndec_fetch_consume),
    .ndec_fetch_redirect (ndec_fetch_redirect),
    .ndec_issue_bundle   (ndec_issue_bundle),
    .ndec_gdec_flush     (ndec_gdec_flush),
    .issue_dec_stall     (issue_dec_stall),
    .issue_dec_flush     (issue_dec_flush)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stream state
  fetch_block_t  blocks[$];
  int            next_block;
  fetch_block_t  queue[$];
  expected_t     expected[$];
  int            expected_index;
  stream_kind_e  stream_kind;
  logic [XLEN-1:0] redirect_target;
  int unsigned     jal_redirects;
  bit            redirect_seen;
  bit            ignore_after_redirect;

  // Counters
  int unsigned error_count;
  int unsigned reported;
  int unsigned bundle_count;
  int unsigned illegal_count;
  int unsigned fault_count;
  int unsigned straddle_count;
  int unsigned stall_count;
  int unsigned flush_count;
  int unsigned stream_count;
  int unsigned slot_count[NUM_SLOTS];
  int unsigned reason_count[string];

  // Knobs, in per mille
  int unsigned stall_permille;
  int unsigned flush_permille;
  int unsigned fetch_permille;
  int unsigned mutate_permille;
  int unsigned illegal_permille;
  int unsigned kind_count[4];
  int unsigned redirect_count;
  int unsigned control_count[8];

  // The bench draws from its own generator (splitmix64), seeded by +seed, so
  // one seed gives the same stream in every simulator. Every draw is a
  // statement of its own, because the order in which a simulator evaluates
  // function arguments or operands is not defined.
  longint unsigned random_state;

  function automatic logic [31:0] random_word();
    longint unsigned mix;
    random_state += 64'h9E37_79B9_7F4A_7C15;
    mix = random_state;
    mix = (mix ^ (mix >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    mix = (mix ^ (mix >> 27)) * 64'h94D0_49BB_1331_11EB;
    mix = mix ^ (mix >> 31);
    return mix[63:32];
  endfunction

  // Uniform enough over 0 to limit
  function automatic int unsigned random_range(int unsigned limit);
    logic [31:0] word;
    word = random_word();
    return int'(word % (limit + 1));
  endfunction

  function automatic logic [63:0] random_double();
    logic [31:0] high;
    logic [31:0] low;
    high = random_word();
    low = random_word();
    return {high, low};
  endfunction

  function automatic bit chance(int unsigned permille);
    return random_range(999) < permille;
  endfunction

  task automatic report_error(string what);
    error_count++;
    if (reported < MAX_REPORTS) begin
      reported++;
      $display("[%0t] ERROR %s", $time, what);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Random bundles
  // ---------------------------------------------------------------------------

  function automatic logic [5:0] pick_register(ref bit used[2][64], input reg_type_e kind);
    logic [5:0] number;
    int file;
    file = kind == RT_FP ? 1 : 0;
    repeat (20) begin
      number = 6'(random_range(63));
      if (chance(100)) number = 6'(random_range(7));
      if (file == 0 && number == 0) return number;
      if (!used[file][number]) begin
        used[file][number] = 1'b1;
        return number;
      end
    end
    return file == 0 ? 6'd0 : number;
  endfunction

  function automatic logic [31:0] random_imm();
    case (random_range(3))
      0: return 32'(random_range(4095)) - 32'd2048;
      1: return random_word();
      2: return 32'(random_range(15));
      default: return -32'(random_range(16));
    endcase
  endfunction

  function automatic native_op_t random_mem_op(int slot, ref bit used[2][64]);
    bit store_op;
    bit fp_data;
    bit is_unsigned;
    mem_size_e size;
    bit native_class;
    logic [5:0] rd;
    logic [5:0] rs1;
    logic [5:0] rs2;
    logic [15:0] mask_low;
    logic [15:0] mask_high;
    logic [3:0] entry;
    logic [31:0] imm;
    bit wide;
    store_op = random_range(1);
    fp_data = chance(200);
    size = mem_size_e'(random_range(3));
    if (fp_data && size < SIZE_W) size = mem_size_e'(SIZE_W + random_range(1));
    is_unsigned = !store_op && !fp_data && size != SIZE_D && random_range(1);
    if (chance(150)) begin
      if (store_op) begin
        native_class = random_range(1);
        rs1 = 6'(random_range(63));
        rs2 = 6'(random_range(63));
        mask_low = 16'(random_word());
        mask_high = 16'(random_word());
        return store_checking(slot, size, fp_data, native_class, rs1, rs2, mask_low, mask_high);
      end
      native_class = random_range(1);
      rd = pick_register(used, fp_data ? RT_FP : RT_INT);
      rs1 = 6'(random_range(63));
      mask_low = 16'(random_word());
      entry = 4'(random_word());
      return load_protected(slot, size, is_unsigned, fp_data, native_class, rd, rs1, mask_low, entry);
    end
    if (store_op) begin
      native_class = random_range(1);
      rs1 = 6'(random_range(63));
      rs2 = 6'(random_range(63));
      imm = random_imm();
      wide = chance(200);
      return store(slot, size, fp_data, native_class, rs1, rs2, imm, wide);
    end
    native_class = random_range(1);
    rd = pick_register(used, fp_data ? RT_FP : RT_INT);
    rs1 = 6'(random_range(63));
    imm = random_imm();
    wide = chance(200);
    return load(slot, size, is_unsigned, fp_data, native_class, rd, rs1, imm, wide);
  endfunction

  function automatic native_op_t random_alu_op(int slot, ref bit used[2][64], ref bit has_ctrl, ref bit needs_commit);
    logic [5:0] list[$];
    logic [5:0] opc;
    alu_op_e condition;
    logic [5:0] rd;
    logic [5:0] rs1;
    logic [5:0] rs2;
    logic [31:0] imm;
    bit wide;
    list = '{6'h00, 6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07, 6'h08, 6'h09, 6'h0A, 6'h0B, 6'h0C,
             6'h20, 6'h21, 6'h22, 6'h26, 6'h27};
    if (!has_ctrl && chance(250)) begin
      has_ctrl = 1'b1;
      case (random_range(3))
        0, 1: begin
          condition = alu_op_e'(6'h10 + random_range(5));
          rs1 = 6'(random_range(63));
          rs2 = 6'(random_range(63));
          imm = 32'(random_word()) & ~32'd3;
          return branch(slot, condition, rs1, rs2, NO_TARGET, imm);
        end
        2: begin
          rd = pick_register(used, RT_INT);
          rs1 = 6'(random_range(63));
          imm = chance(500) ? random_imm() : '0;
          return jalr(slot, rd, rs1, imm);
        end
        default: begin
          needs_commit = 1'b1;
          rs1 = 6'(random_range(63));
          imm = chance(500) ? random_imm() : '0;
          return exit_to(slot, rs1, imm);
        end
      endcase
    end
    opc = list[random_range(list.size() - 1)];
    case (opc)
      6'h01, 6'h21, OPC_PASS_A: begin
        rd = pick_register(used, RT_INT);
        rs1 = 6'(random_range(63));
        rs2 = opc == OPC_PASS_A ? 6'd0 : 6'(random_range(63));
        return alu_reg(slot, opc, rd, rs1, rs2);
      end
      OPC_LUI, OPC_AUIPC: begin
        rd = pick_register(used, RT_INT);
        imm = random_imm();
        wide = chance(300);
        return alu_imm(slot, opc, rd, 6'd0, imm, wide);
      end
      default: begin
        if (random_range(1)) begin
          rd = pick_register(used, RT_INT);
          rs1 = 6'(random_range(63));
          rs2 = 6'(random_range(63));
          return alu_reg(slot, opc, rd, rs1, rs2);
        end
        rd = pick_register(used, RT_INT);
        rs1 = 6'(random_range(63));
        imm = random_imm();
        wide = chance(300);
        return alu_imm(slot, opc, rd, rs1, imm, wide);
      end
    endcase
  endfunction

  function automatic native_op_t random_md_op(ref bit used[2][64]);
    logic [5:0] list[$];
    logic [5:0] opc;
    logic [5:0] rd;
    logic [5:0] rs1;
    logic [5:0] rs2;
    list = '{6'h00, 6'h01, 6'h02, 6'h03, 6'h04, 6'h05, 6'h06, 6'h07, 6'h20, 6'h24, 6'h25, 6'h26, 6'h27};
    opc = list[random_range(list.size() - 1)];
    rd = pick_register(used, RT_INT);
    rs1 = 6'(random_range(63));
    rs2 = 6'(random_range(63));
    return md(md_op_e'(opc[2:0]), opc[5], rd, rs1, rs2);
  endfunction

  function automatic logic [2:0] random_rm(bit rounds);
    if (!rounds) return 3'(random_range(7));
    if (chance(300)) return 3'd7;
    return 3'(random_range(4));
  endfunction

  function automatic native_op_t random_fp_op(int slot, ref bit used[2][64]);
    fp_op_e kind;
    fp_fmt_e fmt;
    reg_type_e rd_kind;
    logic [5:0] rd;
    logic [5:0] rs1;
    logic [5:0] rs2;
    logic [5:0] rs3;
    logic [2:0] rm;
    bit int_unsigned;
    bit int_long;
    fmt = fp_fmt_e'(random_range(1));
    if (chance(200)) begin
      kind = fp_op_e'(3 + random_range(3));
      rd = pick_register(used, RT_FP);
      rs1 = 6'(random_range(63));
      rs2 = 6'(random_range(63));
      rs3 = 6'(random_range(63));
      rm = random_rm(1'b1);
      return fp_fma(slot, kind, fmt, rd, rs1, rs2, rs3, rm);
    end
    do kind = fp_op_e'(random_range(22)); while (kind inside {FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD});
    rd_kind = kind inside {FP_CVT_IF, FP_MV_XF, FP_EQ, FP_LT, FP_LE, FP_CLASS} ? RT_INT : RT_FP;
    rd = pick_register(used, rd_kind);
    rs1 = 6'(random_range(63));
    rs2 = 6'(random_range(63));
    rm = random_rm(fp_rounds(kind, fmt));
    int_unsigned = kind inside {FP_CVT_IF, FP_CVT_FI} ? random_range(1) : 1'b0;
    int_long = kind inside {FP_CVT_IF, FP_CVT_FI} ? random_range(1) : 1'b0;
    return fp_op(slot, kind, fmt, rd, rs1, rs2, rm, fp_fmt_e'(kind == FP_CVT_FF ? !fmt : fmt), int_unsigned,
                 int_long);
  endfunction

  function automatic native_bundle_t random_bundle(bit firmware);
    native_bundle_t bundle;
    native_op_t ops[$];
    bit used[2][64];
    bit has_ctrl;
    bit needs_commit;
    int unsigned words;
    sys_op_e operation;
    logic [5:0] rd;
    logic [5:0] rs1;
    logic [11:0] csr;
    bit immediate_form;
    bit commit;
    logic [5:0] guest_pc_reg;
    logic [7:0] guest_count;

    foreach (used[i, j]) used[i][j] = 1'b0;
    has_ctrl = 1'b0;
    needs_commit = 1'b0;

    if (chance(50)) return empty_bundle(chance(500));
    if (firmware && chance(150)) begin
      if (random_range(1)) begin
        operation = sys_op_e'(random_range(2));
        rd = 6'(random_range(63));
        rs1 = 6'(random_range(63));
        csr = 12'(random_word());
        immediate_form = random_range(1);
        ops.push_back(csr_op(operation, rd, rs1, csr, immediate_form));
      end else begin
        operation = sys_op_e'(SYS_UINT_RETURN + random_range(4));
        rs1 = 6'(random_range(63));
        ops.push_back(firmware_op(operation, rs1));
      end
      commit = chance(200);
      guest_pc_reg = 6'(random_range(63));
      guest_count = 8'(random_word());
      return bundle_of(ops, commit, guest_pc_reg, guest_count);
    end

    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (!chance(550)) continue;
      case (slot)
        SLOT_LS0, SLOT_LS1: ops.push_back(random_mem_op(slot, used));
        SLOT_ALU0, SLOT_ALU1: ops.push_back(random_alu_op(slot, used, has_ctrl, needs_commit));
        SLOT_MD: ops.push_back(random_md_op(used));
        default: ops.push_back(random_fp_op(slot, used));
      endcase
    end

    // Keep within eight words, dropping extension words first and then micro-ops
    do begin
      words = 1;
      foreach (ops[i]) words += ops[i].x ? 2 : 1;
      if (words > MAX_BUNDLE_WORDS) begin
        int victim;
        victim = random_range(ops.size() - 1);
        if (ops[victim].opc == OPC_EXIT && ops[victim].slot >= SLOT_ALU0 && ops[victim].slot <= SLOT_ALU1) begin
          needs_commit = 1'b0;
        end
        ops.delete(victim);
      end
    end while (words > MAX_BUNDLE_WORDS);

    commit = needs_commit || chance(250);
    guest_pc_reg = 6'(random_range(63));
    guest_count = 8'(random_word());
    bundle = bundle_of(ops, commit, guest_pc_reg, guest_count);
    return bundle;
  endfunction

  // One bundle of a chosen illegal kind
  function automatic native_bundle_t illegal_bundle_of_kind(int kind, bit firmware);
    native_op_t ops[$];
    native_op_t op;
    bit commit;
    commit = 1'b0;
    case (kind)
      0: begin
        ops.push_back(alu_reg(SLOT_ALU0, OPC_ADD, 6'd33, 6'd1, 6'd2));
        ops.push_back(md(MD_MUL, 1'b0, 6'd33, 6'd3, 6'd4));
      end
      1: begin
        ops.push_back(load(SLOT_LS1, SIZE_D, 1'b0, 1'b1, 1'b0, 6'd9, 6'd1, 32'd0));
        ops.push_back(fp_op(SLOT_FP1, FP_ADD, FMT_D, 6'd9, 6'd1, 6'd2, 3'd0));
      end
      2: begin
        ops.push_back(branch(SLOT_ALU0, ALU_BEQ, 6'd1, 6'd2, NO_TARGET, 32'd64));
        ops.push_back(jalr(SLOT_ALU1, 6'd0, 6'd5, 32'd0));
      end
      3: ops.push_back(exit_to(SLOT_ALU0, 6'd5, 32'd0));
      4: begin
        op = firmware_op(SYS_TLC_INVAL, 6'd3);
        op.slot = SLOT_ALU1;
        ops.push_back(op);
      end
      5: begin
        ops.push_back(firmware_op(SYS_DCACHE_CLEAN, 6'd3));
        ops.push_back(md(MD_DIV, 1'b0, 6'd7, 6'd3, 6'd4));
      end
      6: ops.push_back(fp_op(SLOT_FP0, FP_MUL, FMT_S, 6'd1, 6'd2, 6'd3, 3'(5 + random_range(1))));
      7: begin
        op = load(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 1'b0, 6'd8, 6'd2, 32'd4);
        op.m = 1'b1;
        ops.push_back(op);
      end
      8: begin
        op = alu_imm(SLOT_ALU1, OPC_ADD, 6'd8, 6'd2, 32'h12345, 1'b1);
        op.m = 1'b1;
        ops.push_back(op);
      end
      9: ops.push_back(alu_reg(SLOT_ALU0, 6'h0D + 6'(random_range(2)), 6'd8, 6'd2, 6'd3));
      10: begin
        op = md(MD_MULH, 1'b0, 6'd8, 6'd2, 6'd3);
        op.opc = random_range(1) ? 6'h21 : 6'h08;
        ops.push_back(op);
      end
      11: begin
        op = fp_op(SLOT_FP1, FP_SQRT, FMT_D, 6'd1, 6'd2, 6'd0, 3'd0);
        op.x = 1'b1;
        ops.push_back(op);
      end
      12: begin
        op = store(SLOT_LS1, SIZE_W, 1'b0, 1'b0, 6'd2, 6'd3, 32'd0);
        op.opc[2] = 1'b1;
        ops.push_back(op);
      end
      13: ops.push_back(load(SLOT_LS0, SIZE_H, 1'b0, 1'b1, 1'b0, 6'd8, 6'd2, 32'd4));
      14: begin
        op = branch(SLOT_ALU1, ALU_BNE, 6'd1, 6'd2, NO_TARGET, 32'd8);
        op.rd = 6'd1;
        ops.push_back(op);
      end
      15: ops.push_back(alu_imm(SLOT_ALU0, OPC_SUB, 6'd8, 6'd2, 32'd3));
      16: ops.push_back(alu_reg(SLOT_ALU1, OPC_LUI, 6'd8, 6'd0, 6'd0));
      17: begin
        op = jal(SLOT_ALU0, 6'd1, NO_TARGET, 32'd0);
        op.x = 1'b0;
        ops.push_back(op);
      end
      18: begin
        op = fp_fma(SLOT_FP0, FP_NMADD, FMT_S, 6'd1, 6'd2, 6'd3, 6'd4, 3'd0);
        op.x = 1'b1;
        ops.push_back(op);
      end
      default: ops.push_back(load(SLOT_LS1, SIZE_D, 1'b1, 1'b0, 1'b0, 6'd8, 6'd2, 32'd8));
    endcase
    return bundle_of(ops, commit, 6'd5, 8'd1);
  endfunction

  // Rare damage to a legal bundle: one flipped bit in the header or a micro-op
  function automatic void mutate(ref logic [31:0] words[$]);
    int index;
    int bit_index;
    index = chance(400) ? 0 : random_range(words.size() - 1);
    bit_index = random_range(31);
    words[index][bit_index] ^= 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Streams: memory image, fetch blocks and the expected bundles
  // ---------------------------------------------------------------------------

  logic [31:0] image[logic [XLEN-1:0]];

  function automatic logic [31:0] image_word(logic [XLEN-1:0] address);
    logic [XLEN-1:0] aligned;
    aligned = {address[XLEN-1:2], 2'b00};
    if (!image.exists(aligned)) image[aligned] = random_word();
    return image[aligned];
  endfunction

  function automatic logic [7:0] image_byte(logic [XLEN-1:0] address);
    logic [31:0] word;
    word = image_word(address);
    return word[8 * address[1:0] +: 8];
  endfunction

  function automatic fetch_block_t make_block(logic [XLEN-1:0] block_pc, int unsigned start, int unsigned finish);
    fetch_block_t block;
    block = '0;
    block.valid = 1'b1;
    block.native = 1'b1;
    block.pc = block_pc;
    block.start = FETCH_OFFSET_W'(start);
    block.finish = (FETCH_OFFSET_W + 1)'(finish);
    for (int i = 0; i < FETCH_BYTES; i++) block.data[8*i +: 8] = image_byte(block_pc + XLEN'(i));
    block.pred.meta = random_double();
    block.pred.kind = ctrl_kind_e'(random_range(6));
    block.pred.target = random_double();
    return block;
  endfunction

  // Block index holding an address, within the blocks of this stream
  function automatic int block_of(logic [XLEN-1:0] address);
    foreach (blocks[i]) begin
      if (address >= blocks[i].pc + XLEN'(blocks[i].start) && address < blocks[i].pc + XLEN'(blocks[i].finish)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Walk the blocks as the decoder must, decoding each bundle with the reference
  function automatic void build_expected(bit firmware, logic [2:0] frm);
    logic [XLEN-1:0] address;
    int block;
    expected.delete();
    expected_index = 0;
    block = 0;
    address = blocks[0].pc + XLEN'(blocks[0].start);
    forever begin
      logic [31:0] words[$];
      expected_t item;
      int last;
      int fault_block;
      logic [XLEN-1:0] fault_address;
      logic [XLEN-1:0] byte_address;
      int available;

      // Words of the bundle as the blocks deliver them, following a taken prediction
      available = 0;
      last = block;
      fault_block = -1;
      fault_address = '0;
      byte_address = address;
      for (int k = 0; k < 4 * MAX_BUNDLE_WORDS; k++) begin
        int current;
        current = last;
        if (byte_address >= blocks[current].pc + XLEN'(blocks[current].finish)) begin
          if (blocks[current].pred.taken || blocks[current].finish != FETCH_BYTES || current + 1 >= blocks.size() ||
              blocks[current + 1].pc != blocks[current].pc + FETCH_BYTES || blocks[current + 1].start != 0) begin
            break;
          end
          current++;
          last = current;
        end
        if (k % 4 == 0) words.push_back('0);
        words[k / 4][8 * (k % 4) +: 8] = blocks[current].data[8 * (byte_address - blocks[current].pc) +: 8];
        if (blocks[current].fault.valid && fault_block < 0) begin
          fault_block = current;
          fault_address = byte_address;
        end
        available++;
        byte_address++;
      end
      if (available < 4) return;
      while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);

      item.bundle = decode_bundle(words, address, firmware, frm, item.info);
      item.first_block = block;
      item.check_meta = 1'b1;
      item.check_pred = 1'b1;
      item.corrected_ok = 1'b0;
      item.corrected_target = '0;

      // A bundle longer than the bytes on offer is never delivered
      if (!item.info.illegal && int'(4 * item.info.words) > available) return;
      if (item.info.illegal && words[0][3:0] != 0 && words[0][3:0] <= MAX_BUNDLE_WORDS &&
          int'(4 * words[0][3:0]) > available) begin
        return;
      end

      // Block of the last byte
      item.last_block = block;
      if (!item.info.illegal) begin
        logic [XLEN-1:0] last_byte;
        last_byte = address + XLEN'(4 * item.info.words - 1);
        while (last_byte >= blocks[item.last_block].pc + XLEN'(blocks[item.last_block].finish)) item.last_block++;
      end

      // Fetch fault on a byte the bundle needs. A fault of the header's own
      // block comes first; otherwise a bundle at an address that is not 4-byte
      // aligned is illegal from its address alone, before any later byte.
      if (fault_block >= 0 && (address[1:0] == 2'b00 || blocks[block].fault.valid)) begin
        int unsigned needed;
        needed = item.info.illegal ? 4 : 4 * item.info.words;
        if (words[0][3:0] != 0 && words[0][3:0] <= MAX_BUNDLE_WORDS) needed = 4 * words[0][3:0];
        if (blocks[block].fault.valid) needed = 1;
        if (fault_address < address + XLEN'(needed)) begin
          item.bundle.slot = '0;
          item.bundle.commit.valid = 1'b0;
          item.bundle.has_ctrl = 1'b0;
          item.bundle.serialize = 1'b0;
          item.bundle.fault.valid = 1'b1;
          item.bundle.fault.cause = blocks[fault_block].fault.cause;
          item.bundle.fault.tval = fault_address;
          item.info.illegal = 1'b1;
          item.info.reason = "fetch fault";
        end
      end

      // Prediction of the block the bundle ends in
      if (!item.info.illegal) begin
        fetch_block_t ending;
        ending = blocks[item.last_block];
        item.check_meta = item.first_block == item.last_block;
        item.bundle.pred.taken = 1'b0;
        if (ending.pred.taken && address + XLEN'(4 * item.info.words) == ending.pc + XLEN'(ending.finish)) begin
          item.bundle.pred.taken = 1'b1;
          item.bundle.pred.target = ending.pred.target;
          item.check_meta = 1'b1;
          // A prediction on a bundle without a control transfer is corrected, and the
          // contract leaves the delivered prediction open
          item.check_pred = item.bundle.has_ctrl;
        end
        item.bundle.pred.meta = ending.pred.meta;

        // A direct jump that was not predicted may come with the prediction its decode
        // redirect made: taken, to the jump's own target
        if (!item.bundle.pred.taken && item.bundle.pred.kind inside {CT_JAL, CT_CALL}) begin
          for (int slot = SLOT_ALU0; slot <= SLOT_ALU1; slot++) begin
            if (item.bundle.slot[slot].valid && item.bundle.slot[slot].op == OP_W'(ALU_JAL)) begin
              item.corrected_ok = 1'b1;
              item.corrected_target = address + {{32{item.bundle.slot[slot].imm[31]}}, item.bundle.slot[slot].imm};
            end
          end
        end
      end

      expected.push_back(item);
      if (item.info.illegal) return;

      // Next bundle: after a taken prediction, at the start of the next block
      address = address + XLEN'(4 * item.info.words);
      block = item.last_block;
      if (item.bundle.pred.taken) begin
        if (block + 1 >= blocks.size()) return;
        block++;
        address = blocks[block].pc + XLEN'(blocks[block].start);
      end else if (address >= blocks[block].pc + XLEN'(blocks[block].finish)) begin
        if (block + 1 >= blocks.size()) return;
        block++;
      end
    end
  endfunction

  // Blocks that cover [first, last) sequentially
  function automatic void add_blocks(logic [XLEN-1:0] first, logic [XLEN-1:0] last, int unsigned final_finish);
    logic [XLEN-1:0] block_pc;
    block_pc = {first[XLEN-1:5], 5'd0};
    while (block_pc < last) begin
      int unsigned start;
      int unsigned finish;
      start = block_pc == {first[XLEN-1:5], 5'd0} ? first[4:0] : 0;
      finish = (block_pc + FETCH_BYTES >= last) ? final_finish : FETCH_BYTES;
      blocks.push_back(make_block(block_pc, start, finish));
      block_pc += FETCH_BYTES;
    end
  endfunction

  function automatic void place_routine(lod_native_routine routine);
    foreach (routine.image[i]) image[routine.base + XLEN'(4 * i)] = routine.image[i];
  endfunction

  function automatic void place_words(logic [XLEN-1:0] address, logic [31:0] words[$]);
    foreach (words[i]) image[address + XLEN'(4 * i)] = words[i];
  endfunction

  // A random stream: bundles laid one after another from a random address
  function automatic void new_random_stream(bit firmware);
    logic [XLEN-1:0] base;
    logic [XLEN-1:0] address;
    int unsigned count;
    image.delete();
    blocks.delete();
    base = 64'h0000_0000_8100_0000 + XLEN'(random_range(1 << 16) * 4);
    if (chance(15)) base[1:0] = 2'd2;
    address = base;
    count = 1 + random_range(40);
    for (int i = 0; i < int'(count); i++) begin
      native_bundle_t bundle;
      logic [31:0] words[$];
      int kind;
      if (chance(illegal_permille)) begin
        kind = random_range(19);
        bundle = illegal_bundle_of_kind(kind, firmware);
      end else begin
        bundle = random_bundle(firmware);
      end
      encode_bundle(bundle, words);
      if (chance(mutate_permille)) mutate(words);
      place_words(address, words);
      address += XLEN'(4 * words.size());
    end
    for (int i = 0; i < int'(PAD_WORDS); i++) begin
      image[address] = header_word(1, '0, 1'b0, '0, '0);
      address += 4;
    end
    add_blocks(base, address, FETCH_BYTES);

    // Now and then one block carries a fetch fault
    if (chance(60)) begin
      int victim;
      victim = random_range(blocks.size() - 1);
      blocks[victim].fault.valid = 1'b1;
      blocks[victim].fault.cause = random_range(1) ? EXC_INST_PAGE_FAULT : EXC_INST_ACCESS;
      blocks[victim].fault.tval = blocks[victim].pc + XLEN'(blocks[victim].start);
    end
  endfunction

  // A routine with a JAL from bundle 2 to bundle 5, as a linked routine lays it out
  function automatic lod_native_routine jal_routine(bit firmware);
    lod_native_routine routine;
    native_op_t ops[$];
    native_bundle_t bundle;
    routine = new(40'h00_8200_0000 + 40'(random_range(255) * 16));
    for (int i = 0; i < 8; i++) begin
      if (i == 2) begin
        ops.delete();
        ops.push_back(alu_reg(SLOT_ALU0, OPC_ADD, 6'd40, 6'd41, 6'd42));
        ops.push_back(jal(SLOT_ALU1, random_range(1) ? 6'd1 : 6'd0, 5));
        bundle = bundle_of(ops);
      end else begin
        do bundle = random_bundle(firmware);
        while (bundle.ops.size() != 0 && bundle.ops[0].opc == OPC_EXIT);
        foreach (bundle.ops[k]) begin
          if (bundle.ops[k].slot inside {SLOT_ALU0, SLOT_ALU1} && bundle.ops[k].opc >= 6'h10 &&
              bundle.ops[k].opc <= 6'h18) begin
            bundle.ops[k] = alu_reg(bundle.ops[k].slot, OPC_ADD, 6'd0, 6'd1, 6'd2);
          end
        end
      end
      void'(routine.add(bundle));
    end
    routine.layout();
    return routine;
  endfunction

  function automatic void new_jal_stream(stream_kind_e kind, bit firmware);
    lod_native_routine routine;
    logic [XLEN-1:0] jal_end;
    logic [XLEN-1:0] target;
    logic [XLEN-1:0] routine_end;
    image.delete();
    blocks.delete();
    routine = jal_routine(firmware);
    place_routine(routine);
    routine_end = routine.end_address();
    for (int i = 0; i < int'(PAD_WORDS); i++) image[routine_end + XLEN'(4 * i)] = header_word(1, '0, 1'b0, '0, '0);
    routine_end += XLEN'(4 * PAD_WORDS);
    jal_end = routine.address[3];
    target = routine.address[5];
    redirect_target = target;
    if (kind == STREAM_JAL_PREDICTED) begin
      int unsigned finish;
      finish = jal_end[4:0] == 0 ? FETCH_BYTES : jal_end[4:0];
      add_blocks(routine.base, jal_end, finish);
      blocks[blocks.size() - 1].pred.taken = 1'b1;
      blocks[blocks.size() - 1].pred.target = target;
      blocks[blocks.size() - 1].pred.kind = CT_JAL;
      add_blocks(target, routine_end, FETCH_BYTES);
    end else if (kind == STREAM_FALSE_PREDICTION) begin
      // Predicted taken at the end of bundle 1, which holds no control transfer
      logic [XLEN-1:0] end_one;
      int unsigned finish;
      end_one = routine.address[2];
      finish = end_one[4:0] == 0 ? FETCH_BYTES : end_one[4:0];
      add_blocks(routine.base, end_one, finish);
      blocks[blocks.size() - 1].pred.taken = 1'b1;
      blocks[blocks.size() - 1].pred.target = target;
      add_blocks(target, routine_end, FETCH_BYTES);
      redirect_target = end_one;
    end else begin
      add_blocks(routine.base, routine_end, FETCH_BYTES);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------

  function automatic string uop_diff(uop_t seen, uop_t want);
    string text;
    text = "";
    if (seen.unit != want.unit) text = {text, $sformatf(" unit %0d/%0d", seen.unit, want.unit)};
    if (seen.op != want.op) text = {text, $sformatf(" op %0d/%0d", seen.op, want.op)};
    if (seen.word != want.word) text = {text, $sformatf(" word %0d/%0d", seen.word, want.word)};
    if (seen.use_imm != want.use_imm) text = {text, $sformatf(" use_imm %0d/%0d", seen.use_imm, want.use_imm)};
    if (seen.seq != want.seq) text = {text, $sformatf(" seq %0d/%0d", seen.seq, want.seq)};
    if (seen.rs1 != want.rs1 || seen.rs1_type != want.rs1_type) begin
      text = {text, $sformatf(" rs1 %0d:%0d/%0d:%0d", seen.rs1_type, seen.rs1, want.rs1_type, want.rs1)};
    end
    if (seen.rs2 != want.rs2 || seen.rs2_type != want.rs2_type) begin
      text = {text, $sformatf(" rs2 %0d:%0d/%0d:%0d", seen.rs2_type, seen.rs2, want.rs2_type, want.rs2)};
    end
    if (seen.rs3 != want.rs3 || seen.rs3_type != want.rs3_type) begin
      text = {text, $sformatf(" rs3 %0d:%0d/%0d:%0d", seen.rs3_type, seen.rs3, want.rs3_type, want.rs3)};
    end
    if (seen.rd != want.rd || seen.rd_type != want.rd_type) begin
      text = {text, $sformatf(" rd %0d:%0d/%0d:%0d", seen.rd_type, seen.rd, want.rd_type, want.rd)};
    end
    if (seen.imm != want.imm) text = {text, $sformatf(" imm %h/%h", seen.imm, want.imm)};
    if (seen.mem != want.mem) text = {text, $sformatf(" mem %h/%h", seen.mem, want.mem)};
    if (seen.fp != want.fp) text = {text, $sformatf(" fp %h/%h", seen.fp, want.fp)};
    return text;
  endfunction

  function automatic string words_text(bundle_t bundle);
    return $sformatf("header %h first op %h at %h", bundle.inst_first, bundle.inst_second, bundle.pc);
  endfunction

  task automatic compare_bundle(bundle_t seen, expected_t item);
    bundle_t want;
    string what;
    want = item.bundle;
    what = $sformatf("bundle %0d at %h", expected_index, want.pc);

    if (seen.native !== 1'b1 || seen.pc !== want.pc) begin
      report_error($sformatf("%s: native %b pc %h, expected native 1 pc %h", what, seen.native, seen.pc, want.pc));
      return;
    end
    if (seen.fault.valid !== want.fault.valid || (want.fault.valid &&
        (seen.fault.cause !== want.fault.cause || seen.fault.tval !== want.fault.tval))) begin
      report_error($sformatf("%s: fault %b cause %0d tval %h, expected %b cause %0d tval %h (%s; %s)", what,
                             seen.fault.valid, seen.fault.cause, seen.fault.tval, want.fault.valid,
                             want.fault.cause, want.fault.tval, item.info.reason, words_text(want)));
      return;
    end
    if (want.fault.valid) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (seen.slot[slot].valid !== 1'b0) report_error($sformatf("%s: faulting bundle with slot %0d valid", what, slot));
      end
      if (seen.commit.valid !== 1'b0) report_error($sformatf("%s: faulting bundle with the commit attribute", what));
      return;
    end

    if (seen.pc_second !== want.pc_second || seen.pc_next !== want.pc_next) begin
      report_error($sformatf("%s: pc_second %h pc_next %h, expected %h %h", what, seen.pc_second, seen.pc_next,
                             want.pc_second, want.pc_next));
    end
    if (seen.guest_count !== 2'd0 || seen.fault_seq !== 1'b0) begin
      report_error($sformatf("%s: guest_count %0d fault_seq %0d, expected 0", what, seen.guest_count, seen.fault_seq));
    end
    if (seen.serialize !== want.serialize || seen.has_ctrl !== want.has_ctrl) begin
      report_error($sformatf("%s: serialize %b has_ctrl %b, expected %b %b (%s)", what, seen.serialize,
                             seen.has_ctrl, want.serialize, want.has_ctrl, words_text(want)));
    end
    if (seen.commit.valid !== want.commit.valid ||
        (want.commit.valid && (seen.commit.guest_pc_reg !== want.commit.guest_pc_reg ||
                               seen.commit.guest_count !== want.commit.guest_count))) begin
      report_error($sformatf("%s: commit %b/%0d/%0d, expected %b/%0d/%0d", what, seen.commit.valid,
                             seen.commit.guest_pc_reg, seen.commit.guest_count, want.commit.valid,
                             want.commit.guest_pc_reg, want.commit.guest_count));
    end
    if (seen.inst_first !== want.inst_first || seen.inst_second !== want.inst_second) begin
      report_error($sformatf("%s: inst_first %h inst_second %h, expected %h %h", what, seen.inst_first,
                             seen.inst_second, want.inst_first, want.inst_second));
    end
    if (item.corrected_ok && seen.pred.taken === 1'b1 && seen.pred.target === item.corrected_target) begin
      want.pred.taken = 1'b1;
      want.pred.target = item.corrected_target;
    end
    if (item.check_pred && (seen.pred.kind !== want.pred.kind || seen.pred.taken !== want.pred.taken ||
        (want.pred.taken && seen.pred.target !== want.pred.target) ||
        (item.check_meta && seen.pred.meta !== want.pred.meta))) begin
      report_error($sformatf("%s: pred kind %0d taken %b target %h meta %h, expected %0d %b %h %h%s", what,
                             seen.pred.kind, seen.pred.taken, seen.pred.target, seen.pred.meta, want.pred.kind,
                             want.pred.taken, want.pred.target, want.pred.meta, item.check_meta ? "" : " (meta free)"));
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (seen.slot[slot].valid !== want.slot[slot].valid) begin
        report_error($sformatf("%s: slot %0d valid %b, expected %b (%s)", what, slot, seen.slot[slot].valid,
                               want.slot[slot].valid, words_text(want)));
      end else if (want.slot[slot].valid && seen.slot[slot] !== want.slot[slot]) begin
        report_error($sformatf("%s: slot %0d differs (seen/expected):%s", what, slot,
                               uop_diff(seen.slot[slot], want.slot[slot])));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Fetch queue model and the main loop
  // ---------------------------------------------------------------------------

  task automatic drive_window();
    fetch_dec_window = '0;
    for (int i = 0; i < 2; i++) begin
      if (i < queue.size()) fetch_dec_window[i] = queue[i];
      else fetch_dec_window[i].data = {8{random_word()}};
    end
  endtask

  task automatic start_stream();
    bit firmware;
    logic [2:0] frm;
    firmware = chance(150);
    frm = chance(100) ? 3'(5 + random_range(2)) : 3'(random_range(4));
    csr_cfg.firmware = firmware;
    csr_cfg.frm = frm;
    case (random_range(19))
      0: stream_kind = STREAM_JAL_PREDICTED;
      1: stream_kind = STREAM_JAL_UNPREDICTED;
      2: stream_kind = STREAM_FALSE_PREDICTION;
      default: stream_kind = STREAM_RANDOM;
    endcase
    if (stream_kind == STREAM_RANDOM) new_random_stream(firmware);
    else new_jal_stream(stream_kind, firmware);
    build_expected(firmware, frm);
    kind_count[stream_kind]++;
    next_block = 0;
    redirect_seen = 1'b0;
    jal_redirects = 0;
    ignore_after_redirect = 1'b0;
    stream_count++;
  endtask

  initial begin
    int unsigned streams;
    int unsigned cycle;
    int unsigned quiet;
    int unsigned wait_cycles;
    int unsigned reset_stream;
    bit have_held;
    bundle_t held;
    bit stall;
    bit flush;
    bit stream_done;

    if (!$value$plusargs("seed=%d", random_state)) begin
      $display("ERROR no +seed given");
      $display("TEST FAILED");
      $finish;
    end
    if (!$value$plusargs("streams=%d", streams)) streams = 400;
    if (!$value$plusargs("stall=%d", stall_permille)) stall_permille = 250;
    if (!$value$plusargs("flush=%d", flush_permille)) flush_permille = 8;
    if (!$value$plusargs("fetch=%d", fetch_permille)) fetch_permille = 700;
    if (!$value$plusargs("mutate=%d", mutate_permille)) mutate_permille = 40;
    if (!$value$plusargs("illegal=%d", illegal_permille)) illegal_permille = 30;
    reset_stream = 1 + random_range(streams - 1);

    csr_cfg = '0;
    csr_cfg.priv = PRIV_M;
    csr_cfg.native_mode = 1'b1;
    csr_cfg.native_enable = 1'b1;
    csr_cfg.guest_enable = 1'b1;
    fetch_dec_window = '0;
    issue_dec_stall = 1'b0;
    issue_dec_flush = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned s = 0; s < streams; s++) begin
      // Change inputs only after the edge that sampled the flush
      #1;
      issue_dec_flush = 1'b0;
      issue_dec_stall = 1'b0;
      start_stream();
      queue.delete();
      have_held = 1'b0;
      quiet = 0;
      wait_cycles = 0;
      stream_done = 1'b0;
      cycle = 0;

      forever begin
        // Inputs of this cycle
        #1;
        while (next_block < blocks.size() && queue.size() < QUEUE_BLOCKS && chance(fetch_permille)) begin
          queue.push_back(blocks[next_block]);
          next_block++;
        end
        drive_window();
        stall = chance(stall_permille);
        flush = chance(flush_permille) || stream_done;
        issue_dec_stall = stall;
        issue_dec_flush = flush;

        // Reset once in mid-traffic: everything is dropped and the stream starts over
        if (s == reset_stream && cycle == 7) begin
          // The fetch queue shares the reset, so the window is empty while it lasts
          rst_n = 1'b0;
          queue.delete();
          drive_window();
          repeat (3) begin
            @(negedge clk);
            if (ndec_issue_bundle.valid !== 1'b0 || ndec_fetch_consume.valid !== 1'b0 ||
                ndec_fetch_redirect.valid !== 1'b0) begin
              report_error($sformatf("outputs not idle in reset: bundle valid %b, consume valid %b, redirect valid %b",
                                     ndec_issue_bundle.valid, ndec_fetch_consume.valid, ndec_fetch_redirect.valid));
            end
          end
          @(posedge clk);
          #1 rst_n = 1'b1;
          queue.delete();
          next_block = 0;
          expected_index = 0;
          have_held = 1'b0;
          issue_dec_flush = 1'b0;
          cycle++;
          $display("[%0t] reset in mid-traffic, stream %0d", $time, s);
          continue;
        end

        @(negedge clk);
        cycle++;

        // D2 must keep a stalled bundle
        if (have_held) begin
          if (ndec_issue_bundle.valid !== 1'b1 || ndec_issue_bundle !== held) begin
            report_error($sformatf("stalled bundle at %h changed or dropped", held.pc));
          end
        end
        have_held = 1'b0;

        // Redirects: for the directed JAL and prediction streams, and in a random
        // stream for a legal JAL that a flipped bit made, to its own target
        if (ndec_fetch_redirect.valid === 1'b1 && stream_kind == STREAM_RANDOM && !redirect_seen) begin
          for (int i = (expected_index > 0 ? expected_index - 1 : 0); i <= expected_index && i < expected.size(); i++) begin
            if (expected[i].corrected_ok && !expected[i].info.illegal && !expected[i].bundle.pred.taken) begin
              redirect_target = expected[i].corrected_target;
              jal_redirects++;
            end
          end
        end
        if (ndec_fetch_redirect.valid === 1'b1) begin
          if ((stream_kind == STREAM_RANDOM && jal_redirects == 0) || stream_kind == STREAM_JAL_PREDICTED) begin
            report_error($sformatf("unexpected decode redirect to %h", ndec_fetch_redirect.pc));
            for (int i = (expected_index > 1 ? expected_index - 2 : 0); i <= expected_index && i < expected.size(); i++) begin
              $display("  bundle %0d at %h: %s, illegal %b %s, kind %s", i, expected[i].bundle.pc,
                       words_text(expected[i].bundle), expected[i].info.illegal, expected[i].info.reason,
                       expected[i].bundle.pred.kind.name());
            end
          end else if (!redirect_seen) begin
            redirect_seen = 1'b1;
            redirect_count++;
            if (ndec_fetch_redirect.pc !== redirect_target || ndec_fetch_redirect.native !== 1'b1) begin
              report_error($sformatf("decode redirect to %h native %b, expected %h native 1",
                                     ndec_fetch_redirect.pc, ndec_fetch_redirect.native, redirect_target));
            end
          end
        end

        // Delivered bundle
        if (ndec_issue_bundle.valid === 1'bx) report_error("ndec_issue_bundle.valid unknown");
        if (ndec_issue_bundle.valid === 1'b1 && !flush) begin
          if (stall) begin
            have_held = 1'b1;
            held = ndec_issue_bundle;
            stall_count++;
          end else if (ignore_after_redirect) begin
            // Bundles after a corrected prediction are dropped by the flush that follows
          end else if (expected_index >= expected.size()) begin
            report_error($sformatf("bundle at %h delivered past the end of the stream (%0d expected)",
                                   ndec_issue_bundle.pc, expected.size()));
          end else begin
            compare_bundle(ndec_issue_bundle, expected[expected_index]);
            bundle_count++;
            if (expected[expected_index].info.illegal) begin
              if (expected[expected_index].info.reason == "fetch fault") fault_count++;
              else illegal_count++;
              reason_count[expected[expected_index].info.reason]++;
            end
            if (expected[expected_index].first_block != expected[expected_index].last_block) straddle_count++;
            for (int slot = 0; slot < NUM_SLOTS; slot++) begin
              if (expected[expected_index].bundle.slot[slot].valid) slot_count[slot]++;
            end
            control_count[expected[expected_index].bundle.pred.kind]++;
            if (!expected[expected_index].info.illegal &&
                ((stream_kind == STREAM_FALSE_PREDICTION && expected[expected_index].bundle.pc_next == redirect_target) ||
                 (stream_kind == STREAM_JAL_UNPREDICTED && expected[expected_index].bundle.pred.kind inside {CT_JAL, CT_CALL}) ||
                 (stream_kind == STREAM_RANDOM && expected[expected_index].corrected_ok
                  && !expected[expected_index].bundle.pred.taken))) begin
              ignore_after_redirect = 1'b1;
            end
            expected_index++;
          end
        end

        // Fetch queue follows the decoder's consumption; a flush empties it
        if (ndec_fetch_consume.valid === 1'b1 && !flush) begin
          int pops;
          pops = ndec_fetch_consume.pop;
          if (pops > queue.size()) begin
            report_error($sformatf("consume pops %0d blocks with %0d in the queue", pops, queue.size()));
            pops = queue.size();
          end
          repeat (pops) void'(queue.pop_front());
          if (queue.size() != 0) queue[0].start = ndec_fetch_consume.start;
        end

        @(posedge clk);

        if (flush) begin
          flush_count++;
          break;
        end

        // End of stream: every expected bundle delivered, then a quiet spell before the flush
        if (expected_index >= expected.size() || ignore_after_redirect) begin
          quiet++;
          if (quiet > 6 + random_range(6)) stream_done = 1'b1;
        end
        wait_cycles = (ndec_issue_bundle.valid === 1'b1) ? 0 : wait_cycles + 1;
        if (wait_cycles > STALL_LIMIT && expected_index < expected.size()) begin
          report_error($sformatf("no bundle for %0d cycles, next expected at %h (%0d of %0d delivered, %0d of %0d blocks sent)",
                                 STALL_LIMIT, expected[expected_index].bundle.pc, expected_index, expected.size(),
                                 next_block, blocks.size()));
          stream_done = 1'b1;
        end
        if (stream_kind inside {STREAM_JAL_UNPREDICTED, STREAM_FALSE_PREDICTION, STREAM_RANDOM} && stream_done && !redirect_seen &&
            ignore_after_redirect) begin
          string culprit;
          culprit = "";
          foreach (expected[i]) begin
            if (expected[i].bundle.pred.taken || (expected[i].bundle.pred.kind inside {CT_JAL, CT_CALL})) begin
              culprit = {culprit, $sformatf(" bundle %0d at %h: %s, pred taken %b", i, expected[i].bundle.pc,
                                            words_text(expected[i].bundle), expected[i].bundle.pred.taken)};
            end
          end
          report_error($sformatf("no decode redirect to %h in a %s stream (%0d of %0d bundles delivered);%s",
                                 redirect_target, stream_kind.name(), expected_index, expected.size(), culprit));
          if ($test$plusargs("trace")) begin
            foreach (blocks[i]) $display("  block %0d pc %h start %0d finish %0d taken %b", i, blocks[i].pc,
                                         blocks[i].start, blocks[i].finish, blocks[i].pred.taken);
            foreach (expected[i]) $display("  bundle %0d at %h next %h illegal %b %s", i, expected[i].bundle.pc,
                                           expected[i].bundle.pc_next, expected[i].info.illegal, expected[i].info.reason);
          end
        end
      end
    end

    $display("streams %0d, bundles %0d (illegal %0d, fetch faults %0d, straddling %0d), stalled %0d, flushes %0d",
             stream_count, bundle_count, illegal_count, fault_count, straddle_count, stall_count, flush_count);
    $display("micro-ops per slot: LS0 %0d LS1 %0d ALU0 %0d ALU1 %0d MD %0d FP0 %0d FP1 %0d", slot_count[0],
             slot_count[1], slot_count[2], slot_count[3], slot_count[4], slot_count[5], slot_count[6]);
    $display("streams by kind: random %0d, predicted JAL %0d, unpredicted JAL %0d, false prediction %0d; redirects %0d",
             kind_count[0], kind_count[1], kind_count[2], kind_count[3], redirect_count);
    $display("control transfers: branch %0d jal %0d jalr %0d call %0d return %0d exit %0d", control_count[CT_BRANCH],
             control_count[CT_JAL], control_count[CT_JALR], control_count[CT_CALL], control_count[CT_RETURN],
             control_count[CT_EXIT]);
    foreach (reason_count[reason]) $display("  faulting bundles: %-45s %0d", reason, reason_count[reason]);
    $display("errors %0d", error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
