// Unit testbench of the vector integer lanes against results of the reference simulator
module lod_vpu_int_tb;
  import lod_pkg::*;
  import lod_vpu_pkg::*;

  localparam int unsigned NUM_PIPES = 2;
  localparam int unsigned GROUP = 8;
  localparam int unsigned TIMEOUT_IDLE = 3000;
  localparam int unsigned MAX_REPORTS = 40;

  typedef struct {
    int unsigned  destination;
    int unsigned  vs2;
    int unsigned  vs1;
    int unsigned  number;
    int unsigned  section;
    logic [15:0]  mask;
    logic [15:0]  body;
    bit           chained;
  } part_t;

  typedef struct {
    int unsigned      index;
    logic [31:0]      word;
    int unsigned      sew;
    int unsigned      vl;
    int unsigned      vxrm;
    logic [63:0]      scalar;
    bit               vxsat;
    string            name;
    logic [127:0]     v0;
    logic [127:0]     old[GROUP];
    logic [127:0]     vs2[GROUP];
    logic [127:0]     vs1[GROUP];
    logic [127:0]     expected[GROUP];
    part_t            parts[$];
  } case_t;

  // One bundle in the pipeline model: a part index per pipe, or -1
  typedef struct {
    bit            valid;
    int            part[NUM_PIPES];
    bit            captured[NUM_PIPES];
    logic          write[NUM_PIPES];
    logic [127:0]  data[NUM_PIPES];
    logic          vxsat[NUM_PIPES];
    bit            divide;
    bit            divide_done;
  } stage_t;

  logic clk;
  logic rst_n;

  pipe_ctrl_t                       issue_pipe;
  vpu_int_req_t [NUM_PIPES-1:0]     vpu_lane_req_e4;
  vpu_int_result_t [NUM_PIPES-1:0]  lane_vpu_result_e7;
  vpu_int_result_t [NUM_PIPES-1:0]  lane_vpu_divide;
  logic [NUM_PIPES-1:0]             lane_vpu_divide_busy;

  lod_vpu_int_pipe #(
    .HAS_MULTIPLY (1'b1)
  ) u_v0 (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_pipe           (issue_pipe),
    .vpu_lane_req_e4      (vpu_lane_req_e4[0]),
    .lane_vpu_result_e7   (lane_vpu_result_e7[0]),
    .lane_vpu_divide      (lane_vpu_divide[0]),
    .lane_vpu_divide_busy (lane_vpu_divide_busy[0])
  );

  lod_vpu_int_pipe #(
    .HAS_MULTIPLY (1'b0)
  ) u_v1 (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_pipe           (issue_pipe),
    .vpu_lane_req_e4      (vpu_lane_req_e4[1]),
    .lane_vpu_result_e7   (lane_vpu_result_e7[1]),
    .lane_vpu_divide      (lane_vpu_divide[1]),
    .lane_vpu_divide_busy (lane_vpu_divide_busy[1])
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Test state
  case_t        cases[$];
  case_t        current;
  logic [127:0] group[GROUP];
  bit           done_part[$];
  int           pending[$];
  bit           case_vxsat;
  int unsigned  error_count;
  int unsigned  reported;
  int unsigned  checked_count;
  int unsigned  failed_count;
  int unsigned  part_count;
  int unsigned  kill_count;
  int unsigned  hold_count;
  int unsigned  cycle_count;
  int unsigned  idle_cycles;
  int unsigned  divide_parts;
  bit           divide_in_flight;
  int unsigned  divide_start;
  int unsigned  divide_cycles;
  bit           trace;
  int unsigned  checked_by_name[string];
  int unsigned  failed_by_name[string];

  stage_t       stage[NUM_STAGES];

  // Knobs
  int unsigned  hold_permille;
  int unsigned  kill_permille;
  int unsigned  bubble_permille;
  int unsigned  pair_permille;
  int unsigned  reset_at;

  function automatic bit chance(int unsigned permille);
    return $urandom_range(999) < permille;
  endfunction

  function automatic vpu_int_ctrl_t decode(logic [31:0] word);
    return vpu_int_decode(word[31:26], word[14:12], word[19:15], word[25]);
  endfunction

  function automatic string mnemonic(string name);
    int cut;
    cut = name.len();
    for (int i = 0; i < name.len(); i++) begin
      if (name[i] == "_") begin
        cut = i;
        break;
      end
    end
    return name.substr(0, cut - 1);
  endfunction

  task automatic report_error(string what);
    error_count++;
    if (reported < MAX_REPORTS) begin
      reported++;
      $display("[%0t] ERROR %s", $time, what);
    end
  endtask

  // Vector file
  task automatic read_cases(string path);
    int fd;
    int count;
    int total;
    fd = $fopen(path, "r");
    if (fd == 0) $fatal(1, "cannot open %s", path);
    count = $fscanf(fd, "%d\n", total);
    for (int c = 0; c < total; c++) begin
      case_t item;
      int    parts;
      count = $fscanf(fd, "%d %h %d %d %d %h %d %d %s\n", item.index, item.word, item.sew, item.vl,
                      item.vxrm, item.scalar, item.vxsat, parts, item.name);
      if (count != 9) $fatal(1, "%s: bad case header at case %0d", path, c);
      count = $fscanf(fd, "%h\n", item.v0);
      for (int r = 0; r < GROUP; r++) count = $fscanf(fd, "%h\n", item.old[r]);
      for (int r = 0; r < GROUP; r++) count = $fscanf(fd, "%h\n", item.vs2[r]);
      for (int r = 0; r < GROUP; r++) count = $fscanf(fd, "%h\n", item.vs1[r]);
      for (int r = 0; r < GROUP; r++) count = $fscanf(fd, "%h\n", item.expected[r]);
      for (int p = 0; p < parts; p++) begin
        part_t part;
        int    chained;
        count = $fscanf(fd, "%d %d %d %d %d %h %h %d\n", part.destination, part.vs2, part.vs1,
                        part.number, part.section, part.mask, part.body, chained);
        if (count != 8) $fatal(1, "%s: bad part line in case %0d", path, c);
        part.chained = chained != 0;
        item.parts.push_back(part);
      end
      cases.push_back(item);
    end
    $fclose(fd);
  endtask

  function automatic stage_t empty_bundle();
    stage_t bundle;
    bundle.valid = 1'b0;
    for (int p = 0; p < NUM_PIPES; p++) begin
      bundle.part[p] = -1;
      bundle.captured[p] = 1'b0;
      bundle.write[p] = 1'b0;
      bundle.data[p] = '0;
      bundle.vxsat[p] = 1'b0;
    end
    bundle.divide = 1'b0;
    bundle.divide_done = 1'b0;
    return bundle;
  endfunction

  function automatic bit in_flight(int part);
    for (int s = 0; s < NUM_STAGES; s++) begin
      for (int p = 0; p < NUM_PIPES; p++) begin
        if (stage[s].valid && stage[s].part[p] == part) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // A chained part waits until every part before it has completed
  function automatic bit ready(int part);
    if (!current.parts[part].chained) return 1'b1;
    for (int p = 0; p < part; p++) begin
      if (!done_part[p]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic stage_t new_bundle();
    stage_t        bundle;
    vpu_int_ctrl_t ctrl;
    int            first;
    bundle = empty_bundle();
    if (pending.size() == 0 || !ready(pending[0])) return bundle;
    ctrl = decode(current.word);
    if (ctrl.divide && divide_in_flight) return bundle;

    first = pending.pop_front();
    bundle.valid = 1'b1;
    bundle.divide = ctrl.divide;
    if (ctrl.needs_v0 || $urandom_range(1) == 0) begin
      bundle.part[0] = first;
      if (!ctrl.needs_v0 && pending.size() != 0 && !current.parts[pending[0]].chained &&
          chance(pair_permille)) begin
        bundle.part[1] = pending.pop_front();
      end
    end else begin
      bundle.part[1] = first;
      if (pending.size() != 0 && !current.parts[pending[0]].chained && chance(pair_permille)) begin
        bundle.part[0] = pending.pop_front();
      end
    end
    return bundle;
  endfunction

  // Killed parts go back to the queue, in part order
  task automatic requeue(stage_t bundle);
    for (int p = 0; p < NUM_PIPES; p++) begin
      if (bundle.part[p] >= 0) pending.push_back(bundle.part[p]);
    end
    pending.sort();
  endtask

  function automatic vpu_int_req_t make_request(int part_index);
    vpu_int_req_t request;
    part_t        part;
    part = current.parts[part_index];
    request.valid = 1'b1;
    request.ctrl = decode(current.word);
    request.sew = sew_e'($clog2(current.sew / 8));
    request.part = PART_W'(part.number);
    request.section = SECTION_W'(part.section);
    request.vs2 = current.vs2[part.vs2];
    request.vs1 = current.vs1[part.vs1];
    request.scalar = current.scalar;
    request.immediate = current.word[19:15];
    request.old = group[part.destination];
    request.mask = part.mask;
    request.body = part.body;
    request.vxrm = vxrm_e'(current.vxrm);
    return request;
  endfunction

  task automatic drive_e4();
    for (int p = 0; p < NUM_PIPES; p++) begin
      vpu_int_req_t request;
      logic [$bits(vpu_int_req_t)-1:0] noise;
      for (int i = 0; i < $bits(noise); i += 32) noise = {noise[$bits(noise)-33:0], $urandom};
      request = vpu_int_req_t'(noise);
      request.valid = 1'b0;
      if (stage[ST_E4].valid && stage[ST_E4].part[p] >= 0) begin
        request = make_request(stage[ST_E4].part[p]);
      end
      vpu_lane_req_e4[p] = request;
    end
  endtask

  // Kills: a mispredict that clears IS to E4, or a flush of every stage
  task automatic drive_stages(output bit [NUM_STAGES-1:0] kill);
    kill = '0;
    if (chance(kill_permille)) begin
      if ($urandom_range(1)) kill = NUM_STAGES'(9'b000011111);
      else kill = '1;
    end
    issue_pipe.kill = kill;
    for (int s = 0; s < NUM_STAGES; s++) begin
      issue_pipe.valid[s] = s < ST_E4 ? 1'($urandom_range(1)) : stage[s].valid;
      issue_pipe.region[s] = REGION_W'(s);
    end
    if (|kill) kill_count++;
  endtask

  task automatic drive_hold(output bit [NUM_STAGES-1:0] hold);
    bit [NUM_STAGES-1:0] stall;
    stall = '0;
    if (stage[ST_W].valid && stage[ST_W].divide && !stage[ST_W].divide_done) stall[ST_W] = 1'b1;
    for (int s = ST_E4; s < NUM_STAGES; s++) begin
      if (chance(hold_permille / 2)) stall[s] = 1'b1;
    end
    if (chance(hold_permille)) stall[ST_E3] = 1'b1;
    hold = '0;
    hold[NUM_STAGES-1] = stall[NUM_STAGES-1];
    for (int s = NUM_STAGES - 2; s >= 0; s--) hold[s] = stall[s] | hold[s+1];
    issue_pipe.hold = hold;
    if (|hold) hold_count++;
  endtask

  task automatic check_divide();
    if (lane_vpu_divide[0].valid === 1'bx || lane_vpu_divide_busy[0] === 1'bx) begin
      report_error("divide valid or busy unknown");
    end else if (lane_vpu_divide[0].valid) begin
      bit found;
      found = 1'b0;
      for (int s = ST_E5; s < NUM_STAGES; s++) begin
        if (stage[s].valid && stage[s].divide && !stage[s].divide_done) begin
          stage[s].divide_done = 1'b1;
          stage[s].captured[0] = 1'b1;
          stage[s].write[0] = lane_vpu_divide[0].write;
          stage[s].data[0] = lane_vpu_divide[0].data;
          stage[s].vxsat[0] = lane_vpu_divide[0].vxsat;
          found = 1'b1;
        end
      end
      if (!found) report_error("divide result with no divide outstanding");
      if (cycle_count - divide_start != divide_cycles) begin
        report_error($sformatf("divide part of %s took %0d cycles, expected %0d", current.name,
                               cycle_count - divide_start, divide_cycles));
      end
      divide_in_flight = 1'b0;
    end
    if (lane_vpu_divide[1].valid !== 1'b0 || lane_vpu_divide_busy[1] !== 1'b0) begin
      report_error("pipe V1 reports a divide");
    end
  endtask

  // E7 results are taken as the bundle leaves E7
  task automatic check_pipes(bit [NUM_STAGES-1:0] hold, bit [NUM_STAGES-1:0] kill);
    for (int p = 0; p < NUM_PIPES; p++) begin
      int part;
      bit expect_valid;
      part = stage[ST_E7].valid ? stage[ST_E7].part[p] : -1;
      expect_valid = part >= 0 && !stage[ST_E7].divide;
      if (lane_vpu_result_e7[p].valid !== expect_valid) begin
        report_error($sformatf("pipe V%0d: result valid %b in E7, expected %b (%s)", p,
                               lane_vpu_result_e7[p].valid, expect_valid, current.name));
      end else if (expect_valid && !hold[ST_E7] && !kill[ST_E7]) begin
        stage[ST_E7].captured[p] = 1'b1;
        stage[ST_E7].write[p] = lane_vpu_result_e7[p].write;
        stage[ST_E7].data[p] = lane_vpu_result_e7[p].data;
        stage[ST_E7].vxsat[p] = lane_vpu_result_e7[p].vxsat;
      end
    end
  endtask

  // A bundle leaving W completes its parts
  task automatic complete(stage_t bundle);
    for (int p = 0; p < NUM_PIPES; p++) begin
      int part;
      part = bundle.part[p];
      if (part >= 0) begin
        if (!bundle.captured[p]) begin
          report_error($sformatf("part %0d of %s left W with no result", part, current.name));
        end
        if (bundle.write[p] !== (current.parts[part].body != '0)) begin
          report_error($sformatf("part %0d of %s: write %b with body %h", part, current.name,
                                 bundle.write[p], current.parts[part].body));
        end
        if (bundle.write[p]) group[current.parts[part].destination] = bundle.data[p];
        if (bundle.vxsat[p]) case_vxsat = 1'b1;
        done_part[part] = 1'b1;
        part_count++;
      end
    end
  endtask

  task automatic advance(bit [NUM_STAGES-1:0] hold, bit [NUM_STAGES-1:0] kill, bit allow_new);
    stage_t next[NUM_STAGES];
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (kill[s] && stage[s].valid) begin
        requeue(stage[s]);
        if (stage[s].divide && !stage[s].divide_done && s > ST_E4) divide_in_flight = 1'b0;
      end
    end

    if (stage[ST_E4].valid && !hold[ST_E4] && !kill[ST_E4] && stage[ST_E4].divide) begin
      divide_in_flight = 1'b1;
      divide_parts++;
      divide_start = cycle_count;
      divide_cycles = expected_divide_cycles(current.parts[stage[ST_E4].part[0]]);
    end
    if (stage[ST_W].valid && !hold[ST_W] && !kill[ST_W]) complete(stage[ST_W]);

    for (int s = ST_E4; s < NUM_STAGES; s++) begin
      if (hold[s]) begin
        next[s] = kill[s] ? empty_bundle() : stage[s];
      end else if (s == ST_E4) begin
        next[s] = allow_new ? new_bundle() : empty_bundle();
      end else if (!stage[s-1].valid || hold[s-1] || kill[s-1]) begin
        next[s] = empty_bundle();
      end else begin
        next[s] = stage[s-1];
      end
    end
    for (int s = ST_E4; s < NUM_STAGES; s++) stage[s] = next[s];
  endtask

  // SEW + 3 cycles per active element, one per inactive element, one for the result
  function automatic int unsigned expected_divide_cycles(part_t part);
    vpu_int_ctrl_t ctrl;
    int unsigned   cycles;
    ctrl = decode(current.word);
    cycles = 1;
    for (int e = 0; e < 128 / current.sew; e++) begin
      if (part.body[e] && (!ctrl.masked || part.mask[e])) cycles += current.sew + 3;
      else cycles += 1;
    end
    return cycles;
  endfunction

  function automatic bit pipeline_empty();
    for (int s = ST_E4; s < NUM_STAGES; s++) begin
      if (stage[s].valid) return 1'b0;
    end
    return !divide_in_flight;
  endfunction

  task automatic start_case(int index);
    current = cases[index];
    for (int r = 0; r < GROUP; r++) group[r] = current.old[r];
    done_part.delete();
    pending.delete();
    foreach (current.parts[p]) begin
      done_part.push_back(1'b0);
      pending.push_back(p);
    end
    case_vxsat = 1'b0;
  endtask

  task automatic finish_case();
    string name;
    bit    wrong;
    name = $sformatf("%s_e%0d", mnemonic(current.name), current.sew);
    wrong = 1'b0;
    for (int r = 0; r < GROUP; r++) begin
      if (group[r] !== current.expected[r]) begin
        wrong = 1'b1;
        report_error($sformatf("case %0d %s vl=%0d vxrm=%0d: v%0d = %h, expected %h (old %h)",
                               current.index, current.name, current.vl, current.vxrm, 8 + r,
                               group[r], current.expected[r], current.old[r]));
      end
    end
    if (case_vxsat != current.vxsat) begin
      wrong = 1'b1;
      report_error($sformatf("case %0d %s vl=%0d: vxsat %b, expected %b", current.index,
                             current.name, current.vl, case_vxsat, current.vxsat));
    end
    checked_count++;
    checked_by_name[name]++;
    if (wrong) begin
      failed_count++;
      failed_by_name[name]++;
    end
  endtask

  // Reserved and foreign encodings that no Spike case reaches
  task automatic check_decode_rules();
    typedef struct {
      logic [5:0] funct6;
      logic [2:0] funct3;
      logic [4:0] vs1;
      logic       vm;
      bit         legal;
      string      name;
    } rule_t;
    rule_t rules[$];
    rules.push_back('{6'b010000, OPIVV, 5'd0, 1'b1, 1'b0, "vadc with vm = 1"});
    rules.push_back('{6'b010010, OPIVI, 5'd0, 1'b0, 1'b0, "vsbc.vim"});
    rules.push_back('{6'b000010, OPIVI, 5'd0, 1'b1, 1'b0, "vsub.vi"});
    rules.push_back('{6'b000011, OPIVV, 5'd0, 1'b1, 1'b0, "vrsub.vv"});
    rules.push_back('{6'b011111, OPIVV, 5'd0, 1'b1, 1'b0, "vmsgt.vv"});
    rules.push_back('{6'b000100, OPIVI, 5'd0, 1'b1, 1'b0, "vminu.vi"});
    rules.push_back('{6'b100111, OPIVI, 5'd0, 1'b1, 1'b0, "vmv<nr>r.v"});
    rules.push_back('{6'b001100, OPIVV, 5'd0, 1'b1, 1'b0, "vrgather.vv"});
    rules.push_back('{6'b010010, OPMVV, 5'd0, 1'b1, 1'b0, "VXUNARY0 vs1 = 0"});
    rules.push_back('{6'b010010, OPMVV, 5'd1, 1'b1, 1'b0, "VXUNARY0 vs1 = 1"});
    rules.push_back('{6'b010010, OPMVX, 5'd6, 1'b1, 1'b0, "vzext from a scalar"});
    rules.push_back('{6'b111110, OPMVV, 5'd0, 1'b1, 1'b0, "vwmaccus.vv"});
    rules.push_back('{6'b000000, 3'b001, 5'd0, 1'b1, 1'b0, "OPFVV"});
    rules.push_back('{6'b000000, 3'b111, 5'd0, 1'b1, 1'b0, "OPCFG"});
    rules.push_back('{6'b010111, OPIVV, 5'd3, 1'b1, 1'b1, "vmv.v.v"});
    foreach (rules[r]) begin
      vpu_int_ctrl_t ctrl;
      ctrl = vpu_int_decode(rules[r].funct6, rules[r].funct3, rules[r].vs1, rules[r].vm);
      if (ctrl.legal !== rules[r].legal) begin
        report_error($sformatf("decode of %s: legal %b, expected %b", rules[r].name, ctrl.legal,
                               rules[r].legal));
      end
    end
  endtask

  initial begin
    string path;
    bit [NUM_STAGES-1:0] hold;
    bit [NUM_STAGES-1:0] kill;
    int next_case;
    bit active;

    if (!$value$plusargs("vectors=%s", path)) path = "vpu_int.vec";
    trace = $test$plusargs("trace");
    if (!$value$plusargs("hold=%d", hold_permille)) hold_permille = 120;
    if (!$value$plusargs("kill=%d", kill_permille)) kill_permille = 15;
    if (!$value$plusargs("bubble=%d", bubble_permille)) bubble_permille = 150;
    if (!$value$plusargs("pair=%d", pair_permille)) pair_permille = 600;
    read_cases(path);
    check_decode_rules();
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 2000 + $urandom_range(10 * cases.size());
    $display("%0d cases from %s", cases.size(), path);

    issue_pipe = '0;
    vpu_lane_req_e4 = '0;
    for (int s = 0; s < NUM_STAGES; s++) stage[s] = empty_bundle();
    divide_in_flight = 1'b0;
    next_case = 0;
    active = 1'b0;

    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    forever begin
      bit allow_new;
      @(negedge clk);
      cycle_count++;

      // Reset in mid-traffic: parts in flight are lost and issued again, and
      // the next bundle enters E4 in the first cycle after the reset
      if (cycle_count == reset_at) begin
        rst_n = 1'b0;
        for (int s = 0; s < NUM_STAGES; s++) begin
          if (stage[s].valid) requeue(stage[s]);
          stage[s] = empty_bundle();
        end
        divide_in_flight = 1'b0;
        issue_pipe = '0;
        vpu_lane_req_e4 = '0;
        repeat (3) begin
          @(negedge clk);
          for (int p = 0; p < NUM_PIPES; p++) begin
            if (lane_vpu_result_e7[p].valid !== 1'b0 || lane_vpu_divide[p].valid !== 1'b0 ||
                lane_vpu_divide_busy[p] !== 1'b0) begin
              report_error($sformatf("pipe V%0d outputs not idle in reset", p));
            end
          end
        end
        rst_n = 1'b1;
        $display("[%0t] reset in mid-traffic at cycle %0d, case %0d", $time, cycle_count,
                 current.index);
        continue;
      end

      if (!active) begin
        if (next_case == cases.size()) break;
        start_case(next_case);
        next_case++;
        active = 1'b1;
      end

      drive_stages(kill);
      #1;
      check_divide();
      drive_hold(hold);
      drive_e4();
      #1;
      check_pipes(hold, kill);

      allow_new = !chance(bubble_permille);
      if (trace) begin
        $display("[%0t] case %0d valid %b hold %b kill %b e4 %b/%b e7 %b/%b div %b busy %b",
                 $time, current.index, issue_pipe.valid, hold, kill, vpu_lane_req_e4[0].valid,
                 vpu_lane_req_e4[1].valid, lane_vpu_result_e7[0].valid,
                 lane_vpu_result_e7[1].valid, lane_vpu_divide[0].valid, lane_vpu_divide_busy[0]);
      end

      @(posedge clk);
      #1;
      advance(hold, kill, allow_new);

      if (pending.size() == 0 && pipeline_empty()) begin
        finish_case();
        active = 1'b0;
      end

      if (|issue_pipe.valid[NUM_STAGES-1:ST_E4] || divide_in_flight) idle_cycles = 0;
      else idle_cycles++;
      if (idle_cycles > TIMEOUT_IDLE) begin
        report_error($sformatf("no progress in case %0d %s", current.index, current.name));
        break;
      end
    end

    // Summary
    $display("cycles %0d, cases %0d, checked %0d, parts %0d, divide parts %0d, holds %0d, kills %0d",
             cycle_count, cases.size(), checked_count, part_count, divide_parts, hold_count,
             kill_count);
    foreach (checked_by_name[name]) begin
      $display("  %s checked %0d wrong %0d", name, checked_by_name[name],
               failed_by_name.exists(name) ? failed_by_name[name] : 0);
    end
    if (checked_count != cases.size()) begin
      report_error($sformatf("%0d of %0d cases completed", checked_count, cases.size()));
    end
    $display("errors %0d, wrong cases %0d", error_count, failed_count);
    if (error_count == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
