// Unit testbench of the profiling counters: directed cases from the
// specification's counting rules
module lod_bpu_profile_tb;
  import lod_pkg::*;

  logic             clk;
  logic             rst_n;
  csr_cfg_t         csr_cfg;
  logic             runahead_active;
  logic             retire_taken_valid;
  logic [XLEN-1:0]  retire_taken_target;
  logic             branch_valid;
  logic [XLEN-1:0]  branch_address;
  logic             branch_predicted_taken;
  uint_req_t        bpu_commit_uint;
  logic             commit_bpu_uint_ack;
  logic             check_hot_count;
  logic             check_flip_count;
  logic             check_raise;
  int               errors;

  lod_bpu_profile u_dut (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_cfg                (csr_cfg),
    .runahead_active        (runahead_active),
    .retire_taken_valid     (retire_taken_valid),
    .retire_taken_target    (retire_taken_target),
    .branch_valid           (branch_valid),
    .branch_address         (branch_address),
    .branch_predicted_taken (branch_predicted_taken),
    .bpu_commit_uint        (bpu_commit_uint),
    .commit_bpu_uint_ack    (commit_bpu_uint_ack),
    .check_hot_count        (check_hot_count),
    .check_flip_count       (check_flip_count),
    .check_raise            (check_raise)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Request handshake: held unchanged until the acknowledgment
  always @(posedge clk) begin
    if (rst_n && $past(bpu_commit_uint.valid) && !$past(commit_bpu_uint_ack)
        && bpu_commit_uint != $past(bpu_commit_uint)) begin
      $error("request changed before its acknowledgment");
      errors++;
    end
  end

  task automatic step(int cycles = 1);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic retire(logic [XLEN-1:0] target, int count = 1);
    repeat (count) begin
      retire_taken_valid = 1'b1;
      retire_taken_target = target;
      step();
      retire_taken_valid = 1'b0;
    end
  endtask

  task automatic resolve(logic [XLEN-1:0] address, logic taken);
    branch_valid = 1'b1;
    branch_address = address;
    branch_predicted_taken = taken;
    step();
    branch_valid = 1'b0;
  endtask

  // Lets the last event reach the request register
  task automatic settle();
    step(2);
  endtask

  task automatic expect_request(logic valid, uint_cause_e cause, logic [XLEN-1:0] address,
                                string what);
    if (bpu_commit_uint.valid !== valid
        || (valid && (bpu_commit_uint.cause !== cause || bpu_commit_uint.address !== address))) begin
      $error("%s: request valid %0b cause %0d address %h, expected valid %0b cause %0d address %h",
             what, bpu_commit_uint.valid, bpu_commit_uint.cause, bpu_commit_uint.address,
             valid, cause, address);
      errors++;
    end
  endtask

  task automatic ack();
    commit_bpu_uint_ack = 1'b1;
    step();
    commit_bpu_uint_ack = 1'b0;
  endtask

  localparam logic [XLEN-1:0] TARGET_A = 64'h0000_0000_8000_1040;
  localparam logic [XLEN-1:0] TARGET_B = 64'h0000_0000_8000_2ac6;
  // Same entry as TARGET_A (bits 12:1 equal), another tag
  localparam logic [XLEN-1:0] TARGET_C = 64'h0000_0000_8010_1040;
  localparam logic [XLEN-1:0] TARGET_D = 64'h0000_0000_8000_3f00;
  localparam logic [XLEN-1:0] BRANCH_A = 64'h0000_0000_9000_0124;
  localparam logic [XLEN-1:0] BRANCH_B = 64'h0000_0000_9000_0a68;

  initial begin
    errors = 0;
    csr_cfg = '0;
    csr_cfg.profile_enable = 1'b1;
    runahead_active = 1'b0;
    retire_taken_valid = 1'b0;
    retire_taken_target = '0;
    branch_valid = 1'b0;
    branch_address = '0;
    branch_predicted_taken = 1'b0;
    commit_bpu_uint_ack = 1'b0;
    rst_n = 1'b0;
    step(3);
    rst_n = 1'b1;
    step();

    // Threshold 3: the third transfer raises, the sixth finds the request
    // pending and is dropped with its count reset, so after the
    // acknowledgment three more are needed
    csr_cfg.hot_threshold = 16'd3;
    retire(TARGET_A, 2);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "two of three");
    retire(TARGET_A);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_A, "third of three");
    retire(TARGET_A, 3);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_A, "sixth dropped while pending");
    ack();
    expect_request(1'b0, UINT_NONE, '0, "released by the acknowledgment");
    retire(TARGET_A, 2);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "count restarted after the dropped report");
    retire(TARGET_A);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_A, "third after the dropped report");
    ack();

    // Threshold 1: every transfer raises once the register is free
    csr_cfg.hot_threshold = 16'd1;
    retire(TARGET_B);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_B, "threshold 1");
    ack();
    retire(TARGET_B);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_B, "threshold 1 again");
    ack();

    // A report counted in the cycle of the acknowledgment is dropped
    retire(TARGET_B);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_B, "first report held");
    retire(TARGET_B);
    ack();
    settle();
    expect_request(1'b0, UINT_NONE, '0, "report in the acknowledgment cycle dropped");

    // Threshold change in mid-count: 4 of 10, then 3, so the next count raises
    csr_cfg.hot_threshold = 16'd10;
    retire(TARGET_D, 4);
    settle();
    csr_cfg.hot_threshold = 16'd3;
    expect_request(1'b0, UINT_NONE, '0, "before the lower threshold is used");
    retire(TARGET_D);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_D, "count 5 against the new threshold 3");
    ack();

    // Another tag in the same entry takes it over with a count of 1
    csr_cfg.hot_threshold = 16'd2;
    retire(TARGET_A);
    retire(TARGET_C);
    retire(TARGET_A);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "entry taken over twice");
    retire(TARGET_A);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_A, "second transfer after the takeover");
    ack();

    // Firmware context, runahead, profiling off and threshold 0 count nothing
    csr_cfg.firmware = 1'b1;
    retire(TARGET_A, 4);
    csr_cfg.firmware = 1'b0;
    runahead_active = 1'b1;
    retire(TARGET_A, 4);
    runahead_active = 1'b0;
    csr_cfg.profile_enable = 1'b0;
    retire(TARGET_A, 4);
    csr_cfg.profile_enable = 1'b1;
    csr_cfg.hot_threshold = '0;
    retire(TARGET_A, 4);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "nothing counted while off");
    csr_cfg.hot_threshold = 16'd2;
    retire(TARGET_A);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "first count after the off periods");
    retire(TARGET_A);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_A, "second count after the off periods");

    // A pending request stays while profiling is switched off
    csr_cfg.profile_enable = 1'b0;
    step(3);
    expect_request(1'b1, UINT_HOT, TARGET_A, "pending across profiling off");
    csr_cfg.profile_enable = 1'b1;
    ack();

    // Threshold 0xFFFF: the 65,535th transfer raises
    csr_cfg.hot_threshold = 16'hFFFF;
    retire(TARGET_B, 65534);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "65,534 of 65,535");
    retire(TARGET_B);
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_B, "65,535 of 65,535");
    ack();
    csr_cfg.hot_threshold = '0;

    // Flips with interval 3: T (start), T, N (flip at count 3: report),
    // T (flip at count 1: none), T, N (flip at count 3: report)
    csr_cfg.flip_interval = 16'd3;
    resolve(BRANCH_A, 1'b1);
    resolve(BRANCH_A, 1'b1);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "no change of direction");
    resolve(BRANCH_A, 1'b0);
    settle();
    expect_request(1'b1, UINT_FLIP, BRANCH_A, "flip at the third resolution");
    ack();
    resolve(BRANCH_A, 1'b1);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "flip one resolution after a report");
    resolve(BRANCH_A, 1'b1);
    resolve(BRANCH_A, 1'b0);
    settle();
    expect_request(1'b1, UINT_FLIP, BRANCH_A, "flip three resolutions after a report");
    ack();

    // Interval 1: every change is reported, but not the first resolution
    csr_cfg.flip_interval = 16'd1;
    resolve(BRANCH_B, 1'b0);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "first resolution of a branch");
    resolve(BRANCH_B, 1'b1);
    settle();
    expect_request(1'b1, UINT_FLIP, BRANCH_B, "interval 1");
    ack();
    resolve(BRANCH_B, 1'b0);
    settle();
    expect_request(1'b1, UINT_FLIP, BRANCH_B, "interval 1 again");
    ack();

    // Hot and flip in one cycle: the hot report wins and the flip is dropped
    csr_cfg.hot_threshold = 16'd1;
    retire_taken_valid = 1'b1;
    retire_taken_target = TARGET_B;
    branch_valid = 1'b1;
    branch_address = BRANCH_B;
    branch_predicted_taken = 1'b1;
    step();
    retire_taken_valid = 1'b0;
    branch_valid = 1'b0;
    settle();
    expect_request(1'b1, UINT_HOT, TARGET_B, "hot ahead of flip");
    ack();
    csr_cfg.hot_threshold = '0;

    // Flip detection off with interval 0
    csr_cfg.flip_interval = '0;
    resolve(BRANCH_B, 1'b0);
    resolve(BRANCH_B, 1'b1);
    settle();
    expect_request(1'b0, UINT_NONE, '0, "interval 0");

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
