// Issue unit: register files, scoreboard, stage control and bypass network
//
// A bundle from either decoder is checked in IS and then moves through E1..W
// as one unit. Each source operand carries only a one-hot stage and slot
// select that follows its producer; it reads the register file in the stage
// before its read stage and takes the bypass in the read stage. Results leave
// W in program order into the write register, which writes the files one cycle
// later, and a bundle that waits for a pending load, divide or square root
// waits in W.
module lod_issue
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only frm and the firmware bit are used here
  input  csr_cfg_t csr_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  bundle_t gdec_issue_bundle,
  input  bundle_t ndec_issue_bundle,
  output logic issue_dec_stall,
  output logic issue_dec_flush,
  output redirect_t issue_fetch_redirect,
  output pipe_ctrl_t issue_pipe,
  output int_req_t [2:0] issue_int_e4,
  input  int_result_t [1:0] int_issue_alu_e4,
  input  int_result_t int_issue_mul_e6,
  input  int_result_t int_issue_div,
  input  logic int_issue_div_busy,
  input  redirect_t int_issue_redirect,
  output fp_req_t [1:0] issue_fpu_e4,
  input  fp_result_t [1:0] fpu_issue_e7,
  input  fp_result_t fpu_issue_divsqrt,
  input  logic fpu_issue_divsqrt_busy,
  output ls_req_t [1:0] issue_lsu_e1,
  input  ls_resp_t [1:0] lsu_issue_e3,
  output ls_data_t [1:0] issue_lsu_e5,
  input  ls_return_t lsu_issue_return,
  /* verilator lint_off UNUSEDSIGNAL */
  // The store buffer status is for commit
  input  lsu_status_t lsu_issue_status,
  /* verilator lint_on UNUSEDSIGNAL */
  output w_bundle_t issue_commit_w,
  input  commit_ctrl_t commit_issue_ctrl,
  input  redirect_t commit_issue_redirect,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f,
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0] issue_commit_regs_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0] issue_commit_regs_f,
  /* verilator lint_off UNUSEDSIGNAL */
  // Runahead exit arrives as a commit flush and restore
  input  runahead_ctrl_t runahead_ctrl,
  /* verilator lint_on UNUSEDSIGNAL */
  output issue_runahead_t issue_runahead
);

  localparam int unsigned NUM_INT_REQ = 3;

  // Stage state; index ST_IS is the decoder's bundle register
  bundle_t        [NUM_STAGES-1:0] stage_bundle;
  result_array_t                   stage_result;
  stage_extra_t   [NUM_STAGES-1:0] stage_extra;

  bundle_t        [NUM_STAGES-1:1] bundle_q;
  result_t [NUM_STAGES-1:ST_E3][NUM_SLOTS-1:0] result_q;
  stage_extra_t   [NUM_STAGES-1:1] extra_q;
  logic [ST_E3:ST_E2][NUM_LS-1:0]  base_invalid_q;

  // Next state of every stage, before the move
  result_array_t                   result_upd;
  stage_extra_t   [NUM_STAGES-1:0] extra_upd;

  pipe_ctrl_t                      pipe;
  logic [NUM_STAGES-1:0]           valid;
  logic [NUM_STAGES-1:0]           hold;
  logic [NUM_STAGES-1:0]           kill;
  logic [NUM_STAGES-1:0][REGION_W-1:0] region;
  logic [NUM_STAGES-1:0]           stage_stall;
  logic                            flush_all;
  logic                            flush_front;

  // ---------------------------------------------------------------------------
  // IS bundle and redirects
  // ---------------------------------------------------------------------------

  bundle_t is_bundle;
  logic    is_commit_point;

  assign is_bundle = gdec_issue_bundle.valid ? gdec_issue_bundle : ndec_issue_bundle;
  assign is_commit_point = !is_bundle.native || is_bundle.commit.valid || csr_cfg.firmware;

  assign flush_all = commit_issue_ctrl.flush | commit_issue_redirect.valid;
  assign flush_front = int_issue_redirect.valid;

  assign issue_fetch_redirect = commit_issue_redirect.valid ? commit_issue_redirect : int_issue_redirect;
  assign issue_dec_flush = flush_all | flush_front;
  assign issue_dec_stall = valid[ST_IS] & hold[ST_IS];

  // ---------------------------------------------------------------------------
  // Stage control
  // ---------------------------------------------------------------------------

  lod_issue_ctrl u_ctrl (
    .clk             (clk),
    .rst_n           (rst_n),
    .is_valid        (is_bundle.valid),
    .is_commit_point (is_commit_point),
    .stage_stall     (stage_stall),
    .flush_all       (flush_all),
    .flush_front     (flush_front),
    .region_reset    (commit_issue_ctrl.region_reset),
    .stage_valid     (valid),
    .stage_hold      (hold),
    .stage_kill      (kill),
    .stage_region    (region)
  );

  always_comb begin
    pipe.valid = valid;
    pipe.hold = hold;
    pipe.kill = kill;
    pipe.region = region;
  end

  assign issue_pipe = pipe;

  // ---------------------------------------------------------------------------
  // Scoreboard, register files and bypass
  // ---------------------------------------------------------------------------

  slot_selects_t                                          select_is;
  slot_selects_t [NUM_STAGES-1:0]                         stage_select;
  slot_selects_t                                          read_select;
  logic [NUM_SLOTS-1:0][NUM_OPERANDS-1:0][REG_W-1:0]      port_register;
  reg_type_e [NUM_SLOTS-1:0][NUM_OPERANDS-1:0]            port_type;
  slot_values_t                                           port_value;
  slot_values_t                                           operand_q;
  bypass_t [NUM_SLOTS-1:0][NUM_OPERANDS-1:0]              operand;
  logic       [REG_W-1:0]                                 guest_pc_register_w;
  logic       [XLEN-1:0]                                  guest_pc_data_w;
  reg_write_t [NUM_SLOTS-1:0]                             register_write_w;
  reg_write_t [NUM_SLOTS-1:0]                             register_write_wr;

  lod_issue_scoreboard u_scoreboard (
    .is_bundle    (is_bundle),
    .stage_valid  (valid),
    .stage_bundle (stage_bundle),
    .select_is    (select_is)
  );

  // Each port reads for the bundle one stage before the operand's read stage
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      for (int j = 0; j < NUM_OPERANDS; j++) begin
        uop_t uop;
        uop = stage_bundle[int'(read_stage(k, j))-1].slot[k];
        port_register[k][j] = operand_register(uop, j);
        port_type[k][j] = operand_used(uop, k, j) ? operand_type(uop, j) : RT_NONE;
        read_select[k][j] = stage_select[int'(read_stage(k, j))][k][j];
      end
    end
  end

  lod_issue_regfile u_regfile (
    .clk                 (clk),
    .rst_n               (rst_n),
    .read_register       (port_register),
    .read_type           (port_type),
    .read_value          (port_value),
    .guest_pc_register_w (guest_pc_register_w),
    .guest_pc_data_w     (guest_pc_data_w),
    .write_wr            (register_write_wr),
    .restore             (commit_issue_ctrl.restore),
    .shadow_x            (commit_issue_shadow_x),
    .shadow_f            (commit_issue_shadow_f),
    .lower_x             (issue_commit_regs_x),
    .lower_f             (issue_commit_regs_f)
  );

  lod_issue_operands u_operands (
    .clk               (clk),
    .rst_n             (rst_n),
    .stage_hold        (hold),
    .stage_bundle      (stage_bundle),
    .select_is         (select_is),
    .port_value        (port_value),
    .register_write_wr (register_write_wr),
    .stage_select      (stage_select),
    .operand_q         (operand_q)
  );

  lod_issue_bypass u_bypass (
    .select            (read_select),
    .operand_q         (operand_q),
    .stage_result      (stage_result),
    .register_write_wr (register_write_wr),
    .operand           (operand)
  );

  // Stage views; stages before E3 never hold a result
  always_comb begin
    stage_bundle[ST_IS] = is_bundle;
    stage_extra[ST_IS] = '0;
    for (int s = 1; s < NUM_STAGES; s++) begin
      stage_bundle[s] = bundle_q[s];
      stage_extra[s] = extra_q[s];
    end
    for (int s = 0; s < NUM_STAGES; s++) begin
      stage_result[s] = (s >= int'(ST_E3)) ? result_q[s] : '0;
    end
  end

  // Base invalid bits, kept to E3 for the load result
  logic [NUM_LS-1:0] base_invalid_e1;
  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      base_invalid_e1[p] = operand_used(stage_bundle[ST_E1].slot[p], p, OPND_A) &
        operand[p][OPND_A].invalid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      base_invalid_q <= '0;
    end else begin
      if (!hold[ST_E2]) begin
        base_invalid_q[ST_E2] <= base_invalid_e1;
      end
      if (!hold[ST_E3]) begin
        base_invalid_q[ST_E3] <= base_invalid_q[ST_E2];
      end
    end
  end

  // Operands of a read stage, ready through the bypass or from the flop
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the valid bit and register types of the micro-op matter here
  function automatic logic operands_ready(input uop_t uop, input bypass_t [NUM_OPERANDS-1:0] opnd,
                                          input int unsigned slot, input int unsigned stage);
    logic ready;
    ready = 1'b1;
    for (int j = 0; j < NUM_OPERANDS; j++) begin
      if (int'(read_stage(slot, j)) == stage && operand_used(uop, slot, j) && !opnd[j].ready) begin
        ready = 1'b0;
      end
    end
    return ready;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic operands_invalid(input uop_t uop, input bypass_t [NUM_OPERANDS-1:0] opnd,
                                            input int unsigned slot);
    logic invalid;
    invalid = 1'b0;
    for (int j = 0; j < NUM_OPERANDS; j++) begin
      if (operand_used(uop, slot, j) && opnd[j].invalid) begin
        invalid = 1'b1;
      end
    end
    return invalid;
  endfunction

  logic [NUM_SLOTS-1:0] ready_e1;
  logic [NUM_SLOTS-1:0] ready_e4;
  logic [NUM_SLOTS-1:0] ready_e5;
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      ready_e1[k] = operands_ready(stage_bundle[ST_E1].slot[k], operand[k], k, int'(ST_E1));
      ready_e4[k] = operands_ready(stage_bundle[ST_E4].slot[k], operand[k], k, int'(ST_E4));
      ready_e5[k] = operands_ready(stage_bundle[ST_E5].slot[k], operand[k], k, int'(ST_E5));
    end
  end

  // ---------------------------------------------------------------------------
  // Execution requests
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the E4 fields of the bundle are read here
  bundle_t e4_bundle;
  /* verilator lint_on UNUSEDSIGNAL */
  assign e4_bundle = stage_bundle[ST_E4];

  always_comb begin
    for (int i = 0; i < NUM_INT_REQ; i++) begin
      int unsigned k;
      uop_t        uop;
      k = int'(SLOT_ALU0) + i;
      uop = e4_bundle.slot[k];
      issue_int_e4[i].valid = valid[ST_E4] & uop.valid & ready_e4[k];
      issue_int_e4[i].uop = uop;
      issue_int_e4[i].a = operand[k][OPND_A].data;
      issue_int_e4[i].b = operand[k][OPND_B].data;
      issue_int_e4[i].a_invalid = operand_used(uop, k, OPND_A) & operand[k][OPND_A].invalid;
      issue_int_e4[i].b_invalid = operand_used(uop, k, OPND_B) & operand[k][OPND_B].invalid;
      issue_int_e4[i].pc = uop.seq ? e4_bundle.pc_second : e4_bundle.pc;
      issue_int_e4[i].pc_next = e4_bundle.pc_next;
      issue_int_e4[i].native = e4_bundle.native;
      issue_int_e4[i].pred = e4_bundle.pred;
    end

    for (int i = 0; i < NUM_FP; i++) begin
      int unsigned k;
      uop_t        uop;
      k = int'(SLOT_FP0) + i;
      uop = e4_bundle.slot[k];
      issue_fpu_e4[i].valid = valid[ST_E4] & uop.valid & ready_e4[k];
      issue_fpu_e4[i].uop = uop;
      issue_fpu_e4[i].a = operand[k][OPND_A].data;
      issue_fpu_e4[i].b = operand[k][OPND_B].data;
      issue_fpu_e4[i].c = operand[k][OPND_C].data;
      issue_fpu_e4[i].rm = (uop.fp.rm == 3'b111) ? csr_cfg.frm : uop.fp.rm;
    end

    for (int p = 0; p < NUM_LS; p++) begin
      uop_t uop;
      uop = stage_bundle[ST_E1].slot[p];
      issue_lsu_e1[p].valid = valid[ST_E1] & uop.valid & ready_e1[p];
      issue_lsu_e1[p].uop = uop;
      issue_lsu_e1[p].base = operand[p][OPND_A].data;
      issue_lsu_e1[p].base_invalid = base_invalid_e1[p];
      issue_lsu_e1[p].native_mode = stage_bundle[ST_E1].native;

      uop = stage_bundle[ST_E5].slot[p];
      issue_lsu_e5[p].valid = valid[ST_E5] & operand_used(uop, p, OPND_B) & operand[p][OPND_B].ready;
      issue_lsu_e5[p].data = operand[p][OPND_B].data;
      issue_lsu_e5[p].data_invalid = operand[p][OPND_B].invalid;
    end
  end

  // ---------------------------------------------------------------------------
  // Held bundle for runahead
  // ---------------------------------------------------------------------------

  // The oldest bundle in E3 to W, once every older bundle has left W
  logic [NUM_STAGES-1:0] held_stage;
  logic                  held_waiting_load;
  logic                  held_native;
  stage_e                held_stage_index;
  logic                  write_register_busy;

  // A bundle with a pending load always holds in W, and E6 and E7 never stall
  // on their own. E4 and E5 use their own stall rather than the hold, which
  // reads commit and the kills and so depends on entry. E3 uses its hold of
  // the cycle before, because its stall comes from the load/store unit's E3
  // decision, which reads the kills.
  logic e3_held_q;
  logic stall_e4;
  logic stall_e5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e3_held_q <= 1'b0;
    end else begin
      e3_held_q <= valid[ST_E3] & hold[ST_E3] & ~kill[ST_E3];
    end
  end

  always_comb begin
    logic older;
    logic stage_holds;
    older = 1'b0;
    held_stage = '0;
    held_waiting_load = 1'b0;
    held_native = 1'b0;
    held_stage_index = ST_W;
    for (int s = NUM_STAGES - 1; s >= int'(ST_E3); s--) begin
      held_stage[s] = valid[s] & ~older;
      older = older | valid[s];
      if (s == int'(ST_W)) begin
        stage_holds = 1'b1;
      end else if (s == int'(ST_E3)) begin
        stage_holds = e3_held_q;
      end else if (s == int'(ST_E4)) begin
        stage_holds = stall_e4;
      end else if (s == int'(ST_E5)) begin
        stage_holds = stall_e5;
      end else begin
        stage_holds = 1'b0;
      end
      if (held_stage[s]) begin
        held_waiting_load = stage_holds & (stage_result[s][SLOT_LS0].pending
                                           | stage_result[s][SLOT_LS1].pending);
        held_native = stage_bundle[s].native;
        held_stage_index = stage_e'(s);
      end
    end
  end

  // Entry waits until the last bundle that left W has written the files
  always_comb begin
    write_register_busy = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      write_register_busy = write_register_busy | register_write_wr[k].valid;
    end
  end

  // ---------------------------------------------------------------------------
  // Result delivery
  // ---------------------------------------------------------------------------

  // Pending work is owned by exactly one stage: the oldest pending load of a
  // pipe takes the next return, and at most one divide and one FP divide or
  // square root are in flight. The in-flight flags come from registers only,
  // so a divide waiting in E4 leaves one cycle after the pulse, not with it.
  logic [NUM_STAGES-1:0][NUM_LS-1:0] return_target;
  logic                              div_in_flight;
  logic                              divsqrt_in_flight;

  always_comb begin
    for (int p = 0; p < NUM_LS; p++) begin
      logic found;
      found = 1'b0;
      for (int s = NUM_STAGES - 1; s >= 0; s--) begin
        return_target[s][p] = 1'b0;
        if (!found && valid[s] && stage_result[s][p].pending) begin
          return_target[s][p] = lsu_issue_return.valid && lsu_issue_return.pipe == 1'(p);
          found = 1'b1;
        end
      end
    end
  end

  always_comb begin
    div_in_flight = 1'b0;
    divsqrt_in_flight = 1'b0;
    for (int s = int'(ST_E5); s < NUM_STAGES; s++) begin
      if (valid[s] && stage_result[s][SLOT_MD].pending) begin
        div_in_flight = 1'b1;
      end
      if (valid[s] && (stage_result[s][SLOT_FP0].pending || stage_result[s][SLOT_FP1].pending)) begin
        divsqrt_in_flight = 1'b1;
      end
    end
  end

  always_comb begin
    result_upd = stage_result;
    extra_upd = stage_extra;

    for (int s = 0; s < NUM_STAGES; s++) begin
      /* verilator lint_off UNUSEDSIGNAL */
      // Each stage reads a few bundle fields
      bundle_t b;
      /* verilator lint_on UNUSEDSIGNAL */
      b = stage_bundle[s];

      // Load and store outcome in E3, in runahead a fault is only an invalid result
      if (s == int'(ST_E3)) begin
        for (int p = 0; p < NUM_LS; p++) begin
          if (b.slot[p].valid && !stage_result[s][p].seen) begin
            if (lsu_issue_e3[p].valid && !lsu_issue_status.e3_stall) begin
              result_upd[s][p].seen = 1'b1;
              result_upd[s][p].data = lsu_issue_e3[p].data;
              result_upd[s][p].invalid = lsu_issue_e3[p].status == LS_INVALID ||
                                         base_invalid_q[ST_E3][p] ||
                                         (runahead_ctrl.active && lsu_issue_e3[p].fault.valid);
              result_upd[s][p].fault = runahead_ctrl.active ? '0 : lsu_issue_e3[p].fault;
              if (lsu_issue_e3[p].status == LS_PENDING && !lsu_issue_e3[p].fault.valid) begin
                result_upd[s][p].pending = 1'b1;
              end else begin
                result_upd[s][p].ready = 1'b1;
              end
            end else if (!hold[s]) begin
              // No outcome before leaving E3: an access with an invalid base
              // was dropped, anything else waits for a return
              result_upd[s][p].seen = 1'b1;
              if (base_invalid_q[ST_E3][p]) begin
                result_upd[s][p].ready = 1'b1;
                result_upd[s][p].invalid = 1'b1;
              end else begin
                result_upd[s][p].pending = 1'b1;
              end
            end
          end
        end
      end

      // ALU results in E4, multiply and FP operand state when E4 is left
      if (s == int'(ST_E4)) begin
        for (int i = 0; i < NUM_ALU; i++) begin
          if (issue_int_e4[i].valid && int_issue_alu_e4[i].valid) begin
            result_upd[s][int'(SLOT_ALU0)+i].ready = 1'b1;
            result_upd[s][int'(SLOT_ALU0)+i].data = int_issue_alu_e4[i].data;
            result_upd[s][int'(SLOT_ALU0)+i].invalid = operands_invalid(
              b.slot[int'(SLOT_ALU0)+i], operand[int'(SLOT_ALU0)+i], int'(SLOT_ALU0) + i);
          end
        end
        for (int k = int'(SLOT_MD); k <= int'(SLOT_FP1); k++) begin
          result_upd[s][k].invalid = operands_invalid(b.slot[k], operand[k], k);
          result_upd[s][k].pending = is_int_divide(b.slot[k]) || is_fp_divsqrt(b.slot[k]);
        end
        extra_upd[s].ctrl_taken = b.pred.taken;
        extra_upd[s].ctrl_target = b.pred.target;
        extra_upd[s].sys_b = operand[SLOT_ALU0][OPND_B].data;
      end

      // Resolved control transfer, one cycle after the bundle left E4
      if (s == int'(ST_E5) && int_issue_redirect.valid) begin
        extra_upd[s].ctrl_taken = int_issue_redirect.pc != b.pc_next;
        extra_upd[s].ctrl_target = int_issue_redirect.pc;
      end

      if (s == int'(ST_E6)) begin
        if (b.slot[SLOT_MD].valid && !is_int_divide(
            b.slot[SLOT_MD]
          ) && int_issue_mul_e6.valid && !stage_result[s][SLOT_MD].ready) begin
          result_upd[s][SLOT_MD].ready = 1'b1;
          result_upd[s][SLOT_MD].data = int_issue_mul_e6.data;
        end
      end

      if (s == int'(ST_E7)) begin
        for (int i = 0; i < NUM_FP; i++) begin
          if (b.slot[int'(SLOT_FP0)+i].valid && !is_fp_divsqrt(
              b.slot[int'(SLOT_FP0)+i]
            ) && fpu_issue_e7[i].valid && !stage_result[s][int'(SLOT_FP0)+i].ready) begin
            result_upd[s][int'(SLOT_FP0)+i].ready = 1'b1;
            result_upd[s][int'(SLOT_FP0)+i].data = fpu_issue_e7[i].data;
            result_upd[s][int'(SLOT_FP0)+i].flags = stage_result[s][int'(SLOT_FP0)+i].invalid ? '0 : fpu_issue_e7[i].flags;
          end
        end
      end

      // Pending loads
      for (int p = 0; p < NUM_LS; p++) begin
        if (return_target[s][p]) begin
          result_upd[s][p].pending = 1'b0;
          result_upd[s][p].ready = 1'b1;
          result_upd[s][p].data = lsu_issue_return.data;
          result_upd[s][p].invalid = stage_result[s][p].invalid | lsu_issue_return.data_invalid |
                                     (runahead_ctrl.active & lsu_issue_return.fault.valid);
          result_upd[s][p].fault = runahead_ctrl.active ? '0 : lsu_issue_return.fault;
        end
      end

      // Divide and FP divide or square root
      if (s >= int'(ST_E5) && valid[s]) begin
        if (stage_result[s][SLOT_MD].pending && int_issue_div.valid) begin
          result_upd[s][SLOT_MD].pending = 1'b0;
          result_upd[s][SLOT_MD].ready = 1'b1;
          result_upd[s][SLOT_MD].data = int_issue_div.data;
        end
        for (int k = int'(SLOT_FP0); k <= int'(SLOT_FP1); k++) begin
          if (stage_result[s][k].pending && fpu_issue_divsqrt.valid) begin
            result_upd[s][k].pending = 1'b0;
            result_upd[s][k].ready = 1'b1;
            result_upd[s][k].data = fpu_issue_divsqrt.data;
            result_upd[s][k].flags = stage_result[s][k].invalid ? '0 : fpu_issue_divsqrt.flags;
          end
        end
      end

      // Runahead entry turns the pending loads of the held bundle into
      // invalid results, and its consumers and the bypass read them as such
      if (held_stage[s] && runahead_ctrl.enter) begin
        for (int p = 0; p < NUM_LS; p++) begin
          if (result_upd[s][p].pending) begin
            result_upd[s][p].pending = 1'b0;
            result_upd[s][p].ready = 1'b1;
            result_upd[s][p].invalid = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stalls
  // ---------------------------------------------------------------------------

  logic w_complete;
  logic serial_in_flight;
  logic any_in_flight;

  always_comb begin
    serial_in_flight = 1'b0;
    any_in_flight = 1'b0;
    for (int s = 1; s < NUM_STAGES; s++) begin
      serial_in_flight = serial_in_flight | (valid[s] & stage_bundle[s].serialize);
      any_in_flight = any_in_flight | valid[s];
    end
  end

  // E4 and E5 stalls are kept apart from the stall vector for the held bundle
  assign stall_e4 = valid[ST_E4] &
                    (~(&ready_e4) |
                     (is_int_divide(e4_bundle.slot[SLOT_MD]) & (int_issue_div_busy | div_in_flight)) |
                     ((is_fp_divsqrt(e4_bundle.slot[SLOT_FP0]) | is_fp_divsqrt(e4_bundle.slot[SLOT_FP1])) &
                      (fpu_issue_divsqrt_busy | divsqrt_in_flight)));
  assign stall_e5 = valid[ST_E5] & ~(&ready_e5);

  always_comb begin
    stage_stall = '0;
    stage_stall[ST_IS] = valid[ST_IS] & (serial_in_flight | (is_bundle.serialize & any_in_flight));
    stage_stall[ST_E1] = valid[ST_E1] & ~(&ready_e1);
    stage_stall[ST_E2] = valid[ST_E2] & lsu_issue_status.e2_stall;
    stage_stall[ST_E3] = valid[ST_E3] & lsu_issue_status.e3_stall;
    stage_stall[ST_E4] = stall_e4;
    stage_stall[ST_E5] = stall_e5;
    stage_stall[ST_W] = valid[ST_W] & (~w_complete | commit_issue_ctrl.w_hold);
  end

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  /* verilator lint_off WIDTHCONCAT */
  // Reset of the wide stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bundle_q <= '0;
      extra_q <= '0;
    end else begin
      for (int s = 1; s < NUM_STAGES; s++) begin
        if (!hold[s]) begin
          bundle_q[s] <= stage_bundle[s-1];
          extra_q[s] <= extra_upd[s-1];
        end else begin
          extra_q[s] <= extra_upd[s];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_q <= '0;
    end else begin
      for (int s = int'(ST_E3); s < NUM_STAGES; s++) begin
        if (!hold[s]) begin
          result_q[s] <= result_upd[s-1];
        end else begin
          result_q[s] <= result_upd[s];
        end
      end
    end
  end
  /* verilator lint_on WIDTHCONCAT */

  // ---------------------------------------------------------------------------
  // W stage
  // ---------------------------------------------------------------------------

  lod_issue_wb u_wb (
    .w_valid             (valid[ST_W]),
    .w_bundle            (stage_bundle[ST_W]),
    .w_result            (stage_result[ST_W]),
    .w_extra             (stage_extra[ST_W]),
    .w_region            (region[ST_W]),
    .commit_issue_ctrl   (commit_issue_ctrl),
    .guest_pc_data_w     (guest_pc_data_w),
    .guest_pc_register_w (guest_pc_register_w),
    .w_complete          (w_complete),
    .issue_commit_w      (issue_commit_w),
    .register_write_w    (register_write_w)
  );

  lod_issue_wr u_wr (
    .clk               (clk),
    .rst_n             (rst_n),
    .register_write_w  (register_write_w),
    .register_write_wr (register_write_wr)
  );

  always_comb begin
    issue_runahead.held_waiting_load = held_waiting_load & ~write_register_busy;
    issue_runahead.held_native = held_native;
    issue_runahead.held_stage = held_stage_index;
  end

endmodule
