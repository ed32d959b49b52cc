// W decision of the commit unit. It classifies the bundle at W, checks its
// CSR access and privileged instructions, and decides whether it retires,
// starts a sequence, traps, enters the firmware or rolls back. It also gives
// the exception cause, the CSR write, the register write mask and the flush,
// hold and commit point of that decision.
module lod_commit_decide
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  // W bundle and the context it runs in
  /* verilator lint_off UNUSEDSIGNAL */
  // Only some W fields and mstatus bits decide here
  input  w_bundle_t                w_bundle,
  input  mstatus_t                 csr_mstatus,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                     firmware_q,
  input  logic                     native_mode_q,
  input  logic                     native_checkpoint,
  input  priv_e                    access_priv,
  input  runahead_ctrl_t           runahead_ctrl,
  input  seq_state_e               seq_q,
  input  logic                     sb_empty,

  // CSR lookups of the W bundle
  input  logic                     std_hit_w,
  input  logic                     std_illegal_w,
  input  logic [XLEN-1:0]          std_rdata_w,
  input  logic [XLEN-1:0]          std_rmw_base_w,
  input  logic                     timer_hit_w,
  input  logic                     timer_illegal_w,
  input  logic [XLEN-1:0]          timer_rdata_w,
  input  logic                     dbt_hit_w,
  input  logic                     dbt_illegal_w,
  input  logic [XLEN-1:0]          dbt_rdata_w,

  // Interrupts and micro-interrupt requests
  input  logic                     irq_take,
  input  logic                     device_sent_w,
  input  logic                     wfi_wake,
  input  logic                     uint_request,
  input  logic                     native_enable,

  // Kind and class of the W bundle
  output logic                     guest_w,
  output logic                     translation_w,
  output logic                     point_kind_w,
  output logic                     mret_w,
  output logic                     sret_w,
  output logic                     wfi_w,
  output logic                     fence_i_w,
  output logic                     sfence_w,
  output logic                     tlc_inval_w,
  output logic                     tlb_flush_w,
  output logic                     icache_inval_w,
  output logic                     dcache_clean_w,

  // Outcome
  output logic                     take_irq_w,
  output logic                     exc_w,
  output logic                     code_uint_w,
  output logic                     partial_w,
  output logic                     event_rollback_w,
  output logic                     native_rollback_w,
  output logic                     runahead_native_w,
  output logic                     rollback_w,
  output logic                     trap_w,
  output logic                     fw_exc_w,
  output logic                     retire_full_w,
  output logic                     xret_w,
  output logic                     serial_w,
  output logic                     return_w,
  output logic                     seq_start_w,
  output logic                     flush_w,
  output logic                     hold_w,
  output logic                     commit_point_w,
  output logic                     commit_stores_w,
  output logic [7:0]               retire_count_w,
  output logic                     uint_take_w,
  output logic                     uint_entry_w,

  // Exception, CSR result and register writes
  output logic [CAUSE_W-1:0]       exc_cause_w,
  output logic [XLEN-1:0]          exc_tval_w,
  output logic [XLEN-1:0]          exc_epc_w,
  output logic [XLEN-1:0]          csr_rdata_w,
  output csr_write_t               csr_write_w,
  output logic [NUM_SLOTS-1:0]     write_mask_w,
  output logic                     csr_rd_valid_w
);

  assign guest_w = ~w_bundle.native;
  assign translation_w = w_bundle.native & ~firmware_q;
  assign point_kind_w = guest_w | firmware_q | w_bundle.commit.valid;

  // W bundle classes
  logic  w_ready;
  logic  suppress_w;
  logic  sys_w;
  logic  csr_op_w;
  logic  ecall_w;
  logic  ebreak_w;
  logic  fence_w;
  logic  firmware_op_w;
  logic  uint_return_w;
  logic  maintenance_w;

  assign w_ready = w_bundle.valid & w_bundle.complete;
  assign suppress_w = runahead_ctrl.active | runahead_ctrl.enter;
  assign sys_w = w_bundle.sys_valid & ~w_bundle.fault.valid;
  assign csr_op_w = sys_w & ((w_bundle.sys_op == SYS_CSRRW) | (w_bundle.sys_op == SYS_CSRRS)
                           | (w_bundle.sys_op == SYS_CSRRC));
  assign ecall_w = sys_w & (w_bundle.sys_op == SYS_ECALL);
  assign ebreak_w = sys_w & (w_bundle.sys_op == SYS_EBREAK);
  assign mret_w = sys_w & (w_bundle.sys_op == SYS_MRET);
  assign sret_w = sys_w & (w_bundle.sys_op == SYS_SRET);
  assign wfi_w = sys_w & (w_bundle.sys_op == SYS_WFI);
  assign fence_w = sys_w & (w_bundle.sys_op == SYS_FENCE);
  assign fence_i_w = sys_w & (w_bundle.sys_op == SYS_FENCE_I);
  assign sfence_w = sys_w & (w_bundle.sys_op == SYS_SFENCE_VMA);
  assign firmware_op_w = sys_w & ~(csr_op_w | ecall_w | ebreak_w | mret_w | sret_w | wfi_w
                                 | fence_w | fence_i_w | sfence_w);
  assign uint_return_w = firmware_op_w & (w_bundle.sys_op == SYS_UINT_RETURN);
  assign tlc_inval_w = firmware_op_w & (w_bundle.sys_op == SYS_TLC_INVAL);
  assign tlb_flush_w = firmware_op_w & (w_bundle.sys_op == SYS_TLB_FLUSH);
  assign icache_inval_w = firmware_op_w & (w_bundle.sys_op == SYS_ICACHE_INVAL);
  assign dcache_clean_w = firmware_op_w & (w_bundle.sys_op == SYS_DCACHE_CLEAN);
  assign maintenance_w = tlc_inval_w | tlb_flush_w | icache_inval_w | dcache_clean_w;

  // CSR access checks common to the standard and counter CSRs
  logic  csr_level_ok;
  logic  csr_read_only;
  logic  csr_generic_illegal;
  logic  csr_illegal_w;
  logic  [XLEN-1:0] csr_rmw_base_w;
  logic  [XLEN-1:0] csr_wdata_w;

  assign csr_level_ok = (access_priv >= w_bundle.csr_addr[9:8]);
  assign csr_read_only = (w_bundle.csr_addr[11:10] == 2'b11);
  assign csr_generic_illegal = ~csr_level_ok | (w_bundle.csr_write & csr_read_only);

  always_comb begin
    if (dbt_hit_w) begin
      csr_illegal_w = dbt_illegal_w | (w_bundle.csr_write & csr_read_only);
    end else if (std_hit_w) begin
      csr_illegal_w = std_illegal_w | csr_generic_illegal;
    end else if (timer_hit_w) begin
      csr_illegal_w = timer_illegal_w | csr_generic_illegal;
    end else begin
      csr_illegal_w = 1'b1;
    end
  end

  assign csr_rdata_w = (std_hit_w ? std_rdata_w : '0) | (timer_hit_w ? timer_rdata_w : '0)
                     | (dbt_hit_w ? dbt_rdata_w : '0);
  assign csr_rmw_base_w = std_hit_w ? std_rmw_base_w : csr_rdata_w;

  always_comb begin
    unique case (w_bundle.sys_op)
      SYS_CSRRS: csr_wdata_w = csr_rmw_base_w | w_bundle.sys_a;
      SYS_CSRRC: csr_wdata_w = csr_rmw_base_w & ~w_bundle.sys_a;
      default:   csr_wdata_w = w_bundle.sys_a;
    endcase
  end

  // Privileged instruction checks
  logic sys_illegal_w;

  assign sys_illegal_w = (csr_op_w & csr_illegal_w)
                       | (mret_w & (access_priv != PRIV_M))
                       | (sret_w & ((access_priv == PRIV_U) | ((access_priv == PRIV_S) & csr_mstatus.tsr)))
                       | (wfi_w & ((access_priv == PRIV_U) | ((access_priv == PRIV_S) & csr_mstatus.tw)))
                       | (sfence_w & ((access_priv == PRIV_U) | ((access_priv == PRIV_S) & csr_mstatus.tvm)))
                       | (firmware_op_w & ~(firmware_q & (uint_return_w | maintenance_w)));

  // Decision at W
  logic        decide_w;
  logic        fault_event_w;
  logic        fault_exc_w;
  logic        code_modified_w;
  logic        sys_exc_w;
  logic        plain_w;
  logic        retire_now_w;
  logic        seq_finish_w;
  logic        irq_w;

  assign decide_w = w_ready & (seq_q == SEQ_IDLE) & ~suppress_w & ~runahead_ctrl.exit;
  assign irq_w = irq_take & ~device_sent_w;
  assign fault_event_w = w_bundle.fault.valid & w_bundle.fault.cause[CAUSE_W-1];
  assign fault_exc_w = w_bundle.fault.valid & ~w_bundle.fault.cause[CAUSE_W-1];
  assign code_modified_w = fault_event_w & (w_bundle.fault.cause == EVT_CODE_MODIFIED);
  assign sys_exc_w = sys_illegal_w | ecall_w | ebreak_w;

  // Guest bundles trap precisely. A guest store to a translated page enters
  // the firmware instead, and the other internal events roll back. No
  // interrupt is taken in front of a bundle whose device read has been sent,
  // because its replay would read the device again. The interrupt waits for
  // the next bundle.
  assign take_irq_w = decide_w & guest_w & irq_w;
  assign exc_w = decide_w & guest_w & ~irq_w & ~fault_event_w & (fault_exc_w | sys_exc_w);
  assign code_uint_w = decide_w & guest_w & ~irq_w & code_modified_w;
  assign partial_w = ((exc_w & fault_exc_w) | code_uint_w) & w_bundle.fault_seq;
  assign event_rollback_w = decide_w & guest_w & ~irq_w & fault_event_w & ~code_modified_w;

  // A translation rolls back on any fault and on an interrupt
  assign native_rollback_w = decide_w & translation_w & (irq_w | w_bundle.fault.valid | sys_exc_w);

  // Firmware context never rolls back; interrupts are held there
  assign fw_exc_w = decide_w & firmware_q & (w_bundle.fault.valid | sys_exc_w);

  // A runahead exit goes back to the native checkpoint unless an interrupt
  // ended it; the exit comes one cycle after the interrupt request it saw.
  // The mode is taken at entry, because the bundles that pass W in runahead
  // may have left the region through its exit.
  logic irq_take_q;
  logic runahead_native_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_take_q <= 1'b0;
      runahead_native_q <= 1'b0;
    end else begin
      irq_take_q <= irq_take;
      if (runahead_ctrl.enter) begin
        runahead_native_q <= native_mode_q & native_checkpoint;
      end
    end
  end

  assign runahead_native_w = runahead_ctrl.exit & runahead_native_q & ~irq_take_q & ~irq_take;
  assign rollback_w = runahead_ctrl.exit | event_rollback_w | native_rollback_w;
  assign trap_w = take_irq_w | exc_w;

  // Bundles that pass W without an exception or interrupt
  assign plain_w = decide_w & ~(irq_w & ~firmware_q) & ~w_bundle.fault.valid & ~sys_exc_w;

  // Sequences start for FENCE with stores left, FENCE.I, SFENCE.VMA, WFI
  // without a wake-up and the firmware maintenance operations
  assign seq_start_w = plain_w & ((fence_w & ~sb_empty) | fence_i_w | sfence_w
                                | (wfi_w & ~wfi_wake) | maintenance_w);
  assign retire_now_w = plain_w & ~seq_start_w;
  assign seq_finish_w = (seq_q == SEQ_RETIRE) | ((seq_q == SEQ_WFI) & wfi_wake);
  assign retire_full_w = retire_now_w | seq_finish_w;
  assign xret_w = retire_now_w & (mret_w | sret_w);
  assign return_w = retire_now_w & uint_return_w;
  assign serial_w = (retire_now_w & ((csr_op_w & w_bundle.csr_write) | fence_w | wfi_w)) | seq_finish_w;

  // Micro-interrupt requests wait for a commit point that retires without a
  // flush of its own
  assign uint_take_w = retire_now_w & point_kind_w & ~firmware_q & uint_request
                     & native_enable & ~(xret_w | serial_w | return_w);
  assign uint_entry_w = uint_take_w | code_uint_w;

  assign flush_w = trap_w | xret_w | serial_w | rollback_w | return_w | fw_exc_w | uint_entry_w;
  assign hold_w = seq_start_w | ((seq_q != SEQ_IDLE) & ~seq_finish_w);
  assign commit_point_w = (retire_full_w & point_kind_w) | trap_w | code_uint_w | fw_exc_w;
  assign commit_stores_w = (retire_full_w & point_kind_w) | partial_w;

  always_comb begin
    if (retire_full_w & guest_w) begin
      retire_count_w = {6'd0, w_bundle.guest_count};
    end else if (retire_full_w & translation_w & w_bundle.commit.valid) begin
      retire_count_w = w_bundle.commit.guest_count;
    end else if (partial_w) begin
      retire_count_w = 8'd1;
    end else begin
      retire_count_w = 8'd0;
    end
  end

  // Exception cause, value and PC
  always_comb begin
    exc_cause_w = w_bundle.fault.cause;
    exc_tval_w = w_bundle.fault.tval;
    if (!w_bundle.fault.valid) begin
      if (sys_illegal_w) begin
        exc_cause_w = EXC_ILLEGAL_INST;
        exc_tval_w = {32'd0, w_bundle.fault_inst};
      end else if (ecall_w) begin
        unique case (access_priv)
          PRIV_U:  exc_cause_w = EXC_ECALL_U;
          PRIV_S:  exc_cause_w = EXC_ECALL_S;
          default: exc_cause_w = EXC_ECALL_M;
        endcase
        exc_tval_w = '0;
      end else begin
        exc_cause_w = EXC_BREAKPOINT;
        exc_tval_w = w_bundle.pc;
      end
    end
  end

  assign exc_epc_w = (w_bundle.fault.valid & w_bundle.fault_seq) ? w_bundle.pc_second : w_bundle.pc;

  // CSR write of a retiring CSR instruction
  assign csr_write_w.valid = retire_now_w & csr_op_w & w_bundle.csr_write;
  assign csr_write_w.addr = w_bundle.csr_addr;
  assign csr_write_w.data = csr_wdata_w;

  // Register write mask and CSR result
  logic [NUM_SLOTS-1:0] valid_writes_w;
  logic [NUM_SLOTS-1:0] first_writes_w;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      valid_writes_w[s] = w_bundle.writes[s].valid;
      first_writes_w[s] = w_bundle.writes[s].valid & ~w_bundle.writes[s].seq;
    end
  end

  always_comb begin
    if (rollback_w) begin
      write_mask_w = '0;
    end else if ((suppress_w & w_ready) | retire_full_w) begin
      write_mask_w = valid_writes_w;
    end else if (partial_w) begin
      write_mask_w = first_writes_w;
    end else begin
      write_mask_w = '0;
    end
  end

  assign csr_rd_valid_w = ~rollback_w & csr_op_w & ((suppress_w & w_ready) | retire_now_w);

endmodule
