// Unit testbench of the vector FP lanes against part vectors from the SoftFloat reference
module lod_vpu_fp_tb;
  import lod_pkg::*;
  import lod_vpu_fp_pkg::*;

  localparam int unsigned TIMEOUT_IDLE = 2000;
  localparam int unsigned MAX_REPORTS = 60;
  localparam int unsigned MAX_NAMES = 128;
  localparam int unsigned SLOTS = 2;

  typedef struct {
    int unsigned      index;
    logic [5:0]       funct6;
    logic [2:0]       funct3;
    logic [4:0]       vs1_field;
    logic             vm;
    logic [1:0]       sew;
    logic [2:0]       part;
    logic             half;
    logic [2:0]       frm;
    logic [127:0]     vs2;
    logic [127:0]     vs1;
    logic [63:0]      scalar;
    logic [127:0]     old;
    logic [3:0]       mask;
    logic [3:0]       body;
    logic             write;
    logic [127:0]     data;
    logic [4:0]       flags;
  } part_vector_t;

  // One bundle in the pipeline model: a vector index per vector pipe, or -1
  typedef struct {
    bit  valid;
    int  vector[SLOTS];
    bit  operands_ready;
    bit  divide;
    bit  divide_started;
    int  divide_start_cycle;
  } stage_t;

  logic clk;
  logic rst_n;

  pipe_ctrl_t             issue_pipe;
  vfp_req_t [1:0]         vpu_fp_e4;
  vfp_result_t [1:0]      fp_vpu_w;
  vfp_result_t            fp_vpu_divide;
  logic                   fp_vpu_divide_busy;

  lod_vpu_fp u_vpu_fp (
    .clk                (clk),
    .rst_n              (rst_n),
    .issue_pipe         (issue_pipe),
    .vpu_fp_e4          (vpu_fp_e4),
    .fp_vpu_w          (fp_vpu_w),
    .fp_vpu_divide      (fp_vpu_divide),
    .fp_vpu_divide_busy (fp_vpu_divide_busy)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test state
  part_vector_t vectors[$];
  string        names[MAX_NAMES];
  int unsigned  name_count;
  int unsigned  retry[$];
  int unsigned  next_vector;
  int unsigned  checked_count;
  int unsigned  error_count;
  int unsigned  reported;
  int unsigned  checked_per[MAX_NAMES][3];
  int unsigned  failed_per[MAX_NAMES][3];
  int unsigned  kill_count;
  int unsigned  divide_abort_count;
  bit           divide_busy_sampled;
  int unsigned  hold_count;
  int unsigned  cycle_count;
  int unsigned  idle_cycles;
  bit           trace;
  stage_t       stage[NUM_STAGES];

  // Divide timing per SEW: cycles from E4 to the result over active elements
  int unsigned  divide_parts[2];
  int unsigned  divide_elements[2];
  int unsigned  divide_cycles[2];
  int unsigned  divide_worst[2];

  // Knobs
  int unsigned hold_permille;
  int unsigned kill_permille;
  int unsigned bubble_permille;
  int unsigned wait_permille;
  int unsigned reset_at;

  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  // SEW codes of the vector file follow vfp_sew_e
  function automatic int sew_bits(logic [1:0] code);
    return (code == 2'(VFP_SEW64)) ? 64 : (code == 2'(VFP_SEW16)) ? 16 : 32;
  endfunction

  function automatic vfp_uop_t decode(part_vector_t v);
    return vfp_decode(v.funct6, v.funct3, v.vs1_field, v.vm);
  endfunction

  function automatic bit is_divide(int index);
    return decode(vectors[index]).divide;
  endfunction

  function automatic string describe(part_vector_t v);
    return $sformatf("%s sew=%0d part=%0d half=%0d frm=%0d vm=%0d mask=%b body=%b vs2=%h vs1=%h f=%h old=%h",
                     names[v.index], sew_bits(v.sew), v.part, v.half, v.frm, v.vm, v.mask, v.body, v.vs2,
                     v.vs1, v.scalar, v.old);
  endfunction

  task automatic report_error(string what);
    error_count++;
    if (reported < MAX_REPORTS) begin
      reported++;
      $display("[%0t] ERROR %s", $time, what);
    end
  endtask

  task automatic check_result(int index, string source, vfp_result_t result);
    part_vector_t v;
    v = vectors[index];
    if (result.valid !== 1'b1) begin
      failed_per[v.index][v.sew]++;
      report_error($sformatf("%s: no result for %s", source, describe(v)));
    end else if (result.write !== v.write || (v.write && (result.data !== v.data || result.flags !== v.flags))) begin
      failed_per[v.index][v.sew]++;
      report_error($sformatf("%s: %s expected write %0d %h flags %b seen write %0d %h flags %b", source,
                             describe(v), v.write, v.data, v.flags, result.write, result.data,
                             result.flags));
    end
  endtask

  // Vector and name files
  task automatic read_vectors(string path, string name_path);
    int fd;
    int count;
    part_vector_t v;
    fd = $fopen(name_path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open name file %s", name_path);
      $display("TEST FAILED");
      $fatal(1);
    end
    name_count = 0;
    while (!$feof(fd) && name_count < MAX_NAMES) begin
      string line;
      if ($fgets(line, fd) == 0) break;
      if (line.len() > 1) begin
        names[name_count] = line.substr(0, line.len() - 2);
        name_count++;
      end
    end
    $fclose(fd);

    fd = $fopen(path, "r");
    if (fd == 0) begin
      $display("ERROR cannot open vector file %s", path);
      $display("TEST FAILED");
      $fatal(1);
    end
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h %h\n", v.index, v.funct6,
                      v.funct3, v.vs1_field, v.vm, v.sew, v.part, v.half, v.frm, v.vs2, v.vs1, v.scalar,
                      v.old, v.mask, v.body, v.write, v.data, v.flags);
      if (count == 18) vectors.push_back(v);
      else if (count > 0) begin
        $display("ERROR malformed vector line after %0d vectors", vectors.size());
        error_count++;
        break;
      end else break;
    end
    $fclose(fd);
    $display("read %0d parts of %0d instructions from %s", vectors.size(), name_count, path);

    // Every instruction of the list must decode to a lane operation
    foreach (vectors[i]) begin
      if (!decode(vectors[i]).valid) begin
        report_error($sformatf("%s does not decode", names[vectors[i].index]));
      end
    end
  endtask

  // Every OPFVV and OPFVF encoding: lane operation or not, divider or not
  task automatic check_decode(string path);
    int fd;
    int count;
    int checked;
    logic [5:0] funct6;
    logic [2:0] funct3;
    logic [4:0] vs1_field;
    logic vm;
    logic valid;
    logic divide;
    vfp_uop_t uop;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      report_error($sformatf("cannot open decode file %s", path));
      return;
    end
    checked = 0;
    while (!$feof(fd)) begin
      count = $fscanf(fd, "%h %h %h %h %h %h\n", funct6, funct3, vs1_field, vm, valid, divide);
      if (count != 6) break;
      uop = vfp_decode(funct6, funct3, vs1_field, vm);
      if (uop.valid !== valid || (valid && (uop.divide !== divide || uop.masked !== ~vm))) begin
        report_error($sformatf("decode of funct6 %b funct3 %b vs1 %b vm %b: valid %b divide %b masked %b",
                               funct6, funct3, vs1_field, vm, uop.valid, uop.divide, uop.masked));
      end
      checked++;
    end
    $fclose(fd);
    $display("decode checked on %0d encodings", checked);
  endtask

  // Source of new work: retried parts first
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
    return !fp_vpu_divide_busy;
  endfunction

  function automatic stage_t empty_bundle();
    stage_t bundle;
    bundle.valid = 1'b0;
    bundle.vector[0] = -1;
    bundle.vector[1] = -1;
    bundle.operands_ready = 1'b0;
    bundle.divide = 1'b0;
    bundle.divide_started = 1'b0;
    bundle.divide_start_cycle = 0;
    return bundle;
  endfunction

  // Divide parts go to V0 only; anything else to either pipe
  function automatic stage_t new_bundle();
    stage_t bundle;
    bundle = empty_bundle();
    bundle.valid = 1'b1;
    bundle.operands_ready = !chance(wait_permille);
    for (int slot = 0; slot < SLOTS; slot++) begin
      int index;
      if (!have_work() || chance(150)) continue;
      index = peek_work();
      if (is_divide(index)) begin
        if (slot != 0) break;
        bundle.divide = 1'b1;
      end
      take_work();
      bundle.vector[slot] = index;
    end
    return bundle;
  endfunction

  function automatic void requeue(stage_t bundle);
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (bundle.vector[slot] >= 0) retry.push_back(bundle.vector[slot]);
    end
  endfunction

  // Request of the bundle in E4; fields are random where no part is present
  function automatic void drive_e4();
    for (int slot = 0; slot < SLOTS; slot++) begin
      vfp_req_t request;
      request = '0;
      request.uop = vfp_uop_t'($urandom);
      request.vs2 = {$urandom, $urandom, $urandom, $urandom};
      request.vs1 = {$urandom, $urandom, $urandom, $urandom};
      request.old = {$urandom, $urandom, $urandom, $urandom};
      request.scalar = {$urandom, $urandom};
      request.uop.divide = 1'b0;
      if (stage[ST_E4].valid && stage[ST_E4].vector[slot] >= 0) begin
        part_vector_t v;
        v = vectors[stage[ST_E4].vector[slot]];
        request.uop = decode(v);
        request.sew = vfp_sew_e'(v.sew);
        request.part = v.part;
        request.half = v.half;
        request.frm = v.frm;
        request.mask = v.mask;
        request.body = v.body;
        if (stage[ST_E4].operands_ready) begin
          request.valid = 1'b1;
          request.vs2 = v.vs2;
          request.vs1 = v.vs1;
          request.scalar = v.scalar;
          request.old = v.old;
        end
      end
      vpu_fp_e4[slot] = request;
    end
  endfunction

  // Pipe results of this cycle, from the pipes' W registers
  task automatic check_pipes();
    for (int slot = 0; slot < SLOTS; slot++) begin
      int index;
      index = stage[ST_W].valid ? stage[ST_W].vector[slot] : -1;
      if (fp_vpu_w[slot].valid === 1'bx) begin
        report_error($sformatf("fp_vpu_w[%0d].valid unknown", slot));
      end else if (index >= 0 && !is_divide(index)) begin
        check_result(index, $sformatf("fp_vpu_w[%0d]", slot), fp_vpu_w[slot]);
      end else if (fp_vpu_w[slot].valid === 1'b1) begin
        report_error($sformatf("fp_vpu_w[%0d] valid with no FP part in W", slot));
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

    // W waits for its divide, and now and then for commit
    if (stage[ST_W].valid && stage[ST_W].divide && !(fp_vpu_divide.valid === 1'b1)) stall[ST_W] = 1'b1;
    if (chance(hold_permille)) stall[ST_W] = 1'b1;

    // E4: operands still missing, or a divide while the divider is busy
    if (stage[ST_E4].valid && !stage[ST_E4].operands_ready) stall[ST_E4] = 1'b1;
    if (stage[ST_E4].valid && stage[ST_E4].divide && fp_vpu_divide_busy) stall[ST_E4] = 1'b1;

    if (chance(hold_permille)) stall[ST_E2] = 1'b1;
    if (chance(hold_permille / 2)) stall[ST_E5] = 1'b1;
    if (chance(hold_permille / 2)) stall[ST_E4] = 1'b1;
    if (chance(hold_permille / 2)) stall[ST_IS] = 1'b1;

    // Thermometer from IS upwards
    hold = '0;
    hold[NUM_STAGES-1] = stall[NUM_STAGES-1];
    for (int s = NUM_STAGES - 2; s >= 0; s--) hold[s] = stall[s] | hold[s+1];

    issue_pipe.hold = hold;
    if (|hold) hold_count++;
  endtask

  // Divide result: checked as its bundle leaves W
  task automatic check_divide(bit [NUM_STAGES-1:0] hold, bit [NUM_STAGES-1:0] kill);
    if (fp_vpu_divide.valid === 1'bx || fp_vpu_divide_busy === 1'bx) begin
      report_error("divide valid or busy unknown");
    end
    if (stage[ST_W].valid && stage[ST_W].divide && !hold[ST_W] && !kill[ST_W]) begin
      int index;
      int elements;
      bit sew64;
      index = stage[ST_W].vector[0];
      check_result(index, "fp_vpu_divide", fp_vpu_divide);
      sew64 = vectors[index].sew == 2'(VFP_SEW64);
      elements = 0;
      for (int j = 0; j < (sew64 ? 2 : 4); j++) begin
        if (vectors[index].body[j] && (vectors[index].vm || vectors[index].mask[j])) elements++;
      end
      if (elements > 0 && stage[ST_W].divide_started) begin
        int cycles;
        cycles = int'(cycle_count) - stage[ST_W].divide_start_cycle;
        divide_parts[sew64]++;
        divide_elements[sew64] += elements;
        divide_cycles[sew64] += cycles;
        if ((cycles + elements - 1) / elements > divide_worst[sew64]) divide_worst[sew64] = (cycles + elements - 1) / elements;
      end
    end
  endtask

  // Advance the model at the clock edge with the rules of the stage control
  task automatic advance(bit [NUM_STAGES-1:0] hold, bit [NUM_STAGES-1:0] kill, bit allow_new);
    stage_t next[NUM_STAGES];
    for (int s = NUM_STAGES - 1; s >= 0; s--) begin
      if (kill[s] && stage[s].valid) begin
        if (stage[s].divide_started && divide_busy_sampled) divide_abort_count++;
        requeue(stage[s]);
      end
    end

    if (stage[ST_E4].valid && !hold[ST_E4] && !kill[ST_E4] && stage[ST_E4].divide) begin
      stage[ST_E4].divide_started = 1'b1;
      stage[ST_E4].divide_start_cycle = int'(cycle_count);
    end

    // Bundles leaving W are complete
    if (stage[ST_W].valid && !hold[ST_W] && !kill[ST_W]) begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        int index;
        index = stage[ST_W].vector[slot];
        if (index >= 0) begin
          checked_count++;
          checked_per[vectors[index].index][vectors[index].sew]++;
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
    stage = next;
  endtask

  task automatic clear_model();
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (stage[s].valid) requeue(stage[s]);
      stage[s] = empty_bundle();
    end
  endtask

  // Main loop: inputs driven in the middle of each cycle, outputs checked once
  // they have settled
  initial begin
    string path;
    string name_path;
    string decode_path;
    bit [NUM_STAGES-1:0] hold;
    bit [NUM_STAGES-1:0] kill;
    bit allow_new;
    bit reset_done;

    if (!$value$plusargs("vectors=%s", path)) path = "vpu_fp.vec";
    if (!$value$plusargs("names=%s", name_path)) name_path = "vpu_fp.names";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("hold=%d", hold_permille)) hold_permille = 60;
    if (!$value$plusargs("kill=%d", kill_permille)) kill_permille = 4;
    if (!$value$plusargs("bubble=%d", bubble_permille)) bubble_permille = 100;
    if (!$value$plusargs("wait=%d", wait_permille)) wait_permille = 200;
    read_vectors(path, name_path);
    if ($value$plusargs("decode=%s", decode_path)) check_decode(decode_path);
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 1000 + $urandom_range(vectors.size() / 4);

    issue_pipe = '0;
    vpu_fp_e4 = '0;
    clear_model();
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
        vpu_fp_e4 = '0;
        repeat (3) begin
          @(negedge clk);
          if (fp_vpu_w[0].valid !== 1'b0 || fp_vpu_w[1].valid !== 1'b0 || fp_vpu_divide.valid !== 1'b0
              || fp_vpu_divide_busy !== 1'b0) begin
            report_error("outputs not idle in reset");
          end
        end
        rst_n = 1'b1;
        $display("[%0t] reset in mid-traffic at cycle %0d", $time, cycle_count);
        continue;
      end

      drive_stages(kill);
      #1;
      drive_hold(hold);
      drive_e4();
      #1;
      check_pipes();
      check_divide(hold, kill);
      divide_busy_sampled = fp_vpu_divide_busy === 1'b1;

      if (!have_work() && pipeline_empty()) break;
      allow_new = have_work() && !chance(bubble_permille);

      if (trace) begin
        $display("[%0t] valid %b hold %b kill %b e4 %b/%b e7 %b %b divide %b busy %b", $time, issue_pipe.valid,
                 hold, kill, vpu_fp_e4[0].valid, vpu_fp_e4[1].valid, fp_vpu_w[0].valid, fp_vpu_w[1].valid,
                 fp_vpu_divide.valid, fp_vpu_divide_busy);
      end

      @(posedge clk);
      #1;
      advance(hold, kill, allow_new);

      if (|issue_pipe.valid || fp_vpu_divide_busy) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > TIMEOUT_IDLE) begin
        report_error("no progress: work left but the pipe stays empty");
        break;
      end
      if (cycle_count > 200 * vectors.size() + 100000) begin
        report_error("time-out");
        break;
      end
    end

    // Summary
    $display("cycles %0d, parts %0d, checked %0d, cycles with a hold %0d, kills %0d, divide parts killed %0d",
             cycle_count, vectors.size(), checked_count, hold_count, kill_count, divide_abort_count);
    for (int sew = 0; sew < 2; sew++) begin
      if (divide_parts[sew] != 0) begin
        $display("divide SEW %0d: %0d parts, %0d active elements, %0d cycles from E4, worst %0d cycles per element",
                 sew ? 64 : 32, divide_parts[sew], divide_elements[sew], divide_cycles[sew], divide_worst[sew]);
      end
    end
    $display("  instruction          checked at SEW 32 / 64 / 16    wrong at SEW 32 / 64 / 16");
    for (int i = 0; i < int'(name_count); i++) begin
      string padded;
      padded = names[i];
      while (padded.len() < 20) padded = {padded, " "};
      $display("  %s %7d %7d %7d  %5d %5d %5d", padded, checked_per[i][0], checked_per[i][1], checked_per[i][2],
               failed_per[i][0], failed_per[i][1], failed_per[i][2]);
    end
    if (checked_count != vectors.size()) begin
      report_error($sformatf("%0d of %0d parts completed", checked_count, vectors.size()));
    end
    $display("errors %0d", error_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
