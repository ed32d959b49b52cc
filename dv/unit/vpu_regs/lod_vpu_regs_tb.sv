// Unit testbench of the vector register file against a model of its specification
module lod_vpu_regs_tb;
  import lod_pkg::*;
  import lod_vpu_regs_pkg::*;

  localparam int unsigned NUM_READS = 16;
  localparam int unsigned READ_PIPE_MASK = 12;
  localparam int unsigned READ_ACCESS_MASK = 14;
  localparam int unsigned NUM_LOCATIONS = NUM_STAGES + 2;
  localparam int LOCATION_WR = NUM_STAGES;
  localparam int LOCATION_FILE = NUM_STAGES + 1;
  localparam int unsigned MAX_REPORTS = 20;

  typedef struct {
    bit           valid;
    int           id;
    bit           commit_point;
    bit           write[NUM_VSLOTS];
    int unsigned  rd[NUM_VSLOTS];
    vreg_t        value[NUM_VSLOTS];
    bit           value_invalid[NUM_VSLOTS];
    bit           late[NUM_VSLOTS];
    bit           available[NUM_VSLOTS];
    bit           read[NUM_READS];
    int unsigned  rs[NUM_READS];
    vreg_t        expected[NUM_READS];
    bit           expected_invalid[NUM_READS];
    bit           expected_known[NUM_READS];
    int           producer[NUM_READS];
    int           producer_slot[NUM_READS];
  } bundle_t;

  logic clk;
  logic rst_n;

  pipe_ctrl_t                            issue_pipe;
  vpu_read_ls_t                          issue_vpu_read_is;
  vpu_read_e3_t                          issue_vpu_read_e3;
  vpu_read_ls_t                          issue_vpu_read_e4;
  vpu_select_t  [NUM_VPORTS-1:0]         port_select;
  vpu_select_t  [NUM_VPIPES-1:0]         pipe_mask_select_e4;
  vpu_select_t  [NUM_LS-1:0]             access_mask_select_e1;
  vpu_operand_t [NUM_VPORTS-1:0]         port_operand;
  vpu_operand_t [NUM_VPIPES-1:0]         pipe_mask_e4;
  vpu_operand_t [NUM_LS-1:0]             access_mask_e1;
  vpu_value_t   [NUM_LS-1:0]             load_result_e4;
  vpu_value_t   [NUM_VPIPES-1:0]         pipe_result_e7;
  vpu_late_t                             late_result;
  vpu_port_t    [NUM_VSLOTS-1:0]         write_w;
  commit_ctrl_t                          commit_issue_ctrl;
  commit_vpu_t                           commit_vpu;
  vpu_write_t   [NUM_VSLOTS-1:0]         write_wr;
  vreg_file_t                            vpu_commit_regs;

  lod_vpu_regs u_dut (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .issue_pipe            (issue_pipe),
    .issue_vpu_read_is     (issue_vpu_read_is),
    .issue_vpu_read_e3     (issue_vpu_read_e3),
    .issue_vpu_read_e4     (issue_vpu_read_e4),
    .port_select           (port_select),
    .pipe_mask_select_e4   (pipe_mask_select_e4),
    .access_mask_select_e1 (access_mask_select_e1),
    .port_operand          (port_operand),
    .pipe_mask_e4          (pipe_mask_e4),
    .access_mask_e1        (access_mask_e1),
    .load_result_e4        (load_result_e4),
    .pipe_result_e7        (pipe_result_e7),
    .late_result           (late_result),
    .write_w               (write_w),
    .commit_issue_ctrl     (commit_issue_ctrl),
    .commit_vpu            (commit_vpu),
    .write_wr              (write_wr),
    .vpu_commit_regs       (vpu_commit_regs)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Generator (xorshift64*), seeded by +seed so that a seed gives one stream
  logic [63:0] random_state;

  function automatic logic [63:0] draw();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545F4914F6CDD1D;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return int'(draw() % 64'(limit));
  endfunction

  function automatic bit chance(int unsigned percent);
    return below(100) < percent;
  endfunction

  function automatic vreg_t draw_vreg();
    return {draw(), draw()};
  endfunction

  // Model state: the pipeline, the write register, the file after every
  // bundle that left W, and the shadow copy
  bundle_t     pipe[NUM_STAGES];
  bundle_t     written;
  bit          written_valid;
  bit          written_mask[NUM_VSLOTS];
  vreg_t       model_file[NUM_VREGS];
  bit          model_invalid[NUM_VREGS];
  bit          model_known[NUM_VREGS];
  vreg_t       model_shadow[NUM_VREGS];
  bit          shadow_known[NUM_VREGS];
  int          next_id;
  bit          runahead;
  int unsigned runahead_left;

  // Decisions of the current cycle
  logic [NUM_STAGES-1:0] hold;
  logic [NUM_STAGES-1:0] kill;
  bit                    restore;
  bit                    copy;
  bit                    trap;
  bit                    late_valid;
  int                    late_stage;
  int                    late_slot;
  bit                    w_mask[NUM_VSLOTS];

  // Statistics
  int unsigned error_count;
  int unsigned check_count;
  int unsigned source_count[3][NUM_LOCATIONS];
  int unsigned follow_count;
  int unsigned restore_count;
  int unsigned runahead_count;
  int unsigned copy_restore_count;
  int unsigned copy_count;
  int unsigned reset_count;
  int unsigned trap_count;
  int unsigned flush_count;
  int unsigned late_count;
  int unsigned double_write_count;
  int unsigned invalid_check_count;
  int unsigned stall_count;

  function automatic int unsigned read_stage(int unsigned read);
    if (read >= READ_ACCESS_MASK) return ST_E1;
    if (read >= READ_PIPE_MASK) return ST_E4;
    return int'(port_read_stage(read));
  endfunction

  function automatic int unsigned read_kind(int unsigned read);
    case (read_stage(read))
      ST_E1: return 0;
      ST_E4: return 1;
      default: return 2;
    endcase
  endfunction

  function automatic int unsigned core_slot_of(int unsigned vslot);
    return core_slot(vslot);
  endfunction

  // Where a bundle is now: a stage, the write register, or gone to the file
  function automatic int locate(int id);
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (pipe[s].valid && pipe[s].id == id) return s;
    end
    if (written_valid && written.id == id) return LOCATION_WR;
    return LOCATION_FILE;
  endfunction

  function automatic bit producer_ready(bundle_t bundle, int unsigned read);
    int location;
    if (bundle.producer[read] < 0) return 1'b1;
    location = locate(bundle.producer[read]);
    if (location >= LOCATION_WR) return 1'b1;
    return pipe[location].available[bundle.producer_slot[read]];
  endfunction

  function automatic vpu_select_t select_of(bundle_t bundle, int unsigned read);
    vpu_select_t select;
    int location;
    select = '0;
    if (bundle.producer[read] >= 0) begin
      location = locate(bundle.producer[read]);
      if (location <= LOCATION_WR) begin
        select.stage[location] = 1'b1;
        select.slot[core_slot_of(bundle.producer_slot[read])] = 1'b1;
      end
    end
    return select;
  endfunction

  // A new bundle in IS: writes, reads, and each read's producer among the
  // older bundles in E1 to W
  function automatic bundle_t new_bundle();
    bundle_t bundle;
    bundle = '{default: '0};
    bundle.valid = 1'b1;
    bundle.id = next_id;
    next_id++;
    bundle.commit_point = chance(30);
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      bundle.write[m] = chance(45);
      bundle.rd[m] = chance(70) ? below(8) : below(NUM_VREGS);
      for (int n = 0; n < m; n++) begin
        if (bundle.write[n] && bundle.rd[n] == bundle.rd[m] && !chance(5)) bundle.write[m] = 1'b0;
      end
      bundle.value[m] = draw_vreg();
      bundle.value_invalid[m] = runahead && chance(30);
      bundle.late[m] = load_slot(m) ? chance(25) : (m == 2 && chance(20));
    end
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      for (int n = 0; n < m; n++) begin
        if (bundle.write[m] && bundle.write[n] && bundle.rd[n] == bundle.rd[m]) double_write_count++;
      end
    end
    for (int o = 0; o < NUM_READS; o++) begin
      bundle.read[o] = chance(60);
      bundle.rs[o] = (o >= READ_PIPE_MASK) ? 0 : (chance(75) ? below(8) : below(NUM_VREGS));
      bundle.producer[o] = -1;
      bundle.producer_slot[o] = 0;
      bundle.expected[o] = model_file[bundle.rs[o]];
      bundle.expected_invalid[o] = model_invalid[bundle.rs[o]];
      bundle.expected_known[o] = model_known[bundle.rs[o]];
      for (int s = int'(ST_W); s >= int'(ST_E1); s--) begin
        if (pipe[s].valid) begin
          for (int m = 0; m < NUM_VSLOTS; m++) begin
            if (pipe[s].write[m] && pipe[s].rd[m] == bundle.rs[o]) begin
              bundle.producer[o] = pipe[s].id;
              bundle.producer_slot[o] = m;
              bundle.expected[o] = pipe[s].value[m];
              bundle.expected_invalid[o] = pipe[s].value_invalid[m];
              bundle.expected_known[o] = 1'b1;
            end
          end
        end
      end
    end
    return bundle;
  endfunction

  // Holds, kills, results and commit's answer for this cycle
  task automatic plan_cycle();
    logic [NUM_STAGES-1:0] stall;
    int                    highest;
    stall = '0;

    // A late result for the oldest bundle in E5 to W still waiting for one
    late_valid = 1'b0;
    late_stage = 0;
    late_slot = 0;
    if (chance(50)) begin
      for (int s = int'(ST_E5); s <= int'(ST_W); s++) begin
        if (pipe[s].valid) begin
          for (int m = 0; m < NUM_VSLOTS; m++) begin
            if (pipe[s].write[m] && pipe[s].late[m] && !pipe[s].available[m]) begin
              late_valid = 1'b1;
              late_stage = s;
              late_slot = m;
            end
          end
        end
      end
    end

    // W waits for its results, read stages for their operands
    if (pipe[ST_W].valid) begin
      for (int m = 0; m < NUM_VSLOTS; m++) begin
        if (pipe[ST_W].write[m] && !pipe[ST_W].available[m] &&
            !(late_valid && late_stage == int'(ST_W) && late_slot == m)) begin
          stall[ST_W] = 1'b1;
        end
      end
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (pipe[s].valid) begin
        for (int o = 0; o < NUM_READS; o++) begin
          if (pipe[s].read[o] && read_stage(o) == s && !producer_ready(pipe[s], o)) stall[s] = 1'b1;
        end
      end
    end
    if (chance(12)) stall[below(NUM_STAGES)] = 1'b1;
    if (stall != '0) stall_count++;

    hold = '0;
    highest = -1;
    for (int s = int'(ST_W); s >= 0; s--) begin
      if (stall[s] && highest < 0) highest = s;
    end
    for (int s = 0; s <= highest; s++) hold[s] = 1'b1;

    // Commit: a copy one cycle after a commit point's W, rollbacks, runahead
    // exits, traps and redirects
    kill = '0;
    restore = 1'b0;
    trap = 1'b0;
    copy = written_valid && written.commit_point && !runahead;
    for (int m = 0; m < NUM_VSLOTS; m++) w_mask[m] = 1'b1;

    if (runahead && runahead_left == 0) begin
      restore = 1'b1;
      runahead_count++;
    end else if (!runahead && pipe[ST_W].valid && (chance(1) || (copy && chance(15)))) begin
      restore = 1'b1;
    end
    if (restore) begin
      kill = '1;
      for (int m = 0; m < NUM_VSLOTS; m++) w_mask[m] = 1'b0;
      restore_count++;
      if (copy) copy_restore_count++;
    end else if (pipe[ST_W].valid && !hold[ST_W] && chance(1)) begin
      trap = 1'b1;
      trap_count++;
      for (int m = 0; m < NUM_VSLOTS; m++) w_mask[m] = chance(50);
      for (int s = 0; s < int'(ST_W); s++) kill[s] = 1'b1;
    end else if (chance(2)) begin
      flush_count++;
      highest = below(int'(ST_W));
      for (int s = 0; s <= highest; s++) kill[s] = 1'b1;
    end
  endtask

  task automatic drive();
    bundle_t bundle;
    issue_pipe = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      issue_pipe.valid[s] = pipe[s].valid;
    end
    issue_pipe.hold = hold;
    issue_pipe.kill = kill;

    // Port stages
    issue_vpu_read_is = '0;
    issue_vpu_read_e3 = '0;
    issue_vpu_read_e4 = '0;
    for (int o = 0; o < NUM_VPORTS; o++) begin
      vpu_port_t read_port;
      bundle = pipe[read_stage(o)-1];
      read_port.valid = bundle.valid && bundle.read[o];
      read_port.vreg = VREG_W'(bundle.valid ? bundle.rs[o] : below(NUM_VREGS));
      if (o < PORT_LOAD_OLD) issue_vpu_read_e3.pipe[o/VPIPE_OPERANDS][o%VPIPE_OPERANDS] = read_port;
      else if (o < PORT_INDEX) issue_vpu_read_e3.load_old[o-PORT_LOAD_OLD] = read_port;
      else if (o < PORT_STORE) issue_vpu_read_is.ls[o-PORT_INDEX] = read_port;
      else issue_vpu_read_e4.ls[o-PORT_STORE] = read_port;
    end

    // Read stages
    for (int o = 0; o < NUM_READS; o++) begin
      vpu_select_t select;
      bundle = pipe[read_stage(o)];
      select = (bundle.valid && bundle.read[o]) ? select_of(bundle, o) : '0;
      if (o < NUM_VPORTS) port_select[o] = select;
      else if (o < READ_ACCESS_MASK) pipe_mask_select_e4[o-READ_PIPE_MASK] = select;
      else access_mask_select_e1[o-READ_ACCESS_MASK] = select;
    end

    // Results
    load_result_e4 = '0;
    pipe_result_e7 = '0;
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      if (load_slot(m)) begin
        bundle = pipe[ST_E4];
        if (bundle.valid && bundle.write[m] && !bundle.late[m]) begin
          load_result_e4[m].valid = 1'b1;
          load_result_e4[m].invalid = bundle.value_invalid[m];
          load_result_e4[m].data = bundle.value[m];
        end
      end else begin
        bundle = pipe[ST_E7];
        if (bundle.valid && bundle.write[m] && !bundle.late[m]) begin
          pipe_result_e7[m-NUM_LS].valid = 1'b1;
          pipe_result_e7[m-NUM_LS].invalid = bundle.value_invalid[m];
          pipe_result_e7[m-NUM_LS].data = bundle.value[m];
        end
      end
    end
    late_result = '0;
    if (late_valid) begin
      bundle = pipe[late_stage];
      late_result.valid = 1'b1;
      late_result.stage[late_stage] = 1'b1;
      late_result.vslot[late_slot] = 1'b1;
      late_result.invalid = bundle.value_invalid[late_slot];
      late_result.data = bundle.value[late_slot];
    end

    // W and commit
    commit_issue_ctrl = '0;
    write_w = '0;
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      write_w[m].valid = pipe[ST_W].valid && pipe[ST_W].write[m];
      write_w[m].vreg = VREG_W'(pipe[ST_W].rd[m]);
      commit_issue_ctrl.write_mask[core_slot_of(m)] = w_mask[m];
    end
    commit_issue_ctrl.restore = restore;
    commit_vpu.copy = copy;
  endtask

  task automatic report(string what);
    error_count++;
    if (error_count <= MAX_REPORTS) $display("ERROR %0t %s", $time, what);
  endtask

  // Operands in their read stages and the merged view against the model
  task automatic check();
    for (int o = 0; o < NUM_READS; o++) begin
      bundle_t      bundle;
      vpu_operand_t operand;
      vpu_select_t  select;
      bit           ready;
      int           location;
      bundle = pipe[read_stage(o)];
      if (!bundle.valid || !bundle.read[o]) continue;
      if (o < NUM_VPORTS) operand = port_operand[o];
      else if (o < READ_ACCESS_MASK) operand = pipe_mask_e4[o-READ_PIPE_MASK];
      else operand = access_mask_e1[o-READ_ACCESS_MASK];
      ready = producer_ready(bundle, o);
      select = select_of(bundle, o);
      if (operand.ready !== ready) begin
        report($sformatf("bundle %0d read %0d of v%0d: ready %b, model %b", bundle.id, o,
                         bundle.rs[o], operand.ready, ready));
      end
      if (!ready || !bundle.expected_known[o]) continue;
      check_count++;
      if (bundle.expected_invalid[o]) invalid_check_count++;
      location = LOCATION_FILE;
      for (int s = 0; s < NUM_LOCATIONS - 1; s++) if (select.stage[s]) location = s;
      source_count[read_kind(o)][location]++;
      // A held read stage whose producer is in the write register: its flop
      // must take the entry, because the select is zero from the next cycle
      if (location == LOCATION_WR && hold[read_stage(o)]) follow_count++;
      if (operand.data !== bundle.expected[o] || operand.invalid !== bundle.expected_invalid[o]) begin
        report($sformatf("bundle %0d read %0d of v%0d from %0d: %h/%b, model %h/%b", bundle.id, o,
                         bundle.rs[o], location, operand.data, operand.invalid,
                         bundle.expected[o], bundle.expected_invalid[o]));
      end
    end
    for (int r = 0; r < NUM_VREGS; r++) begin
      if (model_known[r] && vpu_commit_regs[r] !== model_file[r]) begin
        report($sformatf("merged view v%0d: %h, model %h", r, vpu_commit_regs[r], model_file[r]));
      end
    end
  endtask

  // The model's view of the clock edge
  task automatic advance();
    bit leave_w;

    // Results that arrived this cycle are forwarded from the next
    if (late_valid) begin
      pipe[late_stage].available[late_slot] = 1'b1;
      late_count++;
    end
    for (int m = 0; m < NUM_VSLOTS; m++) begin
      if (load_slot(m) && pipe[ST_E4].valid && !pipe[ST_E4].late[m]) pipe[ST_E4].available[m] = 1'b1;
      if (!load_slot(m) && pipe[ST_E7].valid && !pipe[ST_E7].late[m]) pipe[ST_E7].available[m] = 1'b1;
    end

    // The copy sees the file merged with the write register, before this W
    if (copy) begin
      copy_count++;
      for (int r = 0; r < NUM_VREGS; r++) begin
        model_shadow[r] = model_file[r];
        shadow_known[r] = model_known[r];
      end
    end

    leave_w = pipe[ST_W].valid && !hold[ST_W];
    written_valid = 1'b0;
    if (restore) begin
      for (int r = 0; r < NUM_VREGS; r++) begin
        model_file[r] = model_shadow[r];
        model_known[r] = shadow_known[r];
        model_invalid[r] = 1'b0;
      end
      runahead = 1'b0;
    end else if (leave_w) begin
      written = pipe[ST_W];
      written_valid = 1'b1;
      for (int m = 0; m < NUM_VSLOTS; m++) begin
        written_mask[m] = w_mask[m];
        if (written.write[m] && w_mask[m]) begin
          model_file[written.rd[m]] = written.value[m];
          model_invalid[written.rd[m]] = written.value_invalid[m];
          model_known[written.rd[m]] = 1'b1;
        end
      end
    end

    // Bundles move unless held, and killed ones are gone
    for (int s = int'(ST_W); s >= 1; s--) begin
      if (hold[s]) begin
        if (kill[s]) pipe[s].valid = 1'b0;
      end else if (hold[s-1]) begin
        pipe[s].valid = 1'b0;
      end else begin
        pipe[s] = pipe[s-1];
        if (kill[s-1]) pipe[s].valid = 1'b0;
      end
    end
    if (hold[ST_IS]) begin
      if (kill[ST_IS]) pipe[ST_IS].valid = 1'b0;
    end else begin
      pipe[ST_IS].valid = 1'b0;
      if (chance(85)) pipe[ST_IS] = new_bundle();
    end

    // Runahead episodes: entered at random, left by a restore
    if (runahead) begin
      if (runahead_left > 0) runahead_left--;
    end else if (chance(1)) begin
      runahead = 1'b1;
      runahead_left = 20 + below(60);
    end
  endtask

  task automatic model_reset();
    for (int s = 0; s < NUM_STAGES; s++) pipe[s].valid = 1'b0;
    written_valid = 1'b0;
    runahead = 1'b0;
    for (int r = 0; r < NUM_VREGS; r++) begin
      model_known[r] = 1'b0;
      model_invalid[r] = 1'b0;
      shadow_known[r] = 1'b0;
    end
  endtask

  task automatic idle_inputs();
    hold = '0;
    kill = '0;
    restore = 1'b0;
    copy = 1'b0;
    late_valid = 1'b0;
    for (int m = 0; m < NUM_VSLOTS; m++) w_mask[m] = 1'b0;
    drive();
  endtask

  int unsigned cycles;
  int unsigned reset_at[2];

  initial begin
    if (!$value$plusargs("seed=%d", random_state)) begin
      $display("ERROR no +seed given");
      $display("TEST FAILED");
      $finish;
    end
    random_state = random_state * 64'h9E3779B97F4A7C15 + 64'h1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    reset_at[0] = cycles / 3 + below(100);
    reset_at[1] = 2 * cycles / 3 + below(100);
    next_id = 0;
    error_count = 0;
    check_count = 0;
    source_count = '{default: '0};
    for (int s = 0; s < NUM_STAGES; s++) pipe[s] = '{default: '0};
    written = '{default: '0};
    model_reset();

    rst_n = 1'b0;
    idle_inputs();
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      // Reset in mid-traffic, then a bundle in the first cycle after it
      if (cycle == reset_at[0] || cycle == reset_at[1]) begin
        rst_n = 1'b0;
        reset_count++;
        model_reset();
        idle_inputs();
        repeat (2) @(posedge clk);
        #1 rst_n = 1'b1;
        pipe[ST_IS] = new_bundle();
      end
      plan_cycle();
      drive();
      #1;
      check();
      @(posedge clk);
      advance();
      #1;
    end

    $display("checks %0d (invalid %0d), copies %0d, restores %0d (runahead exits %0d, in the copy cycle %0d)",
             check_count, invalid_check_count, copy_count, restore_count, runahead_count,
             copy_restore_count);
    $display("traps %0d, flushes %0d, resets %0d, late results %0d, double writes %0d, held follows %0d, stall cycles %0d",
             trap_count, flush_count, reset_count, late_count, double_write_count, follow_count,
             stall_count);
    for (int k = 0; k < 3; k++) begin
      string line;
      line = $sformatf("sources of %s reads:", k == 0 ? "E1" : (k == 1 ? "E4" : "E5"));
      for (int s = int'(ST_E4); s < NUM_LOCATIONS; s++) begin
        line = {line, $sformatf(" %0s %0d", s == LOCATION_WR ? "WR" : (s == LOCATION_FILE ? "flop" :
                                (s == int'(ST_W) ? "W" : $sformatf("E%0d", s))), source_count[k][s])};
      end
      $display("%s", line);
    end

    // Every distance and event must have been met
    for (int s = int'(ST_E5); s < NUM_LOCATIONS; s++) begin
      if (source_count[0][s] == 0 || source_count[1][s] == 0) report($sformatf("no E1 or E4 read from %0d", s));
      if (s > int'(ST_E5) && source_count[2][s] == 0) report($sformatf("no E5 read from %0d", s));
    end
    if (source_count[0][ST_E4] == 0) report("no E1 read from a load held in E4");
    if (copy_count == 0 || restore_count == 0 || runahead_count == 0 || copy_restore_count == 0 ||
        trap_count == 0 || flush_count == 0 || reset_count != 2 || late_count == 0 ||
        double_write_count == 0 || follow_count == 0 || invalid_check_count == 0) begin
      report("an event of the test plan was not met");
    end

    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED (%0d errors)", error_count);
    $finish;
  end

endmodule
