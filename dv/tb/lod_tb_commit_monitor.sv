// Commit monitor, bound into lod_commit: writes the commit log and measures windows
//
// Each retired guest instruction becomes one line in the shape of the reference
// simulator's commit log: privilege, PC and the x and f registers it wrote.
// Register data is taken in the cycle the bundle writes at W; the retire report
// may come in that cycle or the next, so the last written bundle is kept.
/* verilator lint_off BLKSEQ */ // testbench processes update their own bookkeeping at once
/* verilator lint_off PROCASSINIT */ // testbench variables start from their declared values
/* verilator lint_off UNUSEDSIGNAL */ // models read only the fields they check
module lod_tb_commit_monitor
  import lod_pkg::*;
  import lod_native_pkg::*;
  import lod_native_model_pkg::*;
(
  input  logic           clk,
  input  logic           rst_n,
  input  w_bundle_t      issue_commit_w,
  input  commit_ctrl_t   commit_issue_ctrl,
  input  retire_t        commit_retire,
  input  runahead_ctrl_t runahead_ctrl,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f,
  input  commit_runahead_t commit_runahead,
  input  csr_cfg_t       csr_cfg
);

  typedef struct {
    logic             valid;
    logic [XLEN-1:0]  pc;
    logic [XLEN-1:0]  pc_second;
    logic [XLEN-1:0]  pc_next;
    logic             native;
    logic [XLEN-1:0]  commit_guest_pc;
    logic             has_commit;
    logic             fault;
    logic [CAUSE_W-1:0] cause;
    logic [XLEN-1:0]  next_pc;
    logic             taken;
    logic             exit;
    bit               applied;
    longint           w_cycle;
    reg_write_t [NUM_SLOTS-1:0] writes;
  } written_t;

  int          log_file = 0;
  string       log_name;
  int          w_trace_file = 0;
  string       w_trace_name;
  logic [63:0] window_begin_pc = '1;
  logic [63:0] window_end_pc = '1;
  bit          window_open = 0;
  longint      window_skip = 0;
  bit          window_done = 0;
  longint      cycle = 0;
  longint      window_cycle = 0;
  longint      window_instructions = 0;
  longint      window_taken = 0;
  longint      window_pairs = 0;
  longint      retired = 0;
  longint      traps = 0;
  longint      runahead_episodes = 0;
  longint      runahead_interrupts = 0;
  bit          runahead_interrupted = 0;
  longint      runahead_restores = 0;
  longint      runahead_restores_w_writes = 0;
  logic        runahead_interrupt_taken;
  longint      entries_interrupt_pending = 0;
  longint      entries_interrupt_rising = 0;
  logic        interrupt_pending_previous = 1'b0;
  longint      entry_cycle = 0;
  bit          entry_rise_open = 0;
  longint      earliest_rise = -1;
  logic [63:0] previous_pc_next = '1;
  written_t    last_written;
  bit          in_reset = 1'b0;

  // Register state as the W writes leave it, and its copy at the last commit
  // point, for the state lines of native commits and the rollback check
  logic [63:0] mirror_x [NUM_WORK_REGS];
  logic [63:0] mirror_f [NUM_WORK_REGS];
  logic [63:0] checkpoint_x [NUM_ARCH_REGS];
  logic [63:0] checkpoint_f [NUM_ARCH_REGS];
  longint      native_bundles = 0;
  longint      native_slots = 0;
  longint      native_commits = 0;
  longint      rollbacks = 0;
  longint      rollback_errors = 0;
  bit          native_trace = 0;

  // Reference model beside the core, fed with the routine words of the
  // translation cache image and with each native bundle as it writes at W
  lod_native_model model;
  logic [31:0] native_words [logic [PADDR_W-1:0]];
  bit          model_on = 0;
  bit          model_fault_pending = 0;
  bit          guest_next_known = 0;
  bit          in_firmware = 0;
  logic [63:0] guest_next_pc = '0;
  longint      model_bundles = 0;
  longint      model_errors = 0;
  longint      model_rollbacks = 0;
  longint      model_slots = 0;

  // Figures: micro-ops per cycle over the iterations of a native loop whose head
  // is +native_window, and the W gap from a guest bundle to the native bundle
  // that follows it, which a lookup hit sets
  logic [63:0] native_window_pc = '1;
  longint      window_visits = 0;
  longint      window_start_cycle = 0;
  longint      window_end_cycle = 0;
  longint      window_run_slots = 0;
  longint      window_run_bundles = 0;
  longint      window_slots = 0;
  longint      window_bundles = 0;
  longint      lookup_entries = 0;
  longint      lookup_cycles = 0;
  longint      lookup_warmup = 0;
  longint      lookup_longest = 0;
  longint      last_guest_w_cycle = -1;

  // Figures: W gap from a native EXIT in the measurement window to the first
  // bundle of its target, apart for native and guest targets
  longint      exit_w_cycle = -1;
  logic [63:0] exit_w_pc = '0;
  longint      exits_to_native = 0;
  longint      exits_to_native_bubbles = 0;
  longint      exits_to_guest = 0;
  longint      exits_to_guest_bubbles = 0;

  initial begin
    if ($value$plusargs("commit_log=%s", log_name)) begin
      log_file = $fopen(log_name, "w");
    end
    if ($value$plusargs("w_trace=%s", w_trace_name)) begin
      w_trace_file = $fopen(w_trace_name, "w");
    end
    void'($value$plusargs("window_begin=%h", window_begin_pc));
    void'($value$plusargs("window_end=%h", window_end_pc));
    void'($value$plusargs("window_skip=%d", window_skip));
    void'($value$plusargs("native_trace=%d", native_trace));
    void'($value$plusargs("native_window=%h", native_window_pc));
    load_native_image();
    model = new();
    model.learn_loads = 1'b1;
    last_written.valid = 0;
    foreach (mirror_x[i]) begin
      mirror_x[i] = '0;
      mirror_f[i] = '0;
    end
    foreach (checkpoint_x[i]) begin
      checkpoint_x[i] = '0;
      checkpoint_f[i] = '0;
    end
    runahead_interrupt_taken = 1'b0;
  end

  function automatic void apply_writes(ref written_t bundle);
    if (!bundle.valid || bundle.applied) begin
      return;
    end
    bundle.applied = 1;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      if (bundle.writes[s].valid) begin
        if (bundle.writes[s].rd_type == RT_INT && bundle.writes[s].rd != '0) begin
          mirror_x[bundle.writes[s].rd] = bundle.writes[s].data;
        end else if (bundle.writes[s].rd_type == RT_FP) begin
          mirror_f[bundle.writes[s].rd] = bundle.writes[s].data;
        end
      end
    end
  endfunction

  function automatic void take_checkpoint();
    for (int i = 0; i < NUM_ARCH_REGS; i++) begin
      checkpoint_x[i] = mirror_x[i];
      checkpoint_f[i] = mirror_f[i];
    end
  endfunction

  function automatic string state_text(logic [63:0] guest_pc);
    string text = $sformatf("# state pc 0x%016h", guest_pc);
    for (int i = 1; i < NUM_ARCH_REGS; i++) begin
      text = {text, $sformatf(" x%0d 0x%016h", i, mirror_x[i])};
    end
    for (int i = 0; i < NUM_ARCH_REGS; i++) begin
      text = {text, $sformatf(" f%0d 0x%016h", i, mirror_f[i])};
    end
    return text;
  endfunction

  // Routine words from the translation cache image, 16-byte words from the memory base
  function automatic void load_native_image();
    string file_name;
    string line;
    int file;
    logic [PADDR_W-1:0] address;
    if (!$value$plusargs("native_image=%s", file_name)) begin
      return;
    end
    file = $fopen(file_name, "r");
    if (file == 0) begin
      $error("monitor: cannot open %s", file_name);
      return;
    end
    model_on = 1;
    address = MEMORY_BASE;
    while ($fgets(line, file) > 0) begin
      logic [127:0] value;
      logic [63:0] index;
      if (line.len() > 0 && line[0] == "@") begin
        if ($sscanf(line, "@%h", index) == 1) begin
          address = MEMORY_BASE + PADDR_W'(index << 4);
        end
      end else if ($sscanf(line, "%h", value) == 1) begin
        for (int i = 0; i < 4; i++) begin
          native_words[(address + PADDR_W'(4 * i)) >> 2] = value[32*i +: 32];
        end
        address += 16;
      end
    end
    $fclose(file);
  endfunction

  function automatic logic [31:0] native_word(logic [PADDR_W-1:0] address);
    if (native_words.exists(address >> 2)) begin
      return native_words[address >> 2];
    end
    return '0;
  endfunction

  function automatic void model_error(string text);
    model_errors++;
    $error("model: %s", text);
  endfunction

  // One native bundle at W: execute it in the model and compare the writes
  function automatic void model_step(written_t bundle);
    logic [31:0] words[$];
    model_result_t result;
    bundle_t decoded;
    decode_info_t info;
    if (!model_on) begin
      return;
    end
    if (!model.native_mode) begin
      for (int i = 0; i < NUM_WORK_REGS; i++) begin
        model.x[i] = mirror_x[i];
        model.f[i] = mirror_f[i];
      end
      model.frm = csr_cfg.frm;
      model.memory.delete();
      model.gated.delete();
      model.enter_native(bundle.pc, guest_next_known ? guest_next_pc : '1);
      model_fault_pending = 0;
    end
    model.firmware = in_firmware;
    model.frm = csr_cfg.frm;
    model.tc_base = csr_cfg.tc_base;
    model.tc_mask = csr_cfg.tc_mask;
    for (int i = 0; i < MAX_BUNDLE_WORDS; i++) begin
      words.push_back(native_word(bundle.pc[PADDR_W-1:0] + PADDR_W'(4 * i)));
    end
    decoded = decode_bundle(words, bundle.pc, model.firmware, model.frm, info);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      model.given_valid[s] = 1'b0;
      model.given_value[s] = '0;
      model_slots += decoded.slot[s].valid;
      for (int w = 0; w < NUM_SLOTS; w++) begin
        if (bundle.writes[w].valid && decoded.slot[s].valid && decoded.slot[s].rd_type != RT_NONE
            && bundle.writes[w].rd_type == decoded.slot[s].rd_type && bundle.writes[w].rd == decoded.slot[s].rd) begin
          model.given_valid[s] = 1'b1;
          model.given_value[s] = bundle.writes[w].data;
        end
      end
    end
    model.native_pc = bundle.pc;
    model_bundles++;

    // An interrupt taken at this bundle rolls it back unexecuted
    if (commit_retire.valid && commit_retire.rollback && commit_retire.is_interrupt) begin
      return;
    end

    // Translation faults, bus errors and code modification are outside the model:
    // it follows the core and rolls back without executing the bundle
    if (bundle.fault && bundle.cause inside {EXC_LOAD_PAGE_FAULT, EXC_STORE_PAGE_FAULT, EXC_LOAD_ACCESS,
                                             EXC_STORE_ACCESS, EXC_INST_PAGE_FAULT, EXC_INST_ACCESS,
                                             EVT_CODE_MODIFIED}) begin
      result = model.fault(cause_e'(bundle.cause), bundle.pc, "fault outside the model");
      model_rollbacks++;
      model_fault_pending = result.kind == MODEL_ROLLBACK;
      return;
    end
    result = model.execute_words(words, bundle.pc);

    // Firmware may rewrite a routine in place, so later bundles decode the new words
    foreach (model.memory[address]) begin
      if ((address & model.tc_mask[PADDR_W-1:0]) == (model.tc_base[PADDR_W-1:0] & model.tc_mask[PADDR_W-1:0])) begin
        logic [31:0] word;
        word = native_word(address);
        word[8*address[1:0] +: 8] = model.memory[address];
        native_words[address >> 2] = word;
      end
    end

    if (result.kind == MODEL_ROLLBACK || result.kind == MODEL_FIRMWARE_EXCEPTION) begin
      model_rollbacks++;
      if (!bundle.fault) begin
        model_error($sformatf("bundle 0x%h should fault with cause %0d (%s); the core completed it",
                              bundle.pc, result.cause, result.detail));
      end else if (bundle.cause != result.cause) begin
        model_error($sformatf("bundle 0x%h faults with cause %0d; the model gives %0d (%s)", bundle.pc,
                              bundle.cause, result.cause, result.detail));
      end
      // A firmware exception goes to the firmware vector; no rollback follows
      model_fault_pending = result.kind == MODEL_ROLLBACK;
      return;
    end
    if (bundle.fault) begin
      model_error($sformatf("bundle 0x%h faults with cause %0d; the model completes it", bundle.pc, bundle.cause));
      void'(model.fault(cause_e'(bundle.cause), bundle.pc, "fault the model does not expect"));
      model_fault_pending = 1;
      return;
    end
    if (result.kind == MODEL_UNSUPPORTED) begin
      model_error($sformatf("bundle 0x%h: %s", bundle.pc, result.detail));
      return;
    end

    // Register writes, both ways
    foreach (model.last_updates[i]) begin
      reg_update_t update;
      bit found;
      update = model.last_updates[i];
      if (update.kind == RT_INT && update.rd == 0) continue;
      found = 0;
      for (int w = 0; w < NUM_SLOTS; w++) begin
        if (bundle.writes[w].valid && bundle.writes[w].rd_type == update.kind && bundle.writes[w].rd == update.rd) begin
          found = 1;
          if (bundle.writes[w].data !== update.value) begin
            model_error($sformatf("bundle 0x%h writes %s%0d = 0x%h; the model gives 0x%h", bundle.pc,
                                  update.kind == RT_FP ? "f" : "x", update.rd, bundle.writes[w].data, update.value));
          end
        end
      end
      if (!found) begin
        model_error($sformatf("bundle 0x%h does not write %s%0d", bundle.pc, update.kind == RT_FP ? "f" : "x",
                              update.rd));
      end
    end
    for (int w = 0; w < NUM_SLOTS; w++) begin
      if (bundle.writes[w].valid && !(bundle.writes[w].rd_type == RT_INT && bundle.writes[w].rd == 0)) begin
        bit expected = 0;
        foreach (model.last_updates[i]) begin
          if (model.last_updates[i].kind == bundle.writes[w].rd_type && model.last_updates[i].rd == bundle.writes[w].rd) begin
            expected = 1;
          end
        end
        if (!expected) begin
          model_error($sformatf("bundle 0x%h writes %s%0d, which the model does not", bundle.pc,
                                bundle.writes[w].rd_type == RT_FP ? "f" : "x", bundle.writes[w].rd));
        end
      end
    end

    // Commit attribute and the guest PC it names
    if ((result.kind == MODEL_COMMIT || result.kind == MODEL_EXIT) != (bundle.has_commit || model.firmware)) begin
      model_error($sformatf("bundle 0x%h: commit %0d, the model %0d", bundle.pc, bundle.has_commit,
                            result.kind == MODEL_COMMIT || result.kind == MODEL_EXIT));
    end
    if (bundle.has_commit && !model.firmware && bundle.commit_guest_pc !== model.checkpoint_guest_pc) begin
      model_error($sformatf("bundle 0x%h commits guest pc 0x%h; the model 0x%h", bundle.pc, bundle.commit_guest_pc,
                            model.checkpoint_guest_pc));
    end
    if (model.native_mode && bundle.next_pc !== model.native_pc) begin
      model_error($sformatf("bundle 0x%h goes to 0x%h; the model to 0x%h", bundle.pc, bundle.next_pc,
                            model.native_pc));
    end
  endfunction

  function automatic void count_figures(written_t bundle);
    logic [31:0] words[$];
    bundle_t decoded;
    decode_info_t info;
    int slots = 0;
    for (int i = 0; i < MAX_BUNDLE_WORDS; i++) begin
      words.push_back(native_word(bundle.pc[PADDR_W-1:0] + PADDR_W'(4 * i)));
    end
    decoded = decode_bundle(words, bundle.pc, in_firmware, csr_cfg.frm, info);
    for (int s = 0; s < NUM_SLOTS; s++) begin
      slots += decoded.slot[s].valid;
    end
    native_slots += slots;
    // The first entries fetch the routine into the I-cache; the figure is for
    // cache-resident code, so they are left out
    if (last_guest_w_cycle >= 0) begin
      if (lookup_warmup < 4) begin
        lookup_warmup++;
      end else begin
        lookup_entries++;
        lookup_cycles += cycle - last_guest_w_cycle;
        if (cycle - last_guest_w_cycle > lookup_longest) begin
          lookup_longest = cycle - last_guest_w_cycle;
        end
      end
      last_guest_w_cycle = -1;
    end
    if (bundle.pc == native_window_pc) begin
      window_visits++;
      if (window_visits == 2) begin
        window_start_cycle = cycle;
        window_run_slots = 0;
        window_run_bundles = 0;
      end else if (window_visits > 2) begin
        window_end_cycle = cycle;
        window_slots = window_run_slots;
        window_bundles = window_run_bundles;
      end
    end
    window_run_slots += slots;
    window_run_bundles++;
  endfunction

  // Native runahead ends in a rollback to the last commit point in native mode,
  // so the model goes there at once and resumes with the first bundle after it
  function automatic void model_runahead_entry();
    logic [XLEN-1:0] resume;
    resume = model.checkpoint_native;
    void'(model.rollback(EXC_ILLEGAL_INST, "runahead"));
    model.native_mode = 1'b1;
    model.native_pc = resume;
    model_fault_pending = 0;
  endfunction

  // A rollback the core reports: the model's own fault, or an interrupt
  function automatic void model_rollback();
    logic [63:0] expected;
    if (!model_on || !model.native_mode && !model_fault_pending) begin
      return;
    end
    // A runahead exit in native mode resumes at the checkpoint's native address
    if (runahead_ctrl.active || runahead_ctrl.exit) begin
      return;
    end
    if (!model_fault_pending) begin
      void'(model.interrupt());
      model_rollbacks++;
    end
    expected = model.checkpoint_guest_pc;
    if (expected != '1 && commit_retire.pc !== expected) begin
      model_error($sformatf("rollback to 0x%h; the last commit left guest pc 0x%h", commit_retire.pc, expected));
    end
    model.native_mode = 1'b0;
    model_fault_pending = 0;
  endfunction

  // The shadow copy that a rollback restores must equal the state at the last commit
  function automatic void check_restore();
    for (int i = 1; i < NUM_ARCH_REGS; i++) begin
      if (commit_issue_shadow_x[i] !== checkpoint_x[i]) begin
        rollback_errors++;
        $error("monitor: rollback restores x%0d = 0x%h, the last commit left 0x%h", i,
               commit_issue_shadow_x[i], checkpoint_x[i]);
      end
    end
    for (int i = 0; i < NUM_ARCH_REGS; i++) begin
      if (commit_issue_shadow_f[i] !== checkpoint_f[i]) begin
        rollback_errors++;
        $error("monitor: rollback restores f%0d = 0x%h, the last commit left 0x%h", i,
               commit_issue_shadow_f[i], checkpoint_f[i]);
      end
    end
    for (int i = 1; i < NUM_ARCH_REGS; i++) begin
      mirror_x[i] = checkpoint_x[i];
      mirror_f[i] = checkpoint_f[i];
    end
    mirror_f[0] = checkpoint_f[0];
  endfunction

  function automatic written_t capture();
    written_t result;
    result.valid = 1;
    result.pc = issue_commit_w.pc;
    result.pc_second = issue_commit_w.pc_second;
    result.pc_next = issue_commit_w.pc_next;
    result.native = issue_commit_w.native;
    result.commit_guest_pc = issue_commit_w.commit_guest_pc;
    result.has_commit = issue_commit_w.commit.valid;
    result.fault = issue_commit_w.fault.valid;
    result.cause = issue_commit_w.fault.cause;
    result.taken = issue_commit_w.has_ctrl && issue_commit_w.ctrl_taken;
    result.exit = issue_commit_w.native && issue_commit_w.ctrl_exit;
    result.next_pc = result.taken ? issue_commit_w.ctrl_target : issue_commit_w.pc_next;
    result.applied = 0;
    result.w_cycle = cycle;
    for (int s = 0; s < NUM_SLOTS; s++) begin
      result.writes[s] = issue_commit_w.writes[s];
      result.writes[s].valid = issue_commit_w.writes[s].valid && commit_issue_ctrl.write_mask[s];
      if (s == int'(SLOT_ALU0) && commit_issue_ctrl.csr_rd_valid) begin
        result.writes[s].data = commit_issue_ctrl.csr_rdata;
      end
    end
    return result;
  endfunction

  // Register names padded as the reference prints them
  function automatic string register_name(string prefix, logic [REG_W-1:0] number);
    string name = $sformatf("%s%0d", prefix, number);
    return name.len() < 3 ? {name, " "} : name;
  endfunction

  function automatic string write_text(written_t bundle, logic seq);
    string text = "";
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reg_write_t write = bundle.writes[s];
      if (write.valid && write.seq == seq) begin
        if (write.rd_type == RT_INT && write.rd != '0) begin
          text = {text, " ", register_name("x", write.rd), $sformatf(" 0x%016h", write.data)};
        end else if (write.rd_type == RT_FP) begin
          text = {text, " ", register_name("f", write.rd), $sformatf(" 0x%016h", write.data)};
        end
      end
    end
    return text;
  endfunction

  function automatic bit w_writes_registers();
    for (int s = 0; s < NUM_SLOTS; s++) begin
      reg_write_t write = issue_commit_w.writes[s];
      if (write.valid && (write.rd_type == RT_FP || write.rd_type == RT_INT && write.rd != '0)) begin
        return 1;
      end
    end
    return 0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      last_written.valid = 0;
      if (log_file != 0 && !in_reset && retired != 0) begin
        $fdisplay(log_file, "# reset at cycle %0d", cycle);
      end
      in_reset <= 1'b1;
      previous_pc_next <= '1;
    end else begin
      written_t current;
      automatic bit w_writes = issue_commit_w.valid && issue_commit_w.complete && !commit_issue_ctrl.w_hold;
      in_reset <= 1'b0;
      cycle++;
      current.valid = 0;
      if (w_writes) begin
        current = capture();
        // The retire report of the bundle before comes no later than this cycle
        if (last_written.valid && last_written.pc != current.pc) begin
          apply_writes(last_written);
        end
        if (current.native) begin
          native_bundles++;
          // Cycle in which each bundle leaves W, for the distance checks
          if (w_trace_file != 0) begin
            $fdisplay(w_trace_file, "%0d %h", cycle, current.pc);
          end
          if (native_trace && log_file != 0) begin
            $fdisplay(log_file, "# native bundle 0x%016h%s%s", current.pc, write_text(current, 1'b0),
                      issue_commit_w.fault.valid ? $sformatf(" fault %0d", issue_commit_w.fault.cause) : "");
          end
          // Runahead results are speculative and never retire: the model skips them
          if (!runahead_ctrl.active && !runahead_ctrl.enter) begin
            model_step(current);
          end
          count_figures(current);
        end else if (!runahead_ctrl.active && !runahead_ctrl.enter) begin
          last_guest_w_cycle = cycle;
          model.native_mode = 1'b0;
          guest_next_known = current.taken;
          guest_next_pc = current.next_pc;
        end
      end

      // Exit bubbles
      if (w_writes && !runahead_ctrl.active && !runahead_ctrl.enter
          && !(current.native && current.pc == exit_w_pc && exit_w_cycle >= 0)) begin
        if (exit_w_cycle >= 0) begin
          if (current.native) begin
            exits_to_native++;
            exits_to_native_bubbles += cycle - exit_w_cycle - 1;
          end else begin
            exits_to_guest++;
            exits_to_guest_bubbles += cycle - exit_w_cycle - 1;
          end
          exit_w_cycle = -1;
        end
        if (current.exit && window_open) begin
          exit_w_cycle = cycle;
          exit_w_pc = current.pc;
        end
      end

      // Restores that end an episode, and those that meet a writing bundle in W
      if (commit_issue_ctrl.restore && (runahead_ctrl.active || runahead_ctrl.exit)) begin
        runahead_restores++;
        if (issue_commit_w.valid && issue_commit_w.complete && w_writes_registers()) begin
          runahead_restores_w_writes++;
        end
      end

      if (runahead_ctrl.enter && model_on && model.native_mode) begin
        model_runahead_entry();
      end
      if (runahead_ctrl.enter) begin
        runahead_episodes++;
        if (log_file != 0) begin
          $fdisplay(log_file, "# runahead enter at cycle %0d", cycle);
        end
      end

      // Entries that meet an interrupt, those in the cycle it became pending,
      // and the earliest rise in an episode counted from its entry
      if (runahead_ctrl.enter) begin
        entry_cycle = cycle;
        entry_rise_open = 1;
      end
      if (runahead_ctrl.enter && commit_runahead.interrupt_pending) begin
        entries_interrupt_pending++;
        if (!interrupt_pending_previous) begin
          entries_interrupt_rising++;
        end
      end
      if (entry_rise_open && (runahead_ctrl.enter || runahead_ctrl.active)
          && commit_runahead.interrupt_pending && !interrupt_pending_previous) begin
        if (earliest_rise < 0 || cycle - entry_cycle < earliest_rise) begin
          earliest_rise = cycle - entry_cycle;
        end
        entry_rise_open = 0;
      end
      if (!runahead_ctrl.enter && !runahead_ctrl.active) begin
        entry_rise_open = 0;
      end
      interrupt_pending_previous = commit_runahead.interrupt_pending;

      // An interrupt that ends runahead is taken after the exit's rollback,
      // as the first retirement that is not the rollback itself
      runahead_interrupt_taken <= 1'b0;
      if (runahead_ctrl.active && commit_runahead.interrupt_pending) begin
        runahead_interrupted = 1;
      end
      if (commit_retire.valid && !commit_retire.rollback && !runahead_ctrl.active) begin
        if (runahead_interrupted && commit_retire.trap && commit_retire.is_interrupt) begin
          runahead_interrupts++;
          runahead_interrupt_taken <= 1'b1;
        end
        runahead_interrupted = 0;
      end

      // Firmware context: from a micro-interrupt entry to the bundle that returns
      if (current.valid && current.native && in_firmware && issue_commit_w.sys_valid
          && issue_commit_w.sys_op == SYS_UINT_RETURN) begin
        in_firmware = 0;
        if (log_file != 0) begin
          $fdisplay(log_file, "# micro-interrupt return at cycle %0d", cycle);
        end
      end
      if (commit_retire.valid && commit_retire.uint_entry) begin
        in_firmware = 1;
        if (log_file != 0) begin
          $fdisplay(log_file, "# micro-interrupt entry at cycle %0d", cycle);
        end
      end

      if (commit_retire.valid) begin
        written_t bundle;
        bit same_cycle;
        same_cycle = current.valid && current.pc == commit_retire.pc;
        if (same_cycle) begin
          bundle = current;
        end else if (last_written.valid && last_written.pc == commit_retire.pc) begin
          bundle = last_written;
        end else begin
          bundle.valid = 0;
        end
        // The mirror takes the retired bundle's writes before a younger bundle's
        if (same_cycle) begin
          apply_writes(last_written);
          apply_writes(current);
        end else if (bundle.valid) begin
          apply_writes(last_written);
        end

        if (commit_retire.trap) begin
          traps++;
          if (log_file != 0) begin
            $fdisplay(log_file, "# trap pc 0x%016h cause %0d interrupt %0d tval 0x%016h",
                      commit_retire.pc, commit_retire.cause, commit_retire.is_interrupt,
                      commit_retire.tval);
          end
        end
        if (commit_retire.rollback) begin
          rollbacks++;
          if (log_file != 0) begin
            $fdisplay(log_file, "# rollback to 0x%016h cause %0d interrupt %0d", commit_retire.pc,
                      commit_retire.cause, commit_retire.is_interrupt);
          end
          // The bundle that rolls back writes nothing, and nothing younger survives
          apply_writes(last_written);
          model_rollback();
          check_restore();
          current.applied = 1;
        end

        if (commit_retire.native) begin
          if (commit_retire.commit_point && !commit_retire.rollback && commit_retire.firmware) begin
            // Firmware bundles are commit points of their own, outside the guest's count
            if (log_file != 0) begin
              $fdisplay(log_file, "# firmware commit 0x%016h", commit_retire.pc);
            end
          end else if (commit_retire.commit_point && !commit_retire.rollback) begin
            native_commits++;
            take_checkpoint();
            if (log_file != 0) begin
              $fdisplay(log_file, "# native commit 0x%016h guest count %0d", commit_retire.pc,
                        commit_retire.native_count);
              $fdisplay(log_file, "%s", state_text(bundle.valid ? bundle.commit_guest_pc : '1));
            end
            if (!bundle.valid) begin
              $error("monitor: native commit at 0x%h without a W write of that bundle", commit_retire.pc);
            end
          end
        end else if (commit_retire.guest_count != 0 && !commit_retire.rollback) begin
          if (!bundle.valid) begin
            $error("monitor: retire at 0x%h without a W write of that bundle", commit_retire.pc);
          end else begin
            take_checkpoint();
            if (log_file != 0) begin
              $fdisplay(log_file, "core   0: %0d 0x%016h%s", commit_retire.priv, bundle.pc,
                        write_text(bundle, 1'b0));
              if (commit_retire.guest_count == 2'd2) begin
                $fdisplay(log_file, "core   0: %0d 0x%016h%s", commit_retire.priv,
                          bundle.pc_second, write_text(bundle, 1'b1));
              end
            end
            if (w_trace_file != 0) begin
              $fdisplay(w_trace_file, "%0d %h", bundle.w_cycle, bundle.pc);
              if (commit_retire.guest_count == 2'd2) begin
                $fdisplay(w_trace_file, "%0d %h", bundle.w_cycle, bundle.pc_second);
              end
            end

            // Measurement window, opened at the visit of its first PC after
            // +window_skip earlier ones
            if (!window_open && !window_done && window_skip > 0
                && (bundle.pc == window_begin_pc
                    || (commit_retire.guest_count == 2'd2 && bundle.pc_second == window_begin_pc))) begin
              window_skip--;
            end else if (!window_open && !window_done
                && (bundle.pc == window_begin_pc
                    || (commit_retire.guest_count == 2'd2 && bundle.pc_second == window_begin_pc))) begin
              window_open = 1;
              lod_tb_pkg::measuring = 1;
              window_cycle = cycle;
              window_instructions = 0;
              window_taken = 0;
              window_pairs = 0;
            end else if (window_open) begin
              window_instructions += longint'(commit_retire.guest_count);
              if (commit_retire.guest_count == 2'd2) begin
                window_pairs++;
              end
              if (bundle.pc != previous_pc_next) begin
                window_taken++;
              end
              if (bundle.pc == window_end_pc
                  || (commit_retire.guest_count == 2'd2 && bundle.pc_second == window_end_pc)) begin
                window_open = 0;
                lod_tb_pkg::measuring = 0;
                window_done = 1;
                window_cycle = cycle - window_cycle;
              end
            end
            previous_pc_next <= bundle.pc_next;
          end
          retired += longint'(commit_retire.guest_count);
        end
      end

      // A bundle written without its retire report yet waits in last_written
      if (current.valid) begin
        if (last_written.valid && last_written.pc != current.pc) begin
          apply_writes(last_written);
        end
        last_written = current;
      end
    end
  end

  // Cover points
  localparam int unsigned NUM_COVERED_CAUSES = 12;
  localparam logic [CAUSE_W-1:0] COVERED_CAUSES [NUM_COVERED_CAUSES] = '{
    6'd1, 6'd2, 6'd3, 6'd4, 6'd5, 6'd6, 6'd7, 6'd8, 6'd9, 6'd11, 6'd13, 6'd15
  };
  localparam int unsigned NUM_COVERED_INTERRUPTS = 5;
  localparam logic [CAUSE_W-1:0] COVERED_INTERRUPTS [NUM_COVERED_INTERRUPTS] = '{
    6'd3, 6'd5, 6'd7, 6'd9, 6'd11
  };

  for (genvar i = 0; i < NUM_COVERED_CAUSES; i++) begin : g_cover_exception
    c_exception: cover property (@(posedge clk) disable iff (!rst_n)
      commit_retire.valid && commit_retire.trap && !commit_retire.is_interrupt
      && commit_retire.cause == COVERED_CAUSES[i]);
  end
  for (genvar i = 0; i < NUM_COVERED_INTERRUPTS; i++) begin : g_cover_interrupt
    c_interrupt: cover property (@(posedge clk) disable iff (!rst_n)
      commit_retire.valid && commit_retire.trap && commit_retire.is_interrupt
      && commit_retire.cause == COVERED_INTERRUPTS[i]);
  end
  c_pair: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.guest_count == 2'd2);
  c_pair_second_faults: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.trap && !commit_retire.is_interrupt
    && commit_retire.guest_count == 2'd1);
  c_user: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.priv == PRIV_U);
  c_supervisor: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_retire.priv == PRIV_S);
  c_w_held: cover property (@(posedge clk) disable iff (!rst_n)
    issue_commit_w.valid && issue_commit_w.complete && commit_issue_ctrl.w_hold);
  c_w_waits: cover property (@(posedge clk) disable iff (!rst_n)
    issue_commit_w.valid && !issue_commit_w.complete [*20]);
  c_csr_read: cover property (@(posedge clk) disable iff (!rst_n)
    commit_retire.valid && commit_issue_ctrl.csr_rd_valid);
  c_runahead: cover property (@(posedge clk) disable iff (!rst_n) runahead_ctrl.enter);
  c_runahead_interrupt: cover property (@(posedge clk) disable iff (!rst_n)
    runahead_interrupt_taken);

  // Called by the bench at the end of the test
  function automatic void report();
    $display("monitor: %0d guest instructions retired, %0d traps, %0d runahead episodes",
             retired, traps, runahead_episodes);
    $display("monitor: %0d native bundles, %0d native commits, %0d rollbacks, %0d rollback state errors",
             native_bundles, native_commits, rollbacks, rollback_errors);
    $display("monitor: %0d interrupts taken that ended runahead", runahead_interrupts);
    $display("monitor: %0d runahead entries with an interrupt pending, %0d in the cycle it became pending, earliest rise %0d cycles after an entry",
             entries_interrupt_pending, entries_interrupt_rising, earliest_rise);
    $display("monitor: %0d runahead exit restores, %0d with a bundle complete in W that writes registers",
             runahead_restores, runahead_restores_w_writes);
    $display("lookup: %0d entries from guest mode, %0d cycles from the guest bundle to the native one, longest %0d",
             lookup_entries, lookup_cycles, lookup_longest);
    if (native_window_pc != '1) begin
      $display("native window: iterations %0d bundles %0d micro-ops %0d cycles %0d", window_visits > 2 ? window_visits - 2 : 0,
               window_bundles, window_slots, window_end_cycle - window_start_cycle);
    end
    if (model_on) begin
      $display("model: %0d bundles, %0d micro-ops, %0d rollbacks, %0d loads learned, %0d results taken, %0d errors",
               model_bundles, model_slots, model_rollbacks, model.learned_loads, model.given_results,
               model_errors);
    end
    if (window_begin_pc != '1) begin
      $display("exits: %0d to native code with %0d bubbles, %0d to guest code with %0d bubbles", exits_to_native,
               exits_to_native_bubbles, exits_to_guest, exits_to_guest_bubbles);
    end
    if (window_done) begin
      $display("window: instructions %0d cycles %0d taken %0d pairs %0d", window_instructions,
               window_cycle, window_taken, window_pairs);
    end else if (window_begin_pc != '1) begin
      $display("window: not closed");
    end
    if (log_file != 0) begin
      $fflush(log_file);
    end
  endfunction

  final begin
    if (log_file != 0) begin
      $fclose(log_file);
    end
    if (w_trace_file != 0) begin
      $fclose(w_trace_file);
    end
  end

endmodule

bind lod_commit lod_tb_commit_monitor u_commit_monitor (
  .clk               (clk),
  .rst_n             (rst_n),
  .issue_commit_w    (issue_commit_w),
  .commit_issue_ctrl (commit_issue_ctrl),
  .commit_retire     (commit_retire),
  .runahead_ctrl     (runahead_ctrl),
  .commit_issue_shadow_x (commit_issue_shadow_x),
  .commit_issue_shadow_f (commit_issue_shadow_f),
  .commit_runahead   (commit_runahead),
  .csr_cfg               (csr_cfg)
);
