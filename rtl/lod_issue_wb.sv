// W stage: the bundle as commit sees it, and the register file writes
module lod_issue_wb
  import lod_pkg::*;
  import lod_issue_pkg::*;
(
  input  logic                          w_valid,
  /* verilator lint_off UNUSEDSIGNAL */
  // Prediction and serialize bits are done with by W
  input  bundle_t                       w_bundle,
  /* verilator lint_on UNUSEDSIGNAL */
  input  result_t [NUM_SLOTS-1:0]       w_result,
  input  stage_extra_t                  w_extra,
  input  logic [REGION_W-1:0]           w_region,
  /* verilator lint_off UNUSEDSIGNAL */
  // Flush, restore and region reset act on the other stages
  input  commit_ctrl_t                  commit_issue_ctrl,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [XLEN-1:0]               guest_pc_data_w,
  output logic [REG_W-1:0]              guest_pc_register_w,
  output logic                          w_complete,
  output w_bundle_t                     issue_commit_w,
  output reg_write_t [NUM_SLOTS-1:0]    register_write_w
);

  reg_write_t [NUM_SLOTS-1:0] writes;
  /* verilator lint_off UNUSEDSIGNAL */
  // The system micro-op gives its opcode, registers and CSR address
  uop_t                       sys_uop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       write_enable;

  // Slot writes
  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      writes[k].valid = writes_register(w_bundle.slot[k]) && !w_result[k].fault.valid;
      writes[k].seq = w_bundle.slot[k].seq;
      writes[k].rd_type = w_bundle.slot[k].rd_type;
      writes[k].rd = w_bundle.slot[k].rd;
      writes[k].data = w_result[k].data;
      writes[k].data_invalid = w_result[k].invalid;
    end
  end

  always_comb begin
    w_complete = 1'b1;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (w_bundle.slot[k].valid && !w_result[k].ready) begin
        w_complete = 1'b0;
      end
    end
  end

  // Register file writes after commit's answer
  assign write_enable = w_valid & w_complete & ~commit_issue_ctrl.w_hold;

  always_comb begin
    for (int k = 0; k < NUM_SLOTS; k++) begin
      register_write_w[k] = writes[k];
      register_write_w[k].valid = writes[k].valid & write_enable & commit_issue_ctrl.write_mask[k];
    end
    if (commit_issue_ctrl.csr_rd_valid) begin
      register_write_w[SLOT_ALU0].data = commit_issue_ctrl.csr_rdata;
      register_write_w[SLOT_ALU0].data_invalid = 1'b0;
    end
  end

  // Guest PC register after this bundle's own writes
  assign guest_pc_register_w = w_bundle.commit.guest_pc_reg;

  logic [XLEN-1:0] commit_guest_pc;
  always_comb begin
    commit_guest_pc = guest_pc_data_w;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (writes[k].valid && writes[k].rd_type == RT_INT && writes[k].rd == guest_pc_register_w) begin
        commit_guest_pc = writes[k].data;
      end
    end
  end

  // Oldest fault: lower seq first, then decode, LS0, LS1
  excp_t       fault;
  logic        fault_seq;
  always_comb begin
    fault = '0;
    fault_seq = 1'b0;
    for (int seq = 1; seq >= 0; seq--) begin
      if (w_result[SLOT_LS1].fault.valid && w_bundle.slot[SLOT_LS1].seq == 1'(seq)) begin
        fault = w_result[SLOT_LS1].fault;
        fault_seq = 1'(seq);
      end
      if (w_result[SLOT_LS0].fault.valid && w_bundle.slot[SLOT_LS0].seq == 1'(seq)) begin
        fault = w_result[SLOT_LS0].fault;
        fault_seq = 1'(seq);
      end
      if (w_bundle.fault.valid && w_bundle.fault_seq == 1'(seq)) begin
        fault = w_bundle.fault;
        fault_seq = 1'(seq);
      end
    end
  end

  // System micro-op in ALU0
  assign sys_uop = w_bundle.slot[SLOT_ALU0];

  logic sys_valid;
  logic csr_op;
  assign sys_valid = sys_uop.valid && sys_uop.unit == UNIT_SYS;
  assign csr_op = sys_valid && (sys_uop.op == OP_W'(SYS_CSRRW) || sys_uop.op == OP_W'(SYS_CSRRS) ||
                                sys_uop.op == OP_W'(SYS_CSRRC));

  always_comb begin
    logic       has_store;
    logic [4:0] fflags;
    logic       fp_dirty;

    has_store = 1'b0;
    fflags = '0;
    fp_dirty = 1'b0;
    for (int k = 0; k < NUM_SLOTS; k++) begin
      if (writes_memory(w_bundle.slot[k])) begin
        has_store = 1'b1;
      end
      if (w_bundle.slot[k].valid && w_bundle.slot[k].unit == UNIT_FPU) begin
        fp_dirty = 1'b1;
        fflags = fflags | w_result[k].flags;
      end
      if (writes[k].valid && writes[k].rd_type == RT_FP) begin
        fp_dirty = 1'b1;
      end
    end

    issue_commit_w = '0;
    issue_commit_w.valid = w_valid;
    issue_commit_w.complete = w_complete;
    issue_commit_w.native = w_bundle.native;
    issue_commit_w.region = w_region;
    issue_commit_w.pc = w_bundle.pc;
    issue_commit_w.pc_second = w_bundle.pc_second;
    issue_commit_w.pc_next = w_bundle.pc_next;
    issue_commit_w.guest_count = w_bundle.guest_count;
    issue_commit_w.commit = w_bundle.commit;
    issue_commit_w.commit_guest_pc = commit_guest_pc;
    issue_commit_w.fault = fault;
    issue_commit_w.fault_seq = fault_seq;
    issue_commit_w.fault_inst = fault_seq ? w_bundle.inst_second : w_bundle.inst_first;
    issue_commit_w.has_store = has_store;
    issue_commit_w.has_ctrl = w_bundle.has_ctrl;
    issue_commit_w.ctrl_target = w_extra.ctrl_target;
    issue_commit_w.ctrl_taken = w_extra.ctrl_taken;
    issue_commit_w.sys_valid = sys_valid;
    issue_commit_w.sys_op = sys_op_e'(sys_uop.op);
    issue_commit_w.csr_addr = sys_uop.imm[CSR_ADDR_W-1:0];
    issue_commit_w.csr_read = csr_op && (sys_uop.op != OP_W'(SYS_CSRRW) ||
                                         (sys_uop.rd_type == RT_INT && sys_uop.rd != '0));
    issue_commit_w.csr_write = csr_op && (sys_uop.op == OP_W'(SYS_CSRRW) || sys_uop.rs1 != '0);
    issue_commit_w.sys_a = w_result[SLOT_ALU0].data;
    issue_commit_w.sys_b = w_extra.sys_b;
    issue_commit_w.fflags = fflags;
    issue_commit_w.fp_dirty = fp_dirty;
    issue_commit_w.writes = writes;
    issue_commit_w.ctrl_exit = w_bundle.native && w_bundle.has_ctrl && (w_bundle.pred.kind == CT_EXIT);
    issue_commit_w.sys_rs1_zero = sys_uop.rs1 == '0;
  end

endmodule
