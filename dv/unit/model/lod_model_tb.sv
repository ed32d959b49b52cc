// Directed self-tests of the native reference model, the bundle builder and the reference decoder
module lod_model_tb;
  import lod_pkg::*;
  import lod_native_pkg::*;
  import lod_native_model_pkg::*;

  localparam logic [PADDR_W-1:0] CODE_BASE = 40'h00_8100_0000;
  localparam logic [PADDR_W-1:0] DATA_BASE = 40'h00_8200_0000;
  localparam logic [XLEN-1:0] GUEST_ENTRY = 64'h0000_0000_8000_1000;

  int unsigned error_count;
  int unsigned test_count;

  task automatic expect_value(string what, logic [63:0] seen, logic [63:0] expected);
    if (seen !== expected) begin
      error_count++;
      $display("ERROR %s: expected %h seen %h", what, expected, seen);
    end
  endtask

  task automatic expect_event(string what, model_result_t seen, model_event_e kind);
    if (seen.kind != kind) begin
      error_count++;
      $display("ERROR %s: expected event %s seen %s (%s)", what, kind.name(), seen.kind.name(), seen.detail);
    end
  endtask

  task automatic expect_rollback(string what, model_result_t seen, cause_e cause);
    expect_event(what, seen, MODEL_ROLLBACK);
    if (seen.kind == MODEL_ROLLBACK && seen.cause != cause) begin
      error_count++;
      $display("ERROR %s: rollback cause %s, expected %s", what, seen.cause.name(), cause.name());
    end
  endtask

  function automatic model_result_t run_bundle(lod_native_model model, native_bundle_t bundle);
    logic [31:0] words[$];
    encode_bundle(bundle, words);
    return model.execute_words(words, model.native_pc);
  endfunction

  // Run a routine from its first bundle until it leaves native mode or a step limit
  function automatic model_result_t run_routine(lod_native_model model, lod_native_routine routine,
                                                int unsigned limit, ref int unsigned steps);
    model_result_t result;
    model.load_routine(routine);
    model.enter_native(routine.address[0], GUEST_ENTRY);
    steps = 0;
    do begin
      result = model.step();
      steps++;
    end while (model.native_mode && steps < limit &&
               result.kind inside {MODEL_NONE, MODEL_COMMIT});
    return result;
  endfunction

  function automatic lod_native_model fresh_model();
    lod_native_model model;
    model = new();
    for (int i = 1; i < 64; i++) model.x[i] = 64'(i) * 64'h0101;
    model.x[10] = 64'(DATA_BASE);
    model.x[11] = 64'(DATA_BASE) + 64'h100;
    model.write_dword(DATA_BASE, 64'h1111_2222_3333_4444);
    model.write_dword(DATA_BASE + 8, 64'h5555_6666_7777_8888);
    model.enter_native(CODE_BASE, GUEST_ENTRY);
    return model;
  endfunction

  // Header and slot order of the contract's example bundle
  task automatic test_encoding();
    native_op_t ops[$];
    logic [31:0] words[$];
    bundle_t decoded;
    decode_info_t info;
    test_count++;
    ops.push_back(md(MD_MUL, 1'b0, 6'd42, 6'd40, 6'd41));
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd41, 6'd40, 32'h1234_5678));
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd40, 6'd10, 32'd0));
    encode_bundle(bundle_of(ops), words);
    expect_value("example length", words.size(), 5);
    expect_value("example LEN", words[0][3:0], 5);
    expect_value("example SLOTS", words[0][10:4], 7'b0010101);
    expect_value("example order: load first", words[1][7:2], 6'h03);
    expect_value("example order: immediate after add", words[3], 32'h1234_5678);
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd0, info);
    expect_value("example decodes legal", info.illegal, 0);
    expect_value("example pc_next", decoded.pc_next, 64'(CODE_BASE) + 20);
    expect_value("example ALU0 immediate", decoded.slot[SLOT_ALU0].imm, 32'h1234_5678);
    expect_value("example ALU0 use_imm", decoded.slot[SLOT_ALU0].use_imm, 1);
    expect_value("example ALU0 rs2 type", decoded.slot[SLOT_ALU0].rs2_type, RT_NONE);
    expect_value("example MD op", decoded.slot[SLOT_MD].op, MD_MUL);
    expect_value("example LS1 empty", decoded.slot[SLOT_LS1].valid, 0);
    expect_value("example inst_second", decoded.inst_second, words[1]);
  endtask

  // Illegal forms found by the decoder
  task automatic test_illegal_decode();
    logic [31:0] words[$];
    bundle_t decoded;
    decode_info_t info;
    native_op_t ops[$];
    test_count++;

    // Two micro-ops writing x40
    ops.push_back(alu_reg(SLOT_ALU0, OPC_ADD, 6'd40, 6'd1, 6'd2));
    ops.push_back(alu_reg(SLOT_ALU1, OPC_SUB, 6'd40, 6'd1, 6'd2));
    encode_bundle(bundle_of(ops), words);
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd0, info);
    expect_value("double write is illegal", info.illegal, 1);
    expect_value("illegal cause", decoded.fault.cause, EVT_ILLEGAL_BUNDLE);
    expect_value("illegal tval", decoded.fault.tval, 64'(CODE_BASE));
    expect_value("illegal has no slot", decoded.slot[SLOT_ALU0].valid, 0);

    // Writes of x0 do not count
    ops.delete();
    ops.push_back(alu_reg(SLOT_ALU0, OPC_ADD, 6'd0, 6'd1, 6'd2));
    ops.push_back(alu_reg(SLOT_ALU1, OPC_SUB, 6'd0, 6'd1, 6'd2));
    encode_bundle(bundle_of(ops), words);
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd0, info);
    expect_value("x0 written twice is legal", info.illegal, 0);
    expect_value("x0 destination type", decoded.slot[SLOT_ALU0].rd_type, RT_NONE);

    // EXIT without the commit attribute
    ops.delete();
    ops.push_back(exit_to(SLOT_ALU0, 6'd5, 32'd0));
    encode_bundle(bundle_of(ops), words);
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd0, info);
    expect_value("EXIT without C is illegal", info.illegal, 1);

    // LEN one word too long
    encode_bundle(bundle_of(ops, 1'b1, 6'd5, 8'd1), words);
    words[0][3:0] = words[0][3:0] + 1;
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd0, info);
    expect_value("LEN too long is illegal", info.illegal, 1);

    // Dynamic rounding with frm of 5
    ops.delete();
    ops.push_back(fp_op(SLOT_FP0, FP_ADD, FMT_D, 6'd1, 6'd2, 6'd3, 3'd7));
    encode_bundle(bundle_of(ops), words);
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd5, info);
    expect_value("dynamic rounding with frm 5 is illegal", info.illegal, 1);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd2, info);
    expect_value("dynamic rounding with frm 2 is legal", info.illegal, 0);

    // Firmware operation outside firmware context
    ops.delete();
    ops.push_back(firmware_op(SYS_TLC_INVAL, 6'd0));
    encode_bundle(bundle_of(ops), words);
    while (words.size() < MAX_BUNDLE_WORDS) words.push_back('0);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b0, 3'd0, info);
    expect_value("firmware operation outside firmware is illegal", info.illegal, 1);
    decoded = decode_bundle(words, 64'(CODE_BASE), 1'b1, 3'd0, info);
    expect_value("firmware operation in firmware is legal", info.illegal, 0);
    expect_value("firmware operation serializes", decoded.serialize, 1);
    expect_value("firmware operation unit", decoded.slot[SLOT_ALU0].unit, UNIT_SYS);
    expect_value("firmware operation op", decoded.slot[SLOT_ALU0].op, SYS_TLC_INVAL);
  endtask

  // Same-bundle rules: loads feed ALU operands, addresses see the old value
  task automatic test_same_bundle();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    test_count++;
    model = fresh_model();

    // ld x40, 0(x10) with add x41, x40, x11: the add sees the load
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd40, 6'd10, 32'd0));
    ops.push_back(alu_reg(SLOT_ALU0, OPC_ADD, 6'd41, 6'd40, 6'd11));
    result = run_bundle(model, bundle_of(ops));
    expect_event("load feeding add", result, MODEL_NONE);
    expect_value("add sees the load", model.x[41], 64'h1111_2222_3333_4444 + 64'(DATA_BASE) + 64'h100);

    // addi x10, x10, 8 with ld x42, 0(x10): the load uses the old x10
    ops.delete();
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd10, 6'd10, 32'd8));
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd42, 6'd10, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    expect_value("load address is the old value", model.x[42], 64'h1111_2222_3333_4444);
    expect_value("addi written", model.x[10], 64'(DATA_BASE) + 8);

    // ALU result feeds store data; an MD operand does not see the ALU result
    ops.delete();
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd43, 6'd0, 32'h77));
    ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd43, 6'd11, 32'd0));
    ops.push_back(md(MD_MUL, 1'b0, 6'd44, 6'd43, 6'd43));
    model.x[43] = 64'd3;
    result = run_bundle(model, bundle_of(ops, 1'b1, 6'd1, 8'd1));
    expect_event("store of ALU result commits", result, MODEL_COMMIT);
    expect_value("store data sees the ALU result", model.read_committed(DATA_BASE + 40'h100, 8), 64'h77);
    expect_value("MD reads the old value", model.x[44], 64'd9);

    // Load in LS0 and store in LS1 to the same bytes: the load reads the old data
    ops.delete();
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd45, 6'd11, 32'd0));
    ops.push_back(store(SLOT_LS1, SIZE_D, 1'b0, 1'b0, 6'd1, 6'd11, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    expect_value("load before store in one bundle", model.x[45], 64'h77);

    // Store in LS0 and overlapping load in LS1: illegal bundle, rollback
    ops.delete();
    ops.push_back(store(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 6'd1, 6'd11, 32'd4));
    ops.push_back(load(SLOT_LS1, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd46, 6'd11, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("store then overlapping load", result, EVT_ILLEGAL_BUNDLE);
  endtask

  // Gated stores stay out of memory until the commit; a rollback discards them
  task automatic test_commit_and_rollback();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    logic [63:0] saved_x5;
    test_count++;
    model = fresh_model();
    model.x[20] = 64'h0000_0000_8000_2000;

    // Region 1: store and register write, committed with the guest PC in x20
    ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd3, 6'd10, 32'd16));
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd5, 6'd0, 32'd55));
    result = run_bundle(model, bundle_of(ops));
    expect_value("gated store not yet in memory", model.read_committed(DATA_BASE + 16, 8), 0);
    expect_value("one gated store", model.gated.size(), 1);
    ops.delete();
    ops.push_back(alu_imm(SLOT_ALU1, OPC_ADD, 6'd6, 6'd0, 32'd66));
    result = run_bundle(model, bundle_of(ops, 1'b1, 6'd20, 8'd3));
    expect_event("commit", result, MODEL_COMMIT);
    expect_value("store committed", model.read_committed(DATA_BASE + 16, 8), model.x[3]);
    expect_value("checkpoint x5", model.shadow_x[5], 64'd55);
    expect_value("checkpoint x6 includes the commit bundle", model.shadow_x[6], 64'd66);
    expect_value("checkpoint guest PC", model.checkpoint_guest_pc, 64'h8000_2000);
    expect_value("minstret", model.minstret, 3);
    saved_x5 = model.x[5];

    // Region 2: writes and a store, then an interrupt
    ops.delete();
    ops.push_back(store(SLOT_LS1, SIZE_D, 1'b0, 1'b0, 6'd4, 6'd10, 32'd24));
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd5, 6'd0, 32'd99));
    ops.push_back(alu_imm(SLOT_ALU1, OPC_ADD, 6'd40, 6'd0, 32'd98));
    result = run_bundle(model, bundle_of(ops));
    result = model.interrupt();
    expect_event("interrupt in native mode", result, MODEL_ROLLBACK);
    expect_value("rollback marked as interrupt", result.interrupt, 1);
    expect_value("x5 restored", model.x[5], saved_x5);
    expect_value("gated store discarded", model.read_committed(DATA_BASE + 24, 8), 0);
    expect_value("no gated stores left", model.gated.size(), 0);
    expect_value("guest mode after rollback", model.native_mode, 0);
    expect_value("resume at the checkpoint guest PC", model.guest_pc, 64'h8000_2000);
    expect_value("minstret unchanged by rollback", model.minstret, 3);
  endtask

  // Alias table: a checking store that overlaps a protected load faults
  task automatic test_alias();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    test_count++;
    model = fresh_model();

    // Protected load into entry 3, non-overlapping checking store: no fault
    ops.push_back(load_protected(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd40, 6'd10, 16'd0, 4'd3));
    result = run_bundle(model, bundle_of(ops));
    expect_value("alias entry 3 valid", model.alias_table[3].valid, 1);
    ops.delete();
    ops.push_back(store_checking(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd1, 6'd10, 16'd8, 16'h0008));
    result = run_bundle(model, bundle_of(ops));
    expect_event("non-overlapping checking store", result, MODEL_NONE);

    // Overlapping store whose mask misses entry 3: no fault
    ops.delete();
    ops.push_back(store_checking(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 6'd1, 6'd10, 16'd4, 16'h0004));
    result = run_bundle(model, bundle_of(ops));
    expect_event("mask without the entry", result, MODEL_NONE);

    // Overlapping store with entry 3 in its mask: alias fault, the earlier stores are discarded
    ops.delete();
    ops.push_back(store_checking(SLOT_LS1, SIZE_B, 1'b0, 1'b0, 6'd1, 6'd10, 16'd7, 16'h0008));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("alias fault", result, EVT_ALIAS_FAULT);
    expect_value("alias table cleared", model.alias_table[3].valid, 0);
    expect_value("stores discarded", model.gated.size(), 0);

    // A commit clears its region's entries, so a later checking store does not fault
    model.enter_native(CODE_BASE, GUEST_ENTRY);
    ops.delete();
    ops.push_back(load_protected(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd40, 6'd10, 16'd0, 4'd3));
    result = run_bundle(model, bundle_of(ops, 1'b1, 6'd1, 8'd1));
    expect_value("commit clears the entry", model.alias_table[3].valid, 0);
    ops.delete();
    ops.push_back(store_checking(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd1, 6'd10, 16'd0, 16'hFFFF));
    result = run_bundle(model, bundle_of(ops));
    expect_event("checking store after commit", result, MODEL_NONE);

    // Alias fault on the last store before a commit: the commit bundle itself rolls back
    ops.delete();
    ops.push_back(load_protected(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 1'b0, 6'd41, 6'd11, 16'd0, 4'd0));
    result = run_bundle(model, bundle_of(ops));
    ops.delete();
    ops.push_back(store_checking(SLOT_LS1, SIZE_W, 1'b0, 1'b0, 6'd2, 6'd11, 16'd0, 16'h0001));
    result = run_bundle(model, bundle_of(ops, 1'b1, 6'd1, 8'd2));
    expect_rollback("alias fault on the commit bundle", result, EVT_ALIAS_FAULT);
    expect_value("commit bundle did not commit", model.minstret, 1);
  endtask

  // Forwarding from gated stores, and the rollback when a load cannot forward
  task automatic test_forwarding();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    test_count++;
    model = fresh_model();
    model.x[7] = 64'hAAAA_BBBB_CCCC_DDDD;

    ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd7, 6'd10, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    ops.delete();
    ops.push_back(load(SLOT_LS0, SIZE_W, 1'b1, 1'b0, 1'b0, 6'd40, 6'd10, 32'd4));
    result = run_bundle(model, bundle_of(ops));
    expect_value("forward the upper word", model.x[40], 64'hAAAA_BBBB);

    ops.delete();
    ops.push_back(store(SLOT_LS0, SIZE_H, 1'b0, 1'b0, 6'd7, 6'd10, 32'd32));
    result = run_bundle(model, bundle_of(ops));
    ops.delete();
    ops.push_back(load(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 1'b0, 6'd41, 6'd10, 32'd32));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("load wider than the gated store", result, EVT_NO_FORWARD);
  endtask

  // Thirty-three gated stores without a commit fill the store buffer
  task automatic test_store_buffer_full();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    test_count++;
    model = fresh_model();
    for (int i = 0; i < SB_ENTRIES; i++) begin
      ops.delete();
      ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd1, 6'd11, 32'(8 * i)));
      result = run_bundle(model, bundle_of(ops));
      expect_event("store into the buffer", result, MODEL_NONE);
    end
    ops.delete();
    ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd1, 6'd11, 32'd512));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("store buffer full of gated stores", result, EVT_SB_FULL_GATED);
  endtask

  // A routine with a loop, padding before the loop head, and an exit
  task automatic test_routine();
    lod_native_model model;
    lod_native_routine routine;
    native_op_t ops[$];
    model_result_t result;
    int unsigned steps;
    int head;
    test_count++;
    model = fresh_model();
    model.x[5] = 0;
    model.x[6] = 10;
    model.x[7] = 64'h8000_3000;

    routine = new(CODE_BASE);

    // Entry: five words so that the loop head needs padding
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd40, 6'd0, 32'h1000_0000));
    ops.push_back(alu_imm(SLOT_ALU1, OPC_ADD, 6'd41, 6'd0, 32'h2000_0000));
    void'(routine.add(bundle_of(ops)));
    ops.delete();
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd42, 6'd0, 32'h3000_0000));
    ops.push_back(alu_imm(SLOT_ALU1, OPC_ADD, 6'd43, 6'd0, 32'h4000_0000));
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd44, 6'd10, 32'h2000, 1'b1));
    void'(routine.add(bundle_of(ops)));

    // Loop head: x5 += 1, x6 -= 1, seven words
    ops.delete();
    ops.push_back(alu_imm(SLOT_ALU0, OPC_ADD, 6'd5, 6'd5, 32'd1, 1'b1));
    ops.push_back(alu_imm(SLOT_ALU1, OPC_ADD, 6'd6, 6'd6, 32'hFFFF_FFFF, 1'b1));
    ops.push_back(md(MD_MUL, 1'b0, 6'd45, 6'd5, 6'd5));
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b0, 6'd46, 6'd10, 32'd0));
    head = routine.add(bundle_of(ops));

    // Back edge with a commit point each iteration
    ops.delete();
    ops.push_back(branch(SLOT_ALU0, ALU_BNE, 6'd6, 6'd0, head));
    void'(routine.add(bundle_of(ops, 1'b1, 6'd7, 8'd2)));

    // Exit to the guest address in x7
    ops.delete();
    ops.push_back(exit_to(SLOT_ALU1, 6'd7, 32'd0));
    void'(routine.add(bundle_of(ops, 1'b1, 6'd7, 8'd1)));
    routine.layout();

    expect_value("loop head padded to a block boundary", routine.address[head][4:0], 0);
    expect_value("padding words", routine.padding_words, 4);
    expect_value("back edge offset", routine.bundles[3].ops[0].ext, 32'(routine.address[head] - routine.address[3]));

    result = run_routine(model, routine, 200, steps);
    expect_event("routine exits", result, MODEL_EXIT);
    expect_value("loop count", model.x[5], 10);
    expect_value("down counter", model.x[6], 0);
    // The multiply reads x5 from before its bundle, so it squares the previous count
    expect_value("square of the count", model.x[45], 81);
    expect_value("exit target", model.guest_pc, 64'h8000_3000);
    expect_value("minstret after ten iterations and the exit", model.minstret, 21);
    expect_value("commits", model.commits, 11);
  endtask

  // Lookup table entries and the contract's hash example
  task automatic test_lookup_tables();
    logic [63:0] word0;
    logic [63:0] word1;
    test_count++;
    expect_value("hash example", hash_bucket(40'h00_8010_0000, 10, 40'h00_8000_1A3E), 40'h00_8010_47C0);
    expect_value("hash size above 16", hash_bucket(40'h00_8010_0000, 20, 40'h00_8000_1A3E),
                 40'h00_8010_0000 + 40'h4D1F * 64);
    lookup_entry(40'h00_8000_1A3E, PRIV_S, 40'h00_8100_0040, 28'h0080001, word0, word1);
    expect_value("entry word 0", word0, {22'd0, 39'h00_4000_0D1F, 2'd1, 1'b1});
    expect_value("entry word 1", word1, {28'h0080001, 36'h0_0810_0004});
    expect_value("bitmap byte", bitmap_byte(40'h00_8020_0000, 28'h0080009), 40'h00_8021_0001);
    check_table();
  endtask

  // Five entry points folding to one bucket: four fit, the fifth is refused
  task automatic check_table();
    lod_lookup_table lookups;
    logic [63:0] words[8];
    logic [39:0] bucket;
    lookups = new(40'h00_8010_0000, 4, 40'h00_8020_0000);
    for (int i = 0; i < 5; i++) begin
      bit added;
      // Adding 2^17 + 2 raises both fold terms by one, so the bucket stays the same
      added = lookups.add(40'h00_8000_1000 + 40'(i) * 40'h2_0002, PRIV_U, 40'h00_8100_0000 + 40'(i) * 64,
                        28'h0080001 + 28'(i));
      expect_value($sformatf("entry %0d added", i), added, i < 4);
    end
    bucket = hash_bucket(40'h00_8010_0000, 4, 40'h00_8000_1000);
    lookups.bucket_words(bucket, words);
    expect_value("first entry valid bit", words[0][0], 1);
    expect_value("fourth entry native address", words[7][35:0], 36'h0_0810_000C);
    expect_value("bitmap bits", lookups.bitmap[40'h00_8021_0000], 8'b0001_1110);
  endtask

  // Exceptions and device accesses in native mode roll back; the exception is not reported
  task automatic test_native_exceptions();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    test_count++;
    model = fresh_model();
    ops.push_back(load(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 1'b0, 6'd40, 6'd10, 32'd2));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("misaligned load", result, EXC_LOAD_MISALIGNED);

    model.enter_native(CODE_BASE, GUEST_ENTRY);
    model.x[12] = 64'h4000_0000;
    ops.delete();
    ops.push_back(load(SLOT_LS0, SIZE_W, 1'b0, 1'b0, 1'b0, 6'd40, 6'd12, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("device load in native mode", result, EVT_DEVICE_NATIVE);

    model.enter_native(CODE_BASE, GUEST_ENTRY);
    model.tc_base = 40'h00_8100_0000;
    model.tc_mask = 40'hFF_FFF0_0000;
    model.x[12] = 64'h8100_0100;
    ops.delete();
    ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 6'd1, 6'd12, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    expect_rollback("guest-class store to the translation cache", result, EXC_STORE_ACCESS);

    model.enter_native(CODE_BASE, GUEST_ENTRY);
    model.x[12] = 64'h8100_0100;
    ops.delete();
    ops.push_back(store(SLOT_LS0, SIZE_D, 1'b0, 1'b1, 6'd1, 6'd12, 32'd0));
    result = run_bundle(model, bundle_of(ops, 1'b1, 6'd1, 8'd1));
    expect_event("native-class store to the translation cache", result, MODEL_COMMIT);
    expect_value("native-class store written", model.read_committed(40'h00_8100_0100, 8), model.x[1]);
  endtask

  // Firmware context reads one device a bundle: the load takes the core's value,
  // and a second device load in LS1 makes the bundle illegal at its own address
  task automatic test_firmware_device();
    lod_native_model model;
    native_op_t ops[$];
    model_result_t result;
    test_count++;
    model = fresh_model();
    model.firmware = 1'b1;
    model.x[12] = 64'h4000_0000;
    model.given_valid[SLOT_LS0] = 1'b1;
    model.given_value[SLOT_LS0] = 64'h0000_0000_0000_0007;
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b1, 6'd40, 6'd12, 32'h28));
    ops.push_back(load(SLOT_LS1, SIZE_D, 1'b0, 1'b0, 1'b1, 6'd41, 6'd11, 32'd0));
    result = run_bundle(model, bundle_of(ops));
    expect_event("device load beside a cacheable load in firmware", result, MODEL_COMMIT);
    expect_value("device load value from the core", model.x[40], 64'h7);

    model.given_value[SLOT_LS0] = 64'h0000_0000_0000_0008;
    result = run_bundle(model, bundle_of(ops));
    expect_value("device load read again", model.x[40], 64'h8);

    ops.delete();
    ops.push_back(load(SLOT_LS0, SIZE_D, 1'b0, 1'b0, 1'b1, 6'd40, 6'd12, 32'h28));
    ops.push_back(load(SLOT_LS1, SIZE_W, 1'b0, 1'b0, 1'b1, 6'd41, 6'd12, 32'h104));
    result = run_bundle(model, bundle_of(ops));
    expect_event("two device loads in firmware", result, MODEL_FIRMWARE_EXCEPTION);
    expect_value("two device loads: cause", result.cause, EVT_ILLEGAL_BUNDLE);
    expect_value("two device loads: LS1 address", result.address, 64'h4000_0104);
  endtask

  initial begin
    error_count = 0;
    test_count = 0;
    test_encoding();
    test_illegal_decode();
    test_same_bundle();
    test_commit_and_rollback();
    test_alias();
    test_forwarding();
    test_store_buffer_full();
    test_routine();
    test_lookup_tables();
    test_native_exceptions();
    test_firmware_device();
    $display("%0d tests, %0d errors", test_count, error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
