// Integer execution: two ALUs, branch resolution, multiplier and divider
//
// The ALUs and the branch compare work on the E4 requests from issue. A
// control transfer is resolved in the cycle its bundle leaves E4 and the
// outcome is registered, so the redirect and the predictor update appear one
// cycle later, while the branch bundle sits in E5.
module lod_int
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // No integer operation depends on the CSR configuration
  input  csr_cfg_t csr_cfg,
  /* verilator lint_on UNUSEDSIGNAL */
  input  pipe_ctrl_t issue_pipe,
  input  int_req_t [2:0] issue_int_e4,
  output int_result_t [1:0] int_issue_alu_e4,
  output int_result_t int_issue_mul_e6,
  output int_result_t int_issue_div,
  output logic int_issue_div_busy,
  output redirect_t int_issue_redirect,
  output bpu_update_t int_bpu_update,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the runahead state is needed here
  input  runahead_ctrl_t runahead_ctrl
  /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int unsigned REQ_MD = 2;

  // ALUs
  for (genvar i = 0; i < NUM_ALU; i++) begin : g_alu
    logic [XLEN-1:0] result;

    lod_int_alu u_alu (
      .req    (issue_int_e4[i]),
      .result (result)
    );

    assign int_issue_alu_e4[i].valid = issue_int_e4[i].valid &&
                                       (issue_int_e4[i].uop.unit == UNIT_ALU ||
                                        issue_int_e4[i].uop.unit == UNIT_SYS);
    assign int_issue_alu_e4[i].data = result;
  end

  // Multiplier and divider
  lod_int_mul u_mul (
    .clk              (clk),
    .rst_n            (rst_n),
    .issue_pipe       (issue_pipe),
    .req              (issue_int_e4[REQ_MD]),
    .int_issue_mul_e6 (int_issue_mul_e6)
  );

  lod_int_div u_div (
    .clk                (clk),
    .rst_n              (rst_n),
    .issue_pipe         (issue_pipe),
    .req                (issue_int_e4[REQ_MD]),
    .int_issue_div      (int_issue_div),
    .int_issue_div_busy (int_issue_div_busy)
  );

  // ---------------------------------------------------------------------------
  // Branch resolution
  // ---------------------------------------------------------------------------

  /* verilator lint_off UNUSEDSIGNAL */
  // Only the opcode fields of the micro-op matter
  function automatic logic is_control(input uop_t uop);
    return uop.valid && uop.unit == UNIT_ALU && uop.op >= OP_W'(ALU_BEQ) && uop.op <= OP_W'(ALU_EXIT);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic is_link(input logic [REG_W-1:0] register);
    return register == REG_W'(1) || register == REG_W'(5);
  endfunction

  typedef struct packed {
    logic             valid;
    logic             mispredict;
    logic             exit;
    logic             native;
    logic [XLEN-1:0]  pc;
    logic [XLEN-1:0]  pc_next;
    ctrl_kind_e       kind;
    logic             taken;
    logic [XLEN-1:0]  target;
    logic [XLEN-1:0]  actual_next;
    bpu_meta_t        meta;
  } resolve_t;

  logic     leave_e4;
  resolve_t resolve_e4;
  resolve_t resolve_e5_q;

  assign leave_e4 = issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];

  always_comb begin
    int_req_t        req;
    logic [XLEN-1:0] imm;
    logic [XLEN-1:0] jump_base;
    logic            condition;
    logic [XLEN-1:0] predicted_next;
    logic            predicted_exit;
    logic            follow_prediction;

    // At most one control transfer per bundle
    req = issue_int_e4[1];
    if (is_control(issue_int_e4[0].uop)) begin
      req = issue_int_e4[0];
    end

    imm = {{(XLEN - 32){req.uop.imm[31]}}, req.uop.imm};
    jump_base = req.a + imm;

    case (alu_op_e'(req.uop.op))
      ALU_BEQ:  condition = req.a == req.b;
      ALU_BNE:  condition = req.a != req.b;
      ALU_BLT:  condition = $signed(req.a) < $signed(req.b);
      ALU_BGE:  condition = $signed(req.a) >= $signed(req.b);
      ALU_BLTU: condition = req.a < req.b;
      ALU_BGEU: condition = req.a >= req.b;
      default:  condition = 1'b1;
    endcase

    resolve_e4 = '0;
    resolve_e4.valid = leave_e4 && req.valid && is_control(req.uop);
    resolve_e4.exit = req.uop.op == OP_W'(ALU_EXIT);
    resolve_e4.native = req.native;
    resolve_e4.pc = req.pc;
    resolve_e4.pc_next = req.pc_next;
    resolve_e4.meta = req.pred.meta;
    resolve_e4.taken = condition;

    case (alu_op_e'(req.uop.op))
      ALU_JAL: begin
        resolve_e4.kind = is_link(req.uop.rd) && req.uop.rd_type == RT_INT ? CT_CALL : CT_JAL;
        resolve_e4.target = req.pc + imm;
      end
      ALU_JALR: begin
        if (is_link(req.uop.rd) && req.uop.rd_type == RT_INT) begin
          resolve_e4.kind = CT_CALL;
        end else if (is_link(req.uop.rs1) && (req.uop.rd_type != RT_INT || req.uop.rd == '0)) begin
          resolve_e4.kind = CT_RETURN;
        end else begin
          resolve_e4.kind = CT_JALR;
        end
        resolve_e4.target = jump_base & ~XLEN'(1);
      end
      ALU_EXIT: begin
        resolve_e4.kind = is_link(req.uop.rs1) && req.uop.rs1_type == RT_INT ? CT_EXIT_RETURN
                                                                             : CT_EXIT;
        resolve_e4.target = jump_base & ~XLEN'(1);
      end
      default: begin
        resolve_e4.kind = CT_BRANCH;
        resolve_e4.target = req.pc + imm;
      end
    endcase

    // In runahead a transfer that depends on an invalid register keeps its prediction
    follow_prediction = runahead_ctrl.active && (req.a_invalid || req.b_invalid);
    if (follow_prediction) begin
      resolve_e4.taken = req.pred.taken;
      if (req.pred.taken) begin
        resolve_e4.target = req.pred.target;
      end
    end

    // Fetch left native mode after the bundle when it predicted an exit, and
    // the program does when the transfer is one
    predicted_next = req.pred.taken ? req.pred.target : req.pc_next;
    predicted_exit = req.pred.taken && req.pred.exit;
    resolve_e4.actual_next = resolve_e4.taken ? resolve_e4.target : req.pc_next;
    resolve_e4.mispredict = resolve_e4.actual_next != predicted_next
                            || (resolve_e4.exit && resolve_e4.taken) != predicted_exit;
    if (follow_prediction) begin
      resolve_e4.exit = 1'b0;
      resolve_e4.mispredict = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resolve_e5_q <= '0;
    end else begin
      resolve_e5_q <= resolve_e4;
    end
  end

  // A commit flush in the same cycle (a rollback or runahead exit) kills the
  // branch bundle in E5, and its redirect and predictor update are dropped, so
  // the predictor restores from its checkpoint instead of being repaired from a
  // dead branch.
  logic resolve_live_e5;

  assign resolve_live_e5 = resolve_e5_q.valid & ~issue_pipe.kill[ST_E5];

  always_comb begin
    int_issue_redirect = '0;
    int_issue_redirect.valid = resolve_live_e5 & resolve_e5_q.mispredict;
    int_issue_redirect.cause = resolve_e5_q.exit ? RD_EXIT : RD_MISPREDICT;
    int_issue_redirect.native = resolve_e5_q.exit ? 1'b0 : resolve_e5_q.native;
    int_issue_redirect.no_lookup = 1'b0;
    int_issue_redirect.pc = resolve_e5_q.actual_next;

    int_bpu_update.valid = resolve_live_e5;
    int_bpu_update.native = resolve_e5_q.native;
    int_bpu_update.pc = resolve_e5_q.pc;
    int_bpu_update.pc_next = resolve_e5_q.pc_next;
    int_bpu_update.kind = resolve_e5_q.kind;
    int_bpu_update.taken = resolve_e5_q.taken;
    int_bpu_update.target = resolve_e5_q.target;
    int_bpu_update.mispredict = resolve_e5_q.mispredict;
    int_bpu_update.meta = resolve_e5_q.meta;
  end

endmodule
