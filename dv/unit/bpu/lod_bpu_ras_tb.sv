// Unit testbench of the return stack against a program-order model
//
// A random program of calls, returns and branches runs through a small
// in-order pipeline model: fetch in F2, resolution in program order, retirement
// from a four-stage queue. Branches mispredict at random and fetch then runs a
// random wrong path until the branch resolves. Some calls are found only at
// decode, after fetch has run past them. Commit flushes, rollbacks to a commit
// point and runahead episodes come at random too. Every return fetched on the
// right path must be predicted with the address of its own call.
module lod_bpu_ras_tb;
  import lod_pkg::*;
  import lod_bpu_pkg::*;

  localparam int unsigned PROGRAM_LENGTH = 40000;
  localparam int unsigned MAX_DEPTH = 28;
  localparam int unsigned MAX_IN_FLIGHT = 16;
  localparam int unsigned MAX_WRONG_PATH = 10;
  localparam int unsigned STAGES_TO_W = 4;

  typedef enum logic [1:0] {
    OP_BRANCH,
    OP_CALL,
    OP_RETURN
  } op_kind_e;

  typedef struct {
    op_kind_e             kind;
    logic [TARGET_W-1:0]  address;
  } op_t;

  typedef struct {
    int                         index;
    logic [RAS_RING_PTR_W-1:0]  alloc;
    logic                       mispredict;
  } in_flight_t;

  typedef struct {
    int  index;
    int  age;
  } pending_t;

  logic                        clk;
  logic                        rst_n;
  logic                        push_f2;
  logic                        pop_f2;
  logic [TARGET_W-1:0]         push_address_f2;
  logic                        resolve_valid;
  logic                        resolve_push;
  logic                        resolve_pop;
  logic [TARGET_W-1:0]         resolve_address;
  logic                        resolve_redirect;
  logic                        resolve_ring_valid;
  logic [RAS_RING_PTR_W-1:0]   resolve_ring_alloc;
  logic                        runahead_active;
  logic                        decode_valid;
  ras_checkpoint_t             decode_checkpoint;
  logic                        decode_push;
  logic [TARGET_W-1:0]         decode_address;
  logic                        retire_ctrl;
  logic                        retire_commit_point;
  logic                        retire_firmware;
  logic                        firmware_active;
  logic                        commit_flush;
  logic                        commit_rollback;
  ras_checkpoint_t             ras_checkpoint;
  logic [TARGET_W-1:0]         ras_top;
  logic [RAS_RING_PTR_W-1:0]   ring_used;
  logic [RAS_PENDING_PTR_W:0]  pending_count;
  logic                        pending_lost;
  logic                        restart_busy;

  lod_bpu_ras u_dut (
    .clk                 (clk),
    .rst_n               (rst_n),
    .push_f2             (push_f2),
    .pop_f2              (pop_f2),
    .push_address_f2     (push_address_f2),
    .resolve_valid       (resolve_valid),
    .resolve_push        (resolve_push),
    .resolve_pop         (resolve_pop),
    .resolve_address     (resolve_address),
    .resolve_redirect    (resolve_redirect),
    .resolve_ring_valid  (resolve_ring_valid),
    .resolve_ring_alloc  (resolve_ring_alloc),
    .runahead_active     (runahead_active),
    .decode_valid        (decode_valid),
    .decode_checkpoint   (decode_checkpoint),
    .decode_push         (decode_push),
    .decode_address      (decode_address),
    .retire_ctrl         (retire_ctrl),
    .retire_commit_point (retire_commit_point),
    .retire_firmware     (retire_firmware),
    .commit_flush        (commit_flush),
    .commit_rollback     (commit_rollback),
    .firmware_active     (firmware_active),
    .ras_checkpoint      (ras_checkpoint),
    .ras_top             (ras_top),
    .ring_used           (ring_used),
    .pending_count       (pending_count),
    .pending_lost        (pending_lost),
    .restart_busy        (restart_busy)
  );

  // Program and the return address each return must get
  op_t                  program_ops [PROGRAM_LENGTH];
  logic [TARGET_W-1:0]  expected [PROGRAM_LENGTH];

  function automatic logic [TARGET_W-1:0] random_address();
    return {$urandom(), $urandom()};
  endfunction

  initial begin
    logic [TARGET_W-1:0] stack [$];
    for (int index = 0; index < PROGRAM_LENGTH; index++) begin
      int unsigned choice;
      choice = $urandom_range(99);
      if (stack.size() < MAX_DEPTH && (choice < 35 || stack.size() == 0)) begin
        program_ops[index] = '{kind: OP_CALL, address: random_address()};
        stack.push_back(program_ops[index].address);
      end else if (stack.size() != 0 && choice < 70) begin
        program_ops[index] = '{kind: OP_RETURN, address: '0};
        expected[index] = stack.pop_back();
      end else begin
        program_ops[index] = '{kind: OP_BRANCH, address: '0};
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Pipeline model
  in_flight_t  in_flight [$];
  pending_t    to_retire [$];
  int          fetch_index;
  int          last_retired;
  int          last_commit;
  bit          wrong_path;
  int          wrong_length;
  bit          native_mode;
  int          runahead_left;
  int          idle;
  int          decode_wait;
  int          decode_index;
  ras_checkpoint_t decode_saved;
  int          decode_repairs;
  int          checks;
  int          checks_runahead;
  int          repairs;
  int          flushes;
  int          rollbacks;
  int          episodes;
  int          errors;

  task automatic drive_idle();
    push_f2 = 1'b0;
    pop_f2 = 1'b0;
    push_address_f2 = '0;
    resolve_valid = 1'b0;
    resolve_push = 1'b0;
    resolve_pop = 1'b0;
    resolve_address = '0;
    resolve_redirect = 1'b0;
    resolve_ring_valid = 1'b0;
    resolve_ring_alloc = '0;
    retire_ctrl = 1'b0;
    retire_commit_point = 1'b0;
    retire_firmware = 1'b0;
    firmware_active = 1'b0;
    commit_flush = 1'b0;
    commit_rollback = 1'b0;
    decode_valid = 1'b0;
    decode_checkpoint = '0;
    decode_push = 1'b0;
    decode_address = '0;
  endtask

  // Everything past the restart point is fetched again
  task automatic restart_at(int index);
    in_flight.delete();
    to_retire.delete();
    fetch_index = index;
    wrong_path = 1'b0;
    decode_wait = 0;
    idle = 2;
  endtask

  task automatic cycle();
    bit redirect;
    drive_idle();
    redirect = 1'b0;

    if (idle != 0) begin
      idle--;
      return;
    end

    // Runahead exit: a rollback to the last commit point
    if (runahead_active && runahead_left == 0) begin
      commit_flush = 1'b1;
      commit_rollback = 1'b1;
      runahead_active = 1'b0;
      last_retired = last_commit;
      restart_at(last_commit + 1);
      return;
    end

    // W: retire, or rarely flush or roll back
    if (!runahead_active && to_retire.size() != 0 && to_retire[0].age >= 3) begin
      int unsigned choice;
      choice = $urandom_range(999);
      if (choice < 8) begin
        commit_flush = 1'b1;
        flushes++;
        restart_at(last_retired + 1);
        return;
      end else if (choice < 14 && native_mode) begin
        commit_flush = 1'b1;
        commit_rollback = 1'b1;
        rollbacks++;
        last_retired = last_commit;
        restart_at(last_commit + 1);
        return;
      end else if (choice < 20) begin
        runahead_active = 1'b1;
        runahead_left = $urandom_range(10, 200);
        episodes++;
      end else if (choice < 700) begin
        retire_ctrl = 1'b1;
        last_retired = to_retire[0].index;
        retire_commit_point = !native_mode || $urandom_range(3) == 0;
        if (retire_commit_point) begin
          last_commit = last_retired;
        end
        void'(to_retire.pop_front());
      end
    end else if (runahead_active && to_retire.size() != 0 && to_retire[0].age >= 3
                 && $urandom_range(1) == 0) begin
      void'(to_retire.pop_front());
    end
    foreach (to_retire[slot]) begin
      to_retire[slot].age++;
    end
    if (runahead_active) begin
      runahead_left--;
    end

    // E5: resolve the oldest transfer in flight
    if (in_flight.size() != 0 && to_retire.size() < STAGES_TO_W && $urandom_range(2) != 0) begin
      in_flight_t resolved;
      op_t        op;
      resolved = in_flight.pop_front();
      op = program_ops[resolved.index];
      resolve_valid = 1'b1;
      resolve_push = op.kind == OP_CALL;
      resolve_pop = op.kind == OP_RETURN;
      resolve_address = op.address;
      resolve_redirect = resolved.mispredict;
      resolve_ring_valid = 1'b1;
      resolve_ring_alloc = resolved.alloc;
      to_retire.push_back('{index: resolved.index, age: 0});
      if (resolved.mispredict) begin
        redirect = 1'b1;
        wrong_path = 1'b0;
        repairs++;
        fetch_index = resolved.index + 1;
      end
    end

    // Decode: a call that fetch ran past
    if (!redirect && decode_wait != 0) begin
      decode_wait--;
      if (decode_wait == 0) begin
        decode_valid = 1'b1;
        decode_checkpoint = decode_saved;
        decode_push = 1'b1;
        decode_address = program_ops[decode_index].address;
        decode_repairs++;
        wrong_path = 1'b0;
        fetch_index = decode_index + 1;
        return;
      end
    end

    // F2: one block, on the right path or a wrong one
    if (!redirect && $urandom_range(3) != 0) begin
      if (wrong_path) begin
        if (wrong_length < MAX_WRONG_PATH) begin
          int unsigned choice;
          choice = $urandom_range(2);
          push_f2 = choice == 0;
          pop_f2 = choice == 1;
          push_address_f2 = random_address();
          wrong_length++;
        end
      end else if (in_flight.size() < MAX_IN_FLIGHT && fetch_index < PROGRAM_LENGTH) begin
        op_t op;
        bit  mispredict;
        op = program_ops[fetch_index];
        mispredict = op.kind == OP_BRANCH && $urandom_range(5) == 0;
        push_f2 = op.kind == OP_CALL;
        pop_f2 = op.kind == OP_RETURN;
        push_address_f2 = op.address;
        if (push_f2 && $urandom_range(9) == 0) begin
          push_f2 = 1'b0;
          decode_wait = $urandom_range(1, 4);
          decode_index = fetch_index;
          decode_saved = ras_checkpoint;
          wrong_path = 1'b1;
          wrong_length = 0;
        end
        if (pop_f2) begin
          if (runahead_active) begin
            checks_runahead++;
          end else begin
            checks++;
          end
          if (ras_top !== expected[fetch_index]) begin
            errors++;
            if (errors <= 10) begin
              $error("return %0d predicted %h, expected %h", fetch_index, ras_top,
                     expected[fetch_index]);
            end
          end
        end
        in_flight.push_back('{index: fetch_index, alloc: ras_checkpoint.alloc, mispredict: mispredict});
        fetch_index++;
        if (mispredict) begin
          wrong_path = 1'b1;
          wrong_length = 0;
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n && pending_lost) begin
      $error("a resolution found the pending queue full");
      errors++;
    end
  end

  initial begin
    drive_idle();
    runahead_active = 1'b0;
    rst_n = 1'b0;
    fetch_index = 0;
    last_retired = -1;
    last_commit = -1;
    wrong_path = 1'b0;
    runahead_left = 0;
    idle = 0;
    decode_wait = 0;
    native_mode = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    // Guest mode for the first half, native commit points after it
    while (fetch_index < PROGRAM_LENGTH) begin
      native_mode = fetch_index > PROGRAM_LENGTH / 2;
      cycle();
      @(posedge clk);
      #1;
    end

    $display("ras: %0d returns checked, %0d in runahead; %0d repairs, %0d decode repairs, %0d flushes, %0d rollbacks, %0d runahead episodes",
             checks, checks_runahead, repairs, decode_repairs, flushes, rollbacks, episodes);
    if (checks < 5000 || checks_runahead < 1000 || repairs < 500 || decode_repairs < 500
        || flushes < 20 || rollbacks < 10 || episodes < 20) begin
      $error("too few events of some kind");
      errors++;
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
