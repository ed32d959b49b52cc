// Unit testbench of the guest decoder's vector front
//
// Each case of the vector file is one V instruction with its vtype, vstart,
// VS and FS state and frm. Legality comes from the reference simulator and the
// bundles of a legal instruction from the Python cracking model. The driver
// offers the cases back to back, and the monitor takes the bundles under
// random backpressure. A flush every few hundred cycles, and one reset in
// mid-traffic, drop the case in flight.
module lod_gdec_vector_tb;
  import lod_pkg::*;
  import lod_gdec_vector_pkg::*;

  localparam int unsigned MAX_CASES = 20000;
  localparam int unsigned MAX_BUNDLES = 64;

  typedef struct {
    logic [31:0]          instr;
    logic [63:0]          vtype;
    int                   vstart;
    logic                 vs_off;
    logic                 fs_off;
    logic [2:0]           frm;
    logic                 illegal;
    int                   kind;
    logic                 crack;
    logic                 stop;
    int                   avl;
    logic [63:0]          vtype_after;
    int                   bundle_count;
    int                   first_bundle;
  } case_t;

  typedef struct {
    int  vstart_next;
    int  mid_instruction;
    int  range_last;
    int  defer_commit;
    int  slots;
    int  part[2];
    int  source[2];
    int  rd[2];
    int  rd_type[2];
    int  rs1[2];
    int  rs1_type[2];
    int  rs2[2];
    int  rs2_type[2];
    int  rs3[2];
    int  rs3_type[2];
  } expected_bundle_t;

  logic                 clk;
  logic                 rst_n;
  logic                 flush;
  logic                 instr_valid;
  logic [31:0]          instr;
  vtype_t               vtype;
  logic [VSTART_W-1:0]  vstart;
  logic                 vs_off;
  logic                 fs_off;
  logic [2:0]           frm;
  logic                 instr_vector;
  logic                 instr_ready;
  logic                 vtype_write;
  vtype_t               vtype_new;
  logic                 vstart_clear;
  logic                 decode_stop;
  logic                 bundle_valid;
  logic                 bundle_ready;
  vec_front_bundle_t    bundle;

  case_t                cases[$];
  expected_bundle_t     bundles[$];
  int                   taken[$];
  int                   errors;
  int                   checked_bundles;
  int                   checked_cases;
  int                   illegal_cases;
  int                   cracked_cases;
  int                   next_case;
  int                   reset_case;
  int                   flushed_cases;

  lod_gdec_vector dut (
    .clk(clk),
    .rst_n(rst_n),
    .flush(flush),
    .instr_valid(instr_valid),
    .instr(instr),
    .vtype(vtype),
    .vstart(vstart),
    .vs_off(vs_off),
    .fs_off(fs_off),
    .frm(frm),
    .instr_vector(instr_vector),
    .instr_ready(instr_ready),
    .vtype_write(vtype_write),
    .vtype_new(vtype_new),
    .vstart_clear(vstart_clear),
    .decode_stop(decode_stop),
    .bundle_valid(bundle_valid),
    .bundle_ready(bundle_ready),
    .bundle(bundle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // The decoder's vtype register holds only vill and bits 7:0
  function automatic vtype_t to_vtype(input logic [63:0] value);
    vtype_t result;
    result = vtype_t'({value[63] || (value[62:8] != '0), value[7:0]});
    return result;
  endfunction

  task automatic read_vectors(input string path);
    int file;
    int status;
    string tag;
    case_t item;
    expected_bundle_t expected;
    int vs_off_value;
    int fs_off_value;
    int frm_value;
    int illegal_value;
    int crack_value;
    int stop_value;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    forever begin
      status = $fscanf(file, " %s", tag);
      if (status != 1 || tag == "E") break;
      if (tag == "C") begin
        status = $fscanf(file, " %h %h %d %d %d %d %d %d %d %d %d %h %d", item.instr, item.vtype,
                         item.vstart, vs_off_value, fs_off_value, frm_value, illegal_value, item.kind,
                         crack_value, stop_value, item.avl, item.vtype_after, item.bundle_count);
        if (status != 13) $fatal(1, "bad case line in %s", path);
        item.vs_off = vs_off_value[0];
        item.fs_off = fs_off_value[0];
        item.frm = frm_value[2:0];
        item.illegal = illegal_value[0];
        item.crack = crack_value[0];
        item.stop = stop_value[0];
        item.first_bundle = bundles.size();
        cases.push_back(item);
      end else if (tag == "B") begin
        status = $fscanf(file, " %d %d %d %d %d", expected.vstart_next, expected.mid_instruction,
                         expected.range_last, expected.defer_commit, expected.slots);
        for (int slot = 0; slot < expected.slots; slot++) begin
          status = $fscanf(file, " S %d %d %d %d %d %d %d %d %d %d", expected.part[slot],
                           expected.source[slot], expected.rd[slot],
                           expected.rd_type[slot], expected.rs1[slot], expected.rs1_type[slot],
                           expected.rs2[slot], expected.rs2_type[slot], expected.rs3[slot],
                           expected.rs3_type[slot]);
          if (status != 10) $fatal(1, "bad slot line in %s", path);
        end
        bundles.push_back(expected);
      end else begin
        $fatal(1, "unknown line %s in %s", tag, path);
      end
    end
    $fclose(file);
  endtask

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("ERROR: %s", message);
  endtask

  // Driver: the cases back to back, each held until it is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      instr_valid <= 1'b0;
    end else if (flush) begin
      // The case offered in a flush cycle is not taken, and is offered again
    end else if (next_case < cases.size()) begin
      if (instr_valid && instr_ready && instr_vector) begin
        // Capture outputs of the case taken in this cycle
        case_t item;
        item = cases[next_case];
        if (vtype_write !== (item.kind == 0 && !item.illegal && !item.stop))
          fail($sformatf("case %0d: vtype_write %b", next_case, vtype_write));
        if (vtype_write && vtype_new !== to_vtype(item.vtype_after))
          fail($sformatf("case %0d: vtype_new %h, expected %h", next_case, vtype_new, item.vtype_after));
        if (decode_stop !== (item.stop && !item.illegal))
          fail($sformatf("case %0d: decode_stop %b", next_case, decode_stop));
        if (vstart_clear !== !item.illegal)
          fail($sformatf("case %0d: vstart_clear %b", next_case, vstart_clear));
        taken.push_back(next_case);
        next_case <= next_case + 1;
        if (next_case + 1 < cases.size()) drive(next_case + 1);
        else instr_valid <= 1'b0;
      end else if (!instr_valid) begin
        drive(next_case);
      end
    end
  end

  task automatic drive(input int number);
    instr_valid <= 1'b1;
    instr <= cases[number].instr;
    vtype <= to_vtype(cases[number].vtype);
    vstart <= VSTART_W'(cases[number].vstart);
    vs_off <= cases[number].vs_off;
    fs_off <= cases[number].fs_off;
    frm <= cases[number].frm;
  endtask

  // Monitor: compare each accepted bundle with the case at the head
  int current;
  int bundle_index;

  always @(posedge clk) begin
    if (rst_n && flush) begin
      flushed_cases += taken.size();
      taken.delete();
      bundle_index = 0;
    end else if (rst_n && bundle_valid && bundle_ready) begin
      if (taken.size() == 0) begin
        fail("bundle with no case taken");
      end else begin
        check_bundle(taken[0]);
        if (bundle.last) begin
          void'(taken.pop_front());
          bundle_index = 0;
          checked_cases++;
        end else begin
          bundle_index++;
        end
      end
    end
  end

  task automatic check_bundle(input int number);
    case_t item;
    expected_bundle_t expected;
    string name;
    item = cases[number];
    name = $sformatf("case %0d (instr %h vtype %h vstart %0d) bundle %0d", number, item.instr, item.vtype,
                     item.vstart, bundle_index);
    if (bundle.illegal !== item.illegal) begin
      fail($sformatf("%s: illegal %b, reference %b", name, bundle.illegal, item.illegal));
      return;
    end
    if (item.illegal) begin
      if (!bundle.last || bundle.slot[0].valid || bundle.slot[1].valid || bundle.setvl.valid)
        fail($sformatf("%s: illegal bundle with parts", name));
      if (bundle_index == 0) illegal_cases++;
      return;
    end
    if (item.kind == 0) begin
      if (!bundle.setvl.valid || !bundle.last || bundle.setvl.from_register !== item.stop ||
          int'(bundle.setvl.avl) != item.avl)
        fail($sformatf("%s: set-length bundle %p", name, bundle.setvl));
      if (!item.stop && bundle.vec.vtype_after !== to_vtype(item.vtype_after))
        fail($sformatf("%s: vtype_after %h", name, bundle.vec.vtype_after));
      return;
    end
    if (!item.crack) begin
      fail($sformatf("%s: the model gives no parts", name));
      return;
    end
    if (bundle_index >= item.bundle_count) begin
      fail($sformatf("%s: more bundles than the model's %0d", name, item.bundle_count));
      return;
    end
    expected = bundles[item.first_bundle + bundle_index];
    if (bundle.last !== (bundle_index == item.bundle_count - 1))
      fail($sformatf("%s: last %b of %0d bundles", name, bundle.last, item.bundle_count));
    if (bundle.memory !== (item.kind == 2)) fail($sformatf("%s: memory slot kind", name));
    if (int'(bundle.vec.vstart_next) != expected.vstart_next)
      fail($sformatf("%s: vstart_next %0d, model %0d", name, bundle.vec.vstart_next, expected.vstart_next));
    if (int'(bundle.vec.mid_instruction) != expected.mid_instruction)
      fail($sformatf("%s: mid_instruction %b", name, bundle.vec.mid_instruction));
    if (int'(bundle.vec.range_last) != expected.range_last ||
        int'(bundle.vec.defer_commit) != expected.defer_commit)
      fail($sformatf("%s: range_last %b defer_commit %b, model %0d %0d", name, bundle.vec.range_last,
                     bundle.vec.defer_commit, expected.range_last, expected.defer_commit));
    if (bundle.vec.vtype_after !== to_vtype(item.vtype))
      fail($sformatf("%s: vtype_after %h", name, bundle.vec.vtype_after));
    for (int slot = 0; slot < 2; slot++) begin
      vec_part_t got;
      got = bundle.slot[slot];
      if (got.valid !== (slot < expected.slots)) begin
        fail($sformatf("%s: slot %0d valid %b, model %0d slots", name, slot, got.valid, expected.slots));
      end else if (got.valid) begin
        if (int'(got.attr.part) != expected.part[slot] ||
            int'(got.attr.source) != expected.source[slot] || int'(got.rd) != expected.rd[slot] ||
            int'(got.rd_type) != expected.rd_type[slot] || int'(got.rs1) != expected.rs1[slot] ||
            int'(got.rs1_type) != expected.rs1_type[slot] || int'(got.rs2) != expected.rs2[slot] ||
            int'(got.rs2_type) != expected.rs2_type[slot] || int'(got.rs3) != expected.rs3[slot] ||
            int'(got.rs3_type) != expected.rs3_type[slot])
          fail($sformatf({"%s slot %0d: part %0d.%0d rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d rs3 %0d/%0d, ",
                          "model part %0d.%0d rd %0d/%0d rs1 %0d/%0d rs2 %0d/%0d rs3 %0d/%0d"}, name, slot,
                         got.attr.part, got.attr.source, got.rd, got.rd_type, got.rs1, got.rs1_type, got.rs2, got.rs2_type,
                         got.rs3, got.rs3_type, expected.part[slot], expected.source[slot], expected.rd[slot],
                         expected.rd_type[slot], expected.rs1[slot], expected.rs1_type[slot],
                         expected.rs2[slot], expected.rs2_type[slot], expected.rs3[slot],
                         expected.rs3_type[slot]));
        if (got.attr.vstart !== VSTART_W'(item.vstart) || got.attr.vm !== item.instr[25] ||
            got.attr.funct6 !== item.instr[31:26] || got.attr.funct3 !== item.instr[14:12])
          fail($sformatf("%s slot %0d: attribute fields %p", name, slot, got.attr));
      end
    end
    checked_bundles++;
    if (bundle_index == 0) cracked_cases++;
  endtask

  // Random backpressure and flushes
  always @(posedge clk) begin
    bundle_ready <= ($urandom_range(0, 3) != 0);
    flush <= ($urandom_range(0, 299) == 0);
  end

  // No instruction is taken during a flush
  always @(posedge clk) begin
    if (rst_n && flush && instr_ready) fail("instr_ready during a flush");
  end

  initial begin
    string path;
    int seed;
    if (!$value$plusargs("vectors=%s", path)) $fatal(1, "no +vectors");
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    read_vectors(path);
    errors = 0;
    next_case = 0;
    checked_bundles = 0;
    checked_cases = 0;
    illegal_cases = 0;
    cracked_cases = 0;
    bundle_index = 0;
    flush = 1'b0;
    flushed_cases = 0;
    instr_valid = 1'b0;
    bundle_ready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    // Reset in mid-traffic: the case in flight is dropped and the next one is
    // offered in the first cycle after reset
    reset_case = cases.size() / 2;
    wait (next_case >= reset_case);
    @(negedge clk);
    rst_n = 1'b0;
    taken.delete();
    bundle_index = 0;
    @(negedge clk);
    rst_n = 1'b1;

    wait (next_case >= cases.size() && taken.size() == 0);
    repeat (4) @(posedge clk);
    $display("%0d cases offered, %0d completed: %0d illegal, %0d cracked in %0d bundles, %0d flushed",
             cases.size(), checked_cases, illegal_cases, cracked_cases, checked_bundles, flushed_cases);
    if (checked_cases + flushed_cases < cases.size() - 1) fail("cases lost");
    if (flushed_cases == 0) fail("no case was flushed");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  // Watchdog
  initial begin
    #(64'd2000 * MAX_CASES * 10);
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
