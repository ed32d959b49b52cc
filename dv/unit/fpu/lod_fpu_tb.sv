// Unit testbench of lod_fpu against vectors from the SoftFloat reference
module lod_fpu_tb;
  import lod_pkg::*;

  localparam int unsigned FRM_ANY = 8;
  localparam int unsigned TIMEOUT_IDLE = 2000;
  localparam int unsigned MAX_REPORTS = 60;
  localparam int unsigned NUM_OPS = 23;

  typedef struct {
    int unsigned     op;
    int unsigned     fmt;
    int unsigned     src_fmt;
    int unsigned     rm;
    int unsigned     frm;
    int unsigned     int_unsigned;
    int unsigned     int_long;
    logic [63:0]     a;
    logic [63:0]     b;
    logic [63:0]     c;
    logic [63:0]     result;
    logic [4:0]      flags;
  } fp_vector_t;

  // One bundle in the pipeline model: a vector index per FP slot, or -1
  typedef struct {
    bit  valid;
    int  vector[NUM_FP];
    bit  operands_ready;
    int  divsqrt_slot;
    bit  divsqrt_started;
    bit  divsqrt_done;
    int  divsqrt_tag;
  } stage_t;

  logic clk;
  logic rst_n;

  csr_cfg_t            csr_cfg;
  pipe_ctrl_t          issue_pipe;
  fp_req_t [1:0]       issue_fpu_e4;
  fp_result_t [1:0]    fpu_issue_e7;
  fp_result_t          fpu_issue_divsqrt;
  logic                fpu_issue_divsqrt_busy;

  lod_fpu u_fpu (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_cfg                (csr_cfg),
    .issue_pipe             (issue_pipe),
    .issue_fpu_e4           (issue_fpu_e4),
    .fpu_issue_e7           (fpu_issue_e7),
    .fpu_issue_divsqrt      (fpu_issue_divsqrt),
    .fpu_issue_divsqrt_busy (fpu_issue_divsqrt_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test state
  fp_vector_t vectors[$];
  int unsigned retry[$];
  int unsigned next_vector;
  int unsigned checked_count;
  int unsigned error_count;
  int unsigned reported;
  int unsigned checked_per_op[NUM_OPS][2];
  int unsigned failed_per_op[NUM_OPS][2];
  int unsigned missing_per_op[NUM_OPS][2];
  int unsigned kill_count;
  int unsigned hold_count;
  int unsigned cycle_count;
  int unsigned idle_cycles;
  bit          trace;

  stage_t      stage[NUM_STAGES];
  int          divsqrt_tag_next;
  int          divsqrt_outstanding[$];
  int          divsqrt_aborted[$];
  int          divsqrt_vector[int];
  logic [2:0]  frm_current;

  // Knobs
  int unsigned hold_permille;
  int unsigned kill_permille;
  int unsigned bubble_permille;
  int unsigned reset_at;
  int unsigned wait_permille;

  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic bit is_divsqrt(int unsigned op);
    return op == FP_DIV || op == FP_SQRT;
  endfunction

  function automatic string op_name(int unsigned op);
    fp_op_e value;
    value = fp_op_e'(op);
    return value.name();
  endfunction

  // Decoded micro-op of a vector, with the register types of the native code contract
  function automatic uop_t make_uop(fp_vector_t v);
    uop_t uop;
    uop = '0;
    uop.valid = 1'b1;
    uop.unit = UNIT_FPU;
    uop.op = OP_W'(v.op);
    uop.fp.fmt = fp_fmt_e'(v.fmt);
    uop.fp.src_fmt = fp_fmt_e'(v.src_fmt);
    uop.fp.rm = 3'(v.rm);
    uop.fp.int_unsigned = v.int_unsigned[0];
    uop.fp.int_long = v.int_long[0];
    uop.rs1 = REG_W'($urandom_range(63));
    uop.rs2 = REG_W'($urandom_range(63));
    uop.rs3 = REG_W'($urandom_range(63));
    uop.rd = REG_W'($urandom_range(63));
    uop.rs1_type = RT_FP;
    uop.rs2_type = RT_NONE;
    uop.rs3_type = RT_NONE;
    uop.rd_type = RT_FP;
    case (fp_op_e'(v.op))
      FP_ADD, FP_SUB, FP_MUL, FP_DIV, FP_SGNJ, FP_SGNJN, FP_SGNJX, FP_MIN, FP_MAX:
        uop.rs2_type = RT_FP;
      FP_MADD, FP_MSUB, FP_NMSUB, FP_NMADD: begin
        uop.rs2_type = RT_FP;
        uop.rs3_type = RT_FP;
      end
      FP_CVT_IF, FP_MV_XF, FP_CLASS:
        uop.rd_type = RT_INT;
      FP_EQ, FP_LT, FP_LE: begin
        uop.rs2_type = RT_FP;
        uop.rd_type = RT_INT;
      end
      FP_CVT_FI, FP_MV_FX:
        uop.rs1_type = RT_INT;
      default: ;
    endcase
    if (uop.rs2_type == RT_NONE) uop.rs2 = '0;
    if (uop.rs3_type == RT_NONE) uop.rs3 = '0;
    return uop;
  endfunction

  function automatic logic [2:0] effective_rm(fp_vector_t v);
    if (v.rm == 7) return 3'(v.frm);
    return 3'(v.rm);
  endfunction

  function automatic string describe(fp_vector_t v);
    return $sformatf("%s fmt=%0d src_fmt=%0d rm=%0d frm=%0d unsigned=%0d long=%0d a=%h b=%h c=%h",
                     op_name(v.op), v.fmt, v.src_fmt, v.rm, v.frm, v.int_unsigned, v.int_long,
                     v.a, v.b, v.c);
  endfunction

  task automatic report_error(string what);
    error_count++;
    if (reported < MAX_REPORTS) begin
      reported++;
      $display("[%0t] ERROR %s", $time, what);
    end
  endtask

  task automatic check_result(int index, string source, logic valid, logic [63:0] data, logic [4:0] flags);
    fp_vector_t v;
    v = vectors[index];
    if (!valid) begin
      missing_per_op[v.op][v.fmt]++;
      report_error($sformatf("%s: no result for %s (expected %h flags %b)", source, describe(v), v.result, v.flags));
    end else if (data !== v.result || flags !== v.flags) begin
      failed_per_op[v.op][v.fmt]++;
      report_error($sformatf("%s: %s expected %h flags %b seen %h flags %b", source, describe(v),
                             v.result, v.flags, data, flags));
    end
  endtask

  // Vector file
  task automatic read_vectors(string path);
    int fd;
    int count;
    fp_vector_t v;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open vector file %s", path);
      $display("TEST FAILED");
      $fatal(1);
    end
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h\n", v.op, v.fmt, v.src_fmt, v.rm, v.frm,
                      v.int_unsigned, v.int_long, v.a, v.b, v.c, v.result, v.flags);
      if (count == 12) vectors.push_back(v);
      else if (count > 0) begin
        $display("ERROR malformed vector line after %0d vectors", vectors.size());
        error_count++;
        break;
      end else break;
    end
    $fclose(fd);
    $display("read %0d vectors from %s", vectors.size(), path);
  endtask

  // Source of new work: retried vectors first
  function automatic bit have_work();
    return retry.size() != 0 || next_vector < vectors.size();
  endfunction

  function automatic int peek_work();
    if (retry.size() != 0) return int'(retry[0]);
    return int'(next_vector);
  endfunction

  function automatic void take_work();
    if (retry.size() != 0) void'(retry.pop_front());
    else next_vector++;
  endfunction

  function automatic bit pipeline_empty();
    for (int s = 0; s < NUM_STAGES; s++) if (stage[s].valid) return 1'b0;
    return divsqrt_outstanding.size() == 0 && !fpu_issue_divsqrt_busy;
  endfunction

  // A vector needs the dynamic rounding mode that is in force; switching it waits for an empty pipe
  function automatic bit frm_ok(int index);
    return vectors[index].frm == FRM_ANY || 3'(vectors[index].frm) == frm_current;
  endfunction

  function automatic stage_t empty_bundle();
    stage_t bundle;
    bundle.valid = 1'b0;
    bundle.vector[0] = -1;
    bundle.vector[1] = -1;
    bundle.operands_ready = 1'b0;
    bundle.divsqrt_slot = -1;
    bundle.divsqrt_started = 1'b0;
    bundle.divsqrt_done = 1'b0;
    bundle.divsqrt_tag = -1;
    return bundle;
  endfunction

  function automatic stage_t new_bundle();
    stage_t bundle;
    bundle = empty_bundle();
    bundle.valid = 1'b1;
    bundle.operands_ready = !chance(wait_permille);
    for (int slot = 0; slot < NUM_FP; slot++) begin
      int index;
      if (!have_work() || chance(150)) continue;
      index = peek_work();
      if (!frm_ok(index)) break;
      if (is_divsqrt(vectors[index].op)) begin
        if (bundle.divsqrt_slot >= 0) break;
        bundle.divsqrt_slot = slot;
      end
      take_work();
      bundle.vector[slot] = index;
    end
    return bundle;
  endfunction

  function automatic void requeue(stage_t bundle);
    for (int slot = 0; slot < NUM_FP; slot++) begin
      if (bundle.vector[slot] >= 0) retry.push_back(bundle.vector[slot]);
    end
    if (bundle.divsqrt_started && !bundle.divsqrt_done) begin
      foreach (divsqrt_outstanding[i]) begin
        if (divsqrt_outstanding[i] == bundle.divsqrt_tag) begin
          divsqrt_outstanding.delete(i);
          divsqrt_aborted.push_back(bundle.divsqrt_tag);
          break;
        end
      end
    end
  endfunction

  // Drive the request of the bundle in E4
  function automatic void drive_e4();
    for (int slot = 0; slot < NUM_FP; slot++) begin
      fp_req_t request;
      request.valid = 1'b0;
      request.uop = '0;
      request.uop.op = OP_W'($urandom);
      request.a = {$urandom, $urandom};
      request.b = {$urandom, $urandom};
      request.c = {$urandom, $urandom};
      request.rm = 3'($urandom_range(7));
      if (stage[ST_E4].valid && stage[ST_E4].vector[slot] >= 0) begin
        fp_vector_t v;
        v = vectors[stage[ST_E4].vector[slot]];
        request.uop = make_uop(v);
        request.rm = effective_rm(v);
        if (stage[ST_E4].operands_ready) begin
          request.valid = 1'b1;
          request.a = v.a;
          request.b = v.b;
          request.c = v.c;
        end
      end
      issue_fpu_e4[slot] = request;
    end
  endfunction

  // Pipe results of this cycle
  task automatic check_pipes();
    for (int slot = 0; slot < NUM_FP; slot++) begin
      int index;
      index = stage[ST_E7].valid ? stage[ST_E7].vector[slot] : -1;
      if (index >= 0 && !is_divsqrt(vectors[index].op)) begin
        check_result(index, $sformatf("fpu_issue_e7[%0d]", slot), fpu_issue_e7[slot].valid,
                     fpu_issue_e7[slot].data, fpu_issue_e7[slot].flags);
      end else if (index < 0 && fpu_issue_e7[slot].valid === 1'b1) begin
        report_error($sformatf("fpu_issue_e7[%0d] valid with no FP operation in E7", slot));
      end else if (fpu_issue_e7[slot].valid === 1'bx) begin
        report_error($sformatf("fpu_issue_e7[%0d].valid unknown", slot));
      end
    end
  endtask

  // Divide and square root result of this cycle
  task automatic check_divsqrt();
    if (fpu_issue_divsqrt.valid === 1'bx || fpu_issue_divsqrt_busy === 1'bx) begin
      report_error("divide/square-root valid or busy unknown");
    end else if (fpu_issue_divsqrt.valid) begin
      if (divsqrt_outstanding.size() == 0) begin
        report_error($sformatf("fpu_issue_divsqrt pulse with no operation outstanding (%0d aborted by kills so far)",
                               divsqrt_aborted.size()));
      end else begin
        int tag;
        tag = divsqrt_outstanding.pop_front();
        check_result(divsqrt_vector[tag], "fpu_issue_divsqrt", 1'b1, fpu_issue_divsqrt.data,
                     fpu_issue_divsqrt.flags);
        for (int s = 0; s < NUM_STAGES; s++) begin
          if (stage[s].valid && stage[s].divsqrt_tag == tag) stage[s].divsqrt_done = 1'b1;
        end
      end
    end
  endtask

  // Stage valid and kill of this cycle from the pipeline model
  task automatic drive_stages(output bit [NUM_STAGES-1:0] kill);
    kill = '0;

    // Kills: a mispredict with its branch in E5, or a flush of every stage from commit
    if (chance(kill_permille)) begin
      if (stage[ST_E5].valid && $urandom_range(1)) kill = NUM_STAGES'(9'b000011111);
      else kill = '1;
    end

    issue_pipe.kill = kill;
    for (int s = 0; s < NUM_STAGES; s++) begin
      issue_pipe.valid[s] = stage[s].valid;
      issue_pipe.region[s] = REGION_W'(s);
    end
    if (|kill) kill_count++;
  endtask

  // Holds of this cycle from the pipeline model and random stalls
  task automatic drive_hold(output bit [NUM_STAGES-1:0] hold);
    bit [NUM_STAGES-1:0] stall;
    stall = '0;

    // W waits for its divide or square root, and now and then for commit
    if (stage[ST_W].valid && stage[ST_W].divsqrt_slot >= 0 && !stage[ST_W].divsqrt_done) stall[ST_W] = 1'b1;
    if (chance(hold_permille)) stall[ST_W] = 1'b1;

    // E4: operands still missing, or a younger divide while the unit is busy
    if (stage[ST_E4].valid && !stage[ST_E4].operands_ready) stall[ST_E4] = 1'b1;
    if (stage[ST_E4].valid && stage[ST_E4].divsqrt_slot >= 0 && fpu_issue_divsqrt_busy) stall[ST_E4] = 1'b1;

    // Load/store pipe stalls and operand waits elsewhere
    if (chance(hold_permille)) stall[ST_E2] = 1'b1;
    if (chance(hold_permille)) stall[ST_E3] = 1'b1;
    if (chance(hold_permille / 2)) stall[ST_E4] = 1'b1;
    if (chance(hold_permille / 2)) stall[ST_IS] = 1'b1;

    // Thermometer from IS upwards
    hold = '0;
    hold[NUM_STAGES-1] = stall[NUM_STAGES-1];
    for (int s = NUM_STAGES - 2; s >= 0; s--) hold[s] = stall[s] | hold[s+1];

    issue_pipe.hold = hold;
    if (|hold) hold_count++;
  endtask

  // Advance the model at the clock edge with the rules of the stage control
  task automatic advance(bit [NUM_STAGES-1:0] hold, bit [NUM_STAGES-1:0] kill, bit allow_new);
    stage_t next[NUM_STAGES];
    for (int s = NUM_STAGES - 1; s >= 0; s--) begin
      if (kill[s] && stage[s].valid) requeue(stage[s]);
    end

    // The operation starts when its bundle leaves E4
    if (stage[ST_E4].valid && !hold[ST_E4] && !kill[ST_E4] && stage[ST_E4].divsqrt_slot >= 0) begin
      stage[ST_E4].divsqrt_started = 1'b1;
      stage[ST_E4].divsqrt_tag = divsqrt_tag_next;
      divsqrt_vector[divsqrt_tag_next] = stage[ST_E4].vector[stage[ST_E4].divsqrt_slot];
      divsqrt_outstanding.push_back(divsqrt_tag_next);
      divsqrt_tag_next++;
    end

    // Bundles leaving W are complete
    if (stage[ST_W].valid && !hold[ST_W] && !kill[ST_W]) begin
      for (int slot = 0; slot < NUM_FP; slot++) begin
        int index;
        index = stage[ST_W].vector[slot];
        if (index >= 0) begin
          checked_count++;
          checked_per_op[vectors[index].op][vectors[index].fmt]++;
        end
      end
    end

    for (int s = 0; s < NUM_STAGES; s++) begin
      if (hold[s]) begin
        next[s] = kill[s] ? empty_bundle() : stage[s];
      end else if (s == 0) begin
        next[s] = allow_new ? new_bundle() : empty_bundle();
      end else if (!stage[s-1].valid || hold[s-1] || kill[s-1]) begin
        next[s] = empty_bundle();
      end else begin
        next[s] = stage[s-1];
      end
    end

    // Operands arrive while a bundle waits in E4
    if (next[ST_E4].valid && !next[ST_E4].operands_ready && chance(400)) next[ST_E4].operands_ready = 1'b1;
    // Operands of a bundle that reaches E4 may be missing at first
    stage = next;
  endtask

  task automatic clear_model();
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage[s].valid) requeue(stage[s]);
      stage[s] = empty_bundle();
    end
    divsqrt_outstanding.delete();
    divsqrt_aborted.delete();
  endtask

  // Main loop: inputs driven in the middle of each cycle, outputs checked once
  // they have settled. The results depend on this cycle's stage control (valid
  // in E7, a kill of the divide's bundle), so we drive valid and kill before
  // sampling, and the holds after the divide result so that W can leave in the
  // cycle its result arrives.
  initial begin
    string path;
    int unsigned seed;
    bit [NUM_STAGES-1:0] hold;
    bit [NUM_STAGES-1:0] kill;
    bit allow_new;
    bit reset_done;

    if (!$value$plusargs("vectors=%s", path)) path = "fpu.vec";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("hold=%d", hold_permille)) hold_permille = 60;
    if (!$value$plusargs("kill=%d", kill_permille)) kill_permille = 4;
    if (!$value$plusargs("bubble=%d", bubble_permille)) bubble_permille = 100;
    if (!$value$plusargs("wait=%d", wait_permille)) wait_permille = 200;
    read_vectors(path);
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 1000 + $urandom_range(vectors.size() / 4);

    csr_cfg = '0;
    csr_cfg.priv = PRIV_M;
    frm_current = 3'd0;
    csr_cfg.frm = frm_current;
    issue_pipe = '0;
    issue_fpu_e4 = '0;
    clear_model();
    divsqrt_tag_next = 0;
    reset_done = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      @(negedge clk);
      cycle_count++;

      // Reset in mid-traffic: the unit must drop everything and accept work right after
      if (!reset_done && cycle_count == reset_at) begin
        reset_done = 1'b1;
        rst_n = 1'b0;
        clear_model();
        issue_pipe = '0;
        issue_fpu_e4 = '0;
        repeat (3) begin
          @(negedge clk);
          if (fpu_issue_e7[0].valid !== 1'b0 || fpu_issue_e7[1].valid !== 1'b0 ||
              fpu_issue_divsqrt.valid !== 1'b0 || fpu_issue_divsqrt_busy !== 1'b0) begin
            report_error("outputs not idle in reset");
          end
        end
        rst_n = 1'b1;
        $display("[%0t] reset in mid-traffic at cycle %0d", $time, cycle_count);
        continue;
      end

      drive_stages(kill);
      #1;
      check_divsqrt();
      drive_hold(hold);
      drive_e4();
      #1;
      check_pipes();

      if (!have_work() && pipeline_empty()) break;

      // Switch the dynamic rounding mode only with the pipe empty, as a CSR write would
      allow_new = have_work() && !chance(bubble_permille);
      if (have_work() && !frm_ok(peek_work())) begin
        allow_new = 1'b0;
        if (pipeline_empty()) begin
          frm_current = 3'(vectors[peek_work()].frm);
          csr_cfg.frm = frm_current;
        end
      end

      if (trace) begin
        $display("[%0t] valid %b hold %b kill %b e4 %b/%b e7 %b:%h %b:%h e7 vectors %0d %0d divsqrt %b busy %b",
                 $time, issue_pipe.valid, hold, kill, issue_fpu_e4[0].valid, issue_fpu_e4[1].valid,
                 fpu_issue_e7[0].valid, fpu_issue_e7[0].data, fpu_issue_e7[1].valid, fpu_issue_e7[1].data,
                 stage[ST_E7].vector[0], stage[ST_E7].vector[1], fpu_issue_divsqrt.valid,
                 fpu_issue_divsqrt_busy);
      end

      @(posedge clk);
      #1;
      advance(hold, kill, allow_new);

      if (|issue_pipe.valid || divsqrt_outstanding.size() != 0) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > TIMEOUT_IDLE) begin
        report_error("no progress: work left but the pipe stays empty");
        break;
      end
      if (cycle_count > 50 * vectors.size() + 100000) begin
        report_error($sformatf("time-out with %0d divide/square-root operations outstanding, busy=%b",
                               divsqrt_outstanding.size(), fpu_issue_divsqrt_busy));
        break;
      end
    end

    // Summary
    $display("cycles %0d, vectors %0d, checked %0d, cycles with a hold %0d, kills %0d",
             cycle_count, vectors.size(), checked_count, hold_count, kill_count);
    $display("  operation   checked S / D     wrong S / D    missing S / D");
    for (int op = 0; op < NUM_OPS; op++) begin
      $display("  %-10s %7d %7d   %7d %7d   %7d %7d", op_name(op), checked_per_op[op][0], checked_per_op[op][1],
               failed_per_op[op][0], failed_per_op[op][1], missing_per_op[op][0], missing_per_op[op][1]);
    end
    if (checked_count != vectors.size()) begin
      report_error($sformatf("%0d of %0d vectors completed", checked_count, vectors.size()));
    end
    $display("errors %0d", error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
