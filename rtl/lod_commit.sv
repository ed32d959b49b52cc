// Commit unit. The W decision says whether the bundle at W retires, waits,
// traps, enters the firmware or rolls back, and this level turns it into the
// register write mask, the CSR result, the flush, the fetch redirect and the
// checkpoint update. Memory-side system instructions and firmware operations
// run in the sequence machine while W holds, and a runahead exit is performed
// as a rollback.
module lod_commit
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [PADDR_W-1:0] boot_address,
  input  logic [XLEN-1:0] hart_id,
  input  logic [XLEN-1:0] time_value,
  input  logic m_external_irq,
  input  logic s_external_irq,
  input  logic m_software_irq,
  output csr_cfg_t csr_cfg,
  input  w_bundle_t issue_commit_w,
  output commit_ctrl_t commit_issue_ctrl,
  output redirect_t commit_issue_redirect,
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] issue_commit_regs_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] issue_commit_regs_f,
  output retire_t commit_retire,
  output commit_lsu_t commit_lsu_ctrl,
  /* verilator lint_off UNUSEDSIGNAL */
  // Sequences wait on the store buffer being empty, not on drain_done
  input  lsu_commit_t lsu_commit_status,
  input  lsu_status_t lsu_issue_status,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic lsu_commit_device_sent_w,
  output commit_mmu_t commit_mmu_ctrl,
  input  logic mmu_commit_done,
  output commit_fetch_t commit_fetch_ctrl,
  output logic [PADDR_W-1:0] commit_fetch_boot_pc,
  input  logic fetch_commit_done,
  input  logic fetch_commit_lookup_error,
  input  uint_req_t bpu_commit_uint,
  output logic commit_bpu_uint_ack,
  input  logic biu_commit_bus_error,
  input  runahead_ctrl_t runahead_ctrl,
  output commit_runahead_t commit_runahead
);

  // Interrupt inputs, registered so that reset masks them
  logic irq_m_external_q;
  logic irq_s_external_q;
  logic irq_m_software_q;
  logic bus_error_q;
  logic lookup_error_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_m_external_q <= 1'b0;
      irq_s_external_q <= 1'b0;
      irq_m_software_q <= 1'b0;
      bus_error_q <= 1'b0;
      lookup_error_q <= 1'b0;
    end else begin
      irq_m_external_q <= m_external_irq;
      irq_s_external_q <= s_external_irq;
      irq_m_software_q <= m_software_irq;
      bus_error_q <= biu_commit_bus_error | lsu_commit_status.store_bus_error;
      lookup_error_q <= fetch_commit_lookup_error;
    end
  end

  // Boot PC
  // boot_address is sampled once, at the first clock edge after reset. Fetch
  // starts from this register and the shadow PC loads it a cycle later, so
  // fetch and commit agree whatever the input does afterwards.
  logic               boot_sample_q;
  logic               boot_q;
  logic [PADDR_W-1:0] boot_pc_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_sample_q <= 1'b1;
      boot_pc_q <= '0;
    end else if (boot_sample_q) begin
      boot_sample_q <= 1'b0;
      boot_pc_q <= boot_address;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boot_q <= 1'b0;
    end else begin
      boot_q <= boot_sample_q;
    end
  end

  assign commit_fetch_boot_pc = boot_pc_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // Only some W fields decide here; frm is taken from fcsr
  w_bundle_t                     w_bundle;
  logic [FCSR_W-1:0]             csr_fcsr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XLEN-1:0]               dbt_uint_vector;
  logic [XLEN-1:0]               dbt_firmware_vector;

  // Commit blocks
  priv_e                         csr_priv;
  priv_e                         csr_priv_next;
  mstatus_t                      csr_mstatus;
  logic [FCSR_W-1:0]             csr_fcsr_next;
  logic [IRQ_W-1:0]              csr_mip;
  logic [IRQ_W-1:0]              csr_mie;
  logic [IRQ_W-1:0]              csr_mideleg;
  logic [XLEN-1:0]               csr_medeleg;
  logic [XLEN-1:0]               csr_mtvec;
  logic [XLEN-1:0]               csr_stvec;
  logic [XLEN-1:0]               csr_mepc;
  logic [XLEN-1:0]               csr_sepc;
  logic [NUM_COUNTERS-1:0]       csr_mcounteren;
  logic [NUM_COUNTERS-1:0]       csr_scounteren;
  logic                          csr_stce;
  logic [3:0]                    csr_satp_mode;
  logic [ASID_W-1:0]             csr_satp_asid;
  logic [SATP_PPN_W-1:0]         csr_satp_ppn;
  logic                          std_hit_w;
  logic                          std_illegal_w;
  logic [XLEN-1:0]               std_rdata_w;
  logic [XLEN-1:0]               std_rmw_base_w;
  logic                          timer_hit_w;
  logic                          timer_illegal_w;
  logic [XLEN-1:0]               timer_rdata_w;
  logic                          timer_m_pending;
  logic                          timer_s_pending;
  logic                          dbt_hit_w;
  logic                          dbt_illegal_w;
  logic [XLEN-1:0]               dbt_rdata_w;
  logic                          bus_error_pending;
  logic [XLEN-1:0]               dbt_ctrl;
  logic [15:0]                   dbt_hot_threshold;
  logic [15:0]                   dbt_flip_interval;
  logic [15:0]                   dbt_miss_timer;
  logic [PADDR_W-1:0]            dbt_tc_base;
  logic [PADDR_W-1:0]            dbt_tc_mask;
  logic [PADDR_W-1:0]            dbt_hash_base;
  logic [4:0]                    dbt_hash_size_log2;
  logic [PADDR_W-1:0]            dbt_bitmap_base;
  logic                          dbt_prefetch_enable;
  logic [PF_DISTANCE_W-1:0]      dbt_prefetch_distance;
  logic [PF_LIMIT_W-1:0]         dbt_prefetch_limit;
  logic                          satp_write_w;
  logic                          irq_take;
  logic [CAUSE_W-1:0]            irq_cause;
  logic                          irq_to_supervisor;
  logic [XLEN-1:0]               irq_vector;
  logic                          wfi_wake;
  logic [CAUSE_W-1:0]            exc_cause_w;
  logic                          exc_to_supervisor;
  logic [XLEN-1:0]               exc_vector;
  logic [FCSR_W-1:0]             shadow_fcsr;
  priv_e                         shadow_priv;
  logic [XLEN-1:0]               shadow_pc;
  logic [XLEN-1:0]               shadow_native;
  logic                          firmware;
  logic                          firmware_q;
  logic                          native_mode_q;
  logic                          sw_uint_pending;
  logic [XLEN-1:0]               sw_uint_address;
  logic [XLEN-1:0]               resume_pc;
  logic [RESUME_MODE_W-1:0]      resume_mode;
  priv_e                         resume_priv;
  priv_e                         access_priv;

  assign w_bundle = issue_commit_w;
  assign firmware = firmware_q;
  assign access_priv = firmware_q ? PRIV_M : csr_priv;
  assign resume_priv = priv_e'(resume_mode[RESUME_MODE_W-1:1]);

  // W decision
  /* verilator lint_off UNUSEDSIGNAL */
  // Watched by the bound checker
  logic                     point_kind_w;
  logic                     exc_w;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                     guest_w;
  logic                     translation_w;
  logic                     mret_w;
  logic                     sret_w;
  logic                     wfi_w;
  logic                     fence_i_w;
  logic                     sfence_w;
  logic                     tlc_inval_w;
  logic                     tlb_flush_w;
  logic                     icache_inval_w;
  logic                     dcache_clean_w;
  logic                     take_irq_w;
  logic                     code_uint_w;
  logic                     partial_w;
  logic                     event_rollback_w;
  logic                     native_rollback_w;
  logic                     runahead_native_w;
  logic                     rollback_w;
  logic                     trap_w;
  logic                     fw_exc_w;
  logic                     retire_full_w;
  logic                     xret_w;
  logic                     serial_w;
  logic                     return_w;
  logic                     seq_start_w;
  logic                     flush_w;
  logic                     hold_w;
  logic                     commit_point_w;
  logic                     commit_stores_w;
  logic [7:0]               retire_count_w;
  logic                     uint_take_w;
  logic                     uint_entry_w;
  logic [XLEN-1:0]          exc_tval_w;
  logic [XLEN-1:0]          exc_epc_w;
  logic [XLEN-1:0]          csr_rdata_w;
  csr_write_t               csr_write_w;
  logic [NUM_SLOTS-1:0]     write_mask_w;
  logic                     csr_rd_valid_w;
  logic                     native_checkpoint;
  seq_state_e               seq_q;
  logic [GENERATION_W-1:0]  generation_q;

  assign native_checkpoint = ~shadow_native[0];

  lod_commit_decide u_decide (
    .clk               (clk),
    .rst_n             (rst_n),
    .w_bundle          (w_bundle),
    .csr_mstatus       (csr_mstatus),
    .firmware_q        (firmware_q),
    .native_mode_q     (native_mode_q),
    .native_checkpoint (native_checkpoint),
    .access_priv       (access_priv),
    .runahead_ctrl     (runahead_ctrl),
    .seq_q             (seq_q),
    .sb_empty          (lsu_issue_status.sb_empty),
    .std_hit_w         (std_hit_w),
    .std_illegal_w     (std_illegal_w),
    .std_rdata_w       (std_rdata_w),
    .std_rmw_base_w    (std_rmw_base_w),
    .timer_hit_w       (timer_hit_w),
    .timer_illegal_w   (timer_illegal_w),
    .timer_rdata_w     (timer_rdata_w),
    .dbt_hit_w         (dbt_hit_w),
    .dbt_illegal_w     (dbt_illegal_w),
    .dbt_rdata_w       (dbt_rdata_w),
    .irq_take          (irq_take),
    .device_sent_w     (lsu_commit_device_sent_w),
    .wfi_wake          (wfi_wake),
    .uint_request      (sw_uint_pending | bpu_commit_uint.valid),
    .native_enable     (dbt_ctrl[DBT_CTRL_NATIVE]),
    .guest_w           (guest_w),
    .translation_w     (translation_w),
    .point_kind_w      (point_kind_w),
    .mret_w            (mret_w),
    .sret_w            (sret_w),
    .wfi_w             (wfi_w),
    .fence_i_w         (fence_i_w),
    .sfence_w          (sfence_w),
    .tlc_inval_w       (tlc_inval_w),
    .tlb_flush_w       (tlb_flush_w),
    .icache_inval_w    (icache_inval_w),
    .dcache_clean_w    (dcache_clean_w),
    .take_irq_w        (take_irq_w),
    .exc_w             (exc_w),
    .code_uint_w       (code_uint_w),
    .partial_w         (partial_w),
    .event_rollback_w  (event_rollback_w),
    .native_rollback_w (native_rollback_w),
    .runahead_native_w (runahead_native_w),
    .rollback_w        (rollback_w),
    .trap_w            (trap_w),
    .fw_exc_w          (fw_exc_w),
    .retire_full_w     (retire_full_w),
    .xret_w            (xret_w),
    .serial_w          (serial_w),
    .return_w          (return_w),
    .seq_start_w       (seq_start_w),
    .flush_w           (flush_w),
    .hold_w            (hold_w),
    .commit_point_w    (commit_point_w),
    .commit_stores_w   (commit_stores_w),
    .retire_count_w    (retire_count_w),
    .uint_take_w       (uint_take_w),
    .uint_entry_w      (uint_entry_w),
    .exc_cause_w       (exc_cause_w),
    .exc_tval_w        (exc_tval_w),
    .exc_epc_w         (exc_epc_w),
    .csr_rdata_w       (csr_rdata_w),
    .csr_write_w       (csr_write_w),
    .write_mask_w      (write_mask_w),
    .csr_rd_valid_w    (csr_rd_valid_w)
  );

  trap_entry_t trap_entry_w;

  always_comb begin
    trap_entry_w.valid = trap_w;
    trap_entry_w.is_interrupt = take_irq_w;
    trap_entry_w.to_supervisor = take_irq_w ? irq_to_supervisor : exc_to_supervisor;
    trap_entry_w.cause = take_irq_w ? irq_cause : exc_cause_w;
    trap_entry_w.epc = take_irq_w ? w_bundle.pc : exc_epc_w;
    trap_entry_w.tval = take_irq_w ? '0 : exc_tval_w;
  end

  // Sequences of the memory-side system instructions
  logic seq_lsu_drain;
  logic seq_lsu_clean_all;
  logic seq_lsu_clean_line;

  lod_commit_seq u_seq (
    .clk               (clk),
    .rst_n             (rst_n),
    .seq_start_w       (seq_start_w),
    .wfi_w             (wfi_w),
    .fence_i_w         (fence_i_w),
    .sfence_w          (sfence_w),
    .tlb_flush_w       (tlb_flush_w),
    .icache_inval_w    (icache_inval_w),
    .dcache_clean_w    (dcache_clean_w),
    .tlc_inval_w       (tlc_inval_w),
    .uint_entry_w      (uint_entry_w),
    .w_bundle          (w_bundle),
    .sb_empty          (lsu_issue_status.sb_empty),
    .clean_done        (lsu_commit_status.clean_done),
    .fetch_done        (fetch_commit_done),
    .mmu_done          (mmu_commit_done),
    .wfi_wake          (wfi_wake),
    .seq_q             (seq_q),
    .generation_q      (generation_q),
    .lsu_drain         (seq_lsu_drain),
    .lsu_clean_all     (seq_lsu_clean_all),
    .lsu_clean_line    (seq_lsu_clean_line),
    .commit_mmu_ctrl   (commit_mmu_ctrl),
    .commit_fetch_ctrl (commit_fetch_ctrl)
  );

  // Guest PC and native address after a retiring bundle
  logic [XLEN-1:0]  next_w;
  logic [XLEN-1:0]  guest_next_w;
  logic [XLEN-1:0]  resume_pc_w;
  logic             resume_native_w;

  assign next_w = (w_bundle.has_ctrl & w_bundle.ctrl_taken) ? w_bundle.ctrl_target : w_bundle.pc_next;
  assign guest_next_w = translation_w ? w_bundle.commit_guest_pc : next_w;

  // A code modification resumes at the store; other requests after the commit point
  always_comb begin
    if (code_uint_w) begin
      resume_native_w = 1'b0;
      resume_pc_w = exc_epc_w;
    end else if (translation_w & ~w_bundle.ctrl_exit) begin
      resume_native_w = 1'b1;
      resume_pc_w = next_w;
    end else begin
      resume_native_w = 1'b0;
      resume_pc_w = guest_next_w;
    end
  end

  // Redirect
  redirect_t redirect_w;

  always_comb begin
    redirect_w.valid = flush_w;
    redirect_w.native = 1'b0;
    redirect_w.no_lookup = 1'b0;
    if (rollback_w) begin
      redirect_w.cause = RD_ROLLBACK;
      redirect_w.native = runahead_native_w;
      redirect_w.no_lookup = ~runahead_native_w;
      redirect_w.pc = runahead_native_w ? shadow_native : shadow_pc;
    end else if (trap_w) begin
      redirect_w.cause = RD_TRAP;
      redirect_w.pc = take_irq_w ? irq_vector : exc_vector;
    end else if (fw_exc_w) begin
      redirect_w.cause = RD_TRAP;
      redirect_w.native = 1'b1;
      redirect_w.pc = dbt_firmware_vector;
    end else if (uint_entry_w) begin
      redirect_w.cause = RD_TRAP;
      redirect_w.native = 1'b1;
      redirect_w.pc = dbt_uint_vector;
    end else if (xret_w) begin
      redirect_w.cause = RD_RETURN;
      redirect_w.pc = mret_w ? csr_mepc : csr_sepc;
    end else if (return_w) begin
      redirect_w.cause = RD_RETURN;
      redirect_w.native = resume_mode[0];
      redirect_w.pc = resume_pc;
    end else begin
      redirect_w.cause = serial_w ? RD_SERIAL : RD_NONE;
      redirect_w.native = w_bundle.native;
      redirect_w.pc = w_bundle.pc_next;
    end
  end

  // Checkpoint guest PC and native address. Firmware bundles leave both alone,
  // except that a return sets them for the mode it resumes in and the firmware
  // may write them.
  logic             shadow_pc_load;
  logic [XLEN-1:0]  shadow_pc_next;
  logic             shadow_native_load;
  logic [XLEN-1:0]  shadow_native_next;
  logic             ckpt_pc_write;
  logic             ckpt_native_write;

  assign ckpt_pc_write = csr_write_w.valid & (csr_write_w.addr == CSR_FW_CKPT_PC);
  assign ckpt_native_write = csr_write_w.valid & (csr_write_w.addr == CSR_FW_CKPT_NATIVE);

  always_comb begin
    shadow_pc_load = 1'b1;
    shadow_pc_next = w_bundle.pc;
    if (boot_q) begin
      shadow_pc_next = {{(XLEN - PADDR_W) {1'b0}}, boot_pc_q};
    end else if (runahead_ctrl.enter & w_bundle.valid & guest_w) begin
      shadow_pc_next = w_bundle.pc;
    end else if (code_uint_w) begin
      shadow_pc_next = exc_epc_w;
    end else if (trap_w) begin
      shadow_pc_next = redirect_w.pc;
    end else if (commit_point_w & guest_w) begin
      shadow_pc_next = xret_w ? redirect_w.pc : next_w;
    end else if (commit_point_w & translation_w) begin
      shadow_pc_next = w_bundle.commit_guest_pc;
    end else if (return_w & ~resume_mode[0]) begin
      shadow_pc_next = resume_pc;
    end else if (ckpt_pc_write) begin
      shadow_pc_next = csr_write_w.data;
    end else begin
      shadow_pc_load = 1'b0;
    end
  end

  // Clear the native address on a rollback or return to guest mode, because
  // the first guest instruction after either could otherwise read the old one
  always_comb begin
    shadow_native_load = 1'b1;
    shadow_native_next = XLEN'(1);
    if (rollback_w & ~runahead_native_w) begin
      shadow_native_next = XLEN'(1);
    end else if (commit_point_w & translation_w & ~w_bundle.ctrl_exit) begin
      shadow_native_next = next_w;
    end else if (commit_point_w & ~firmware_q) begin
      shadow_native_next = XLEN'(1);
    end else if (return_w) begin
      shadow_native_next = resume_mode[0] ? resume_pc : XLEN'(1);
    end else if (ckpt_native_write) begin
      shadow_native_next = csr_write_w.data;
    end else begin
      shadow_native_load = 1'b0;
    end
  end

  // Firmware context and mode of the code at W
  logic firmware_d;

  always_comb begin
    firmware_d = firmware_q;
    if (uint_entry_w) begin
      firmware_d = 1'b1;
    end else if (return_w) begin
      firmware_d = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      firmware_q <= 1'b0;
      native_mode_q <= 1'b0;
    end else begin
      firmware_q <= firmware_d;
      if (flush_w) begin
        native_mode_q <= redirect_w.native & ~firmware_d;
      end else if (w_bundle.valid) begin
        native_mode_q <= w_bundle.native & ~firmware_q;
      end
    end
  end

  // Micro-interrupt entry, highest priority first
  logic [UINT_CAUSE_W-1:0]  uint_cause_w;
  logic [XLEN-1:0]          uint_address_w;
  logic                     sw_uint_taken;

  always_comb begin
    if (code_uint_w) begin
      uint_cause_w = UINT_CAUSE_W'(UINT_CODE_MOD);
      uint_address_w = w_bundle.fault.tval;
    end else if (sw_uint_pending) begin
      uint_cause_w = UINT_CAUSE_W'(UINT_CAUSE_SOFTWARE);
      uint_address_w = sw_uint_address;
    end else begin
      uint_cause_w = UINT_CAUSE_W'(bpu_commit_uint.cause);
      uint_address_w = bpu_commit_uint.address;
    end
  end

  assign sw_uint_taken = uint_take_w & sw_uint_pending;
  assign commit_bpu_uint_ack = uint_take_w & ~sw_uint_pending & bpu_commit_uint.valid;

  // CSR file
  lod_commit_csr u_csr (
    .clk               (clk),
    .rst_n             (rst_n),
    .hart_id           (hart_id),
    .irq_m_external    (irq_m_external_q),
    .irq_s_external    (irq_s_external_q),
    .irq_m_software    (irq_m_software_q),
    .irq_m_timer       (timer_m_pending),
    .irq_s_timer       (timer_s_pending),
    .irq_bus_error     (bus_error_pending),
    .csr_addr_w        (w_bundle.csr_addr),
    .csr_hit_w         (std_hit_w),
    .csr_illegal_w     (std_illegal_w),
    .csr_rdata_w       (std_rdata_w),
    .csr_rmw_base_w    (std_rmw_base_w),
    .csr_write_w       (csr_write_w),
    .retire_fp_w       (retire_full_w | partial_w),
    .retire_fflags_w   (w_bundle.fflags),
    .retire_fp_dirty_w (w_bundle.fp_dirty),
    .trap_entry_w      (trap_entry_w),
    .mret_w            (xret_w & mret_w),
    .sret_w            (xret_w & sret_w),
    .restore_w         (rollback_w),
    .restore_priv      (shadow_priv),
    .restore_fcsr      (shadow_fcsr),
    .resume_w          (return_w),
    .resume_priv       (resume_priv),
    .check_priv        (access_priv),
    .csr_priv          (csr_priv),
    .csr_priv_next     (csr_priv_next),
    .csr_mstatus       (csr_mstatus),
    .csr_fcsr          (csr_fcsr),
    .csr_fcsr_next     (csr_fcsr_next),
    .csr_mip           (csr_mip),
    .csr_mie           (csr_mie),
    .csr_mideleg       (csr_mideleg),
    .csr_medeleg       (csr_medeleg),
    .csr_mtvec         (csr_mtvec),
    .csr_stvec         (csr_stvec),
    .csr_mepc          (csr_mepc),
    .csr_sepc          (csr_sepc),
    .csr_mcounteren    (csr_mcounteren),
    .csr_scounteren    (csr_scounteren),
    .csr_stce          (csr_stce),
    .csr_satp_mode     (csr_satp_mode),
    .csr_satp_asid     (csr_satp_asid),
    .csr_satp_ppn      (csr_satp_ppn)
  );

  lod_commit_timer u_timer (
    .clk             (clk),
    .rst_n           (rst_n),
    .time_value      (time_value),
    .csr_priv        (access_priv),
    .csr_mcounteren  (csr_mcounteren),
    .csr_scounteren  (csr_scounteren),
    .csr_stce        (csr_stce),
    .csr_addr_w      (w_bundle.csr_addr),
    .csr_hit_w       (timer_hit_w),
    .csr_illegal_w   (timer_illegal_w),
    .csr_rdata_w     (timer_rdata_w),
    .csr_write_w     (csr_write_w),
    .retire_count_w  (retire_count_w),
    .timer_m_pending (timer_m_pending),
    .timer_s_pending (timer_s_pending)
  );

  // A satp write clears the prefetcher, whatever value it writes
  assign satp_write_w = csr_write_w.valid & (csr_write_w.addr == CSR_SATP);

  lod_commit_dbt u_dbt (
    .clk                 (clk),
    .rst_n               (rst_n),
    .csr_priv            (csr_priv),
    .firmware            (firmware),
    .csr_addr_w          (w_bundle.csr_addr),
    .csr_hit_w           (dbt_hit_w),
    .csr_illegal_w       (dbt_illegal_w),
    .csr_rdata_w         (dbt_rdata_w),
    .csr_write_w         (csr_write_w),
    .bus_error           (bus_error_q),
    .bus_error_pending   (bus_error_pending),
    .lookup_error        (lookup_error_q),
    .prefetch_issued     (lsu_commit_status.prefetch_issued),
    .prefetch_dropped    (lsu_commit_status.prefetch_dropped),
    .prefetch_used       (lsu_commit_status.prefetch_used),
    .uint_entry          (uint_entry_w),
    .uint_entry_cause    (uint_cause_w),
    .uint_entry_address  (uint_address_w),
    .uint_entry_resume_pc (resume_pc_w),
    .uint_entry_resume_mode ({csr_priv, resume_native_w}),
    .fw_exception        (fw_exc_w),
    .fw_exception_cause  (exc_cause_w),
    .fw_exception_pc     (w_bundle.pc),
    .fw_exception_tval   (exc_tval_w),
    .fw_exception_priv   (csr_priv),
    .sw_uint_pending     (sw_uint_pending),
    .sw_uint_address     (sw_uint_address),
    .sw_uint_taken       (sw_uint_taken),
    .resume_pc           (resume_pc),
    .resume_mode         (resume_mode),
    .checkpoint_pc       (shadow_pc),
    .checkpoint_native   (shadow_native),
    .dbt_ctrl            (dbt_ctrl),
    .dbt_hot_threshold   (dbt_hot_threshold),
    .dbt_flip_interval   (dbt_flip_interval),
    .dbt_miss_timer      (dbt_miss_timer),
    .dbt_tc_base         (dbt_tc_base),
    .dbt_tc_mask         (dbt_tc_mask),
    .dbt_hash_base       (dbt_hash_base),
    .dbt_hash_size_log2  (dbt_hash_size_log2),
    .dbt_bitmap_base     (dbt_bitmap_base),
    .dbt_uint_vector     (dbt_uint_vector),
    .dbt_firmware_vector (dbt_firmware_vector),
    .dbt_prefetch_enable (dbt_prefetch_enable),
    .dbt_prefetch_distance (dbt_prefetch_distance),
    .dbt_prefetch_limit  (dbt_prefetch_limit)
  );

  lod_commit_trap u_trap (
    .clk               (clk),
    .rst_n             (rst_n),
    .csr_priv          (csr_priv),
    .csr_mstatus       (csr_mstatus),
    .firmware          (firmware),
    .csr_mip           (csr_mip),
    .csr_mie           (csr_mie),
    .csr_mideleg       (csr_mideleg),
    .csr_medeleg       (csr_medeleg),
    .csr_mtvec         (csr_mtvec),
    .csr_stvec         (csr_stvec),
    .irq_take          (irq_take),
    .irq_cause         (irq_cause),
    .irq_to_supervisor (irq_to_supervisor),
    .irq_vector        (irq_vector),
    .wfi_wake          (wfi_wake),
    .exc_cause         (exc_cause_w),
    .exc_to_supervisor (exc_to_supervisor),
    .exc_vector        (exc_vector)
  );

  lod_commit_checkpoint u_checkpoint (
    .clk            (clk),
    .rst_n          (rst_n),
    .capture_w      (commit_point_w),
    .fcsr_next      (csr_fcsr_next),
    .priv_next      (csr_priv_next),
    .working_x      (issue_commit_regs_x),
    .working_f      (issue_commit_regs_f),
    .pc_load        (shadow_pc_load),
    .pc_next        (shadow_pc_next),
    .native_load    (shadow_native_load),
    .native_next    (shadow_native_next),
    .shadow_x       (commit_issue_shadow_x),
    .shadow_f       (commit_issue_shadow_f),
    .shadow_fcsr    (shadow_fcsr),
    .shadow_priv    (shadow_priv),
    .shadow_pc      (shadow_pc),
    .shadow_native  (shadow_native)
  );

  // Issue control
  always_comb begin
    commit_issue_ctrl.w_hold = hold_w;
    commit_issue_ctrl.write_mask = write_mask_w;
    commit_issue_ctrl.csr_rd_valid = csr_rd_valid_w;
    commit_issue_ctrl.csr_rdata = csr_rdata_w;
    commit_issue_ctrl.flush = flush_w;
    commit_issue_ctrl.restore = rollback_w;
    commit_issue_ctrl.region_reset = flush_w;
  end

  assign commit_issue_redirect = redirect_w;

  // Retire report
  logic rollback_cause_w;

  assign rollback_cause_w = event_rollback_w | native_rollback_w;

  always_comb begin
    commit_retire.valid = retire_full_w | trap_w | rollback_w | fw_exc_w | code_uint_w;
    commit_retire.native = w_bundle.native;
    commit_retire.pc = rollback_w ? shadow_pc : w_bundle.pc;
    commit_retire.guest_count = (retire_full_w & guest_w) | partial_w ? retire_count_w[1:0] : 2'd0;
    commit_retire.native_count = (retire_full_w & translation_w) ? retire_count_w : 8'd0;
    commit_retire.commit_point = commit_point_w;
    commit_retire.write_mask = write_mask_w;
    commit_retire.trap = trap_w | fw_exc_w;
    commit_retire.is_interrupt = take_irq_w | (native_rollback_w & irq_take);
    if (trap_w | fw_exc_w) begin
      commit_retire.cause = trap_entry_w.cause;
    end else if (native_rollback_w & irq_take) begin
      commit_retire.cause = irq_cause;
    end else if (rollback_cause_w) begin
      commit_retire.cause = exc_cause_w;
    end else begin
      commit_retire.cause = '0;
    end
    commit_retire.tval = (trap_w | fw_exc_w) ? trap_entry_w.tval : '0;
    commit_retire.rollback = rollback_w;
    commit_retire.priv = csr_priv;
    commit_retire.uint_entry = uint_entry_w;
    commit_retire.firmware = firmware_q;
  end

  // Memory side
  always_comb begin
    commit_lsu_ctrl.commit = commit_stores_w;
    commit_lsu_ctrl.commit_region = w_bundle.region;
    commit_lsu_ctrl.discard_gated = trap_w | rollback_w | fw_exc_w | code_uint_w;
    commit_lsu_ctrl.drain = seq_lsu_drain;
    commit_lsu_ctrl.clean_all = seq_lsu_clean_all;
    commit_lsu_ctrl.clean_line = seq_lsu_clean_line;
    commit_lsu_ctrl.clear_runahead = runahead_ctrl.exit;
    commit_lsu_ctrl.clear_alias = rollback_w;
    commit_lsu_ctrl.prefetch_clear = commit_mmu_ctrl.sfence | satp_write_w;
    commit_lsu_ctrl.address = w_bundle.sys_a;
  end

  always_comb begin
    commit_runahead.interrupt_pending = irq_take;
    commit_runahead.commit_point = commit_point_w;
    commit_runahead.firmware = firmware;
    commit_runahead.native_checkpoint = native_checkpoint;
  end

  // Configuration broadcast
  priv_e data_priv;

  assign data_priv = csr_mstatus.mprv ? csr_mstatus.mpp : csr_priv;

  always_comb begin
    csr_cfg = '0;
    csr_cfg.priv = csr_priv;
    csr_cfg.data_priv = data_priv;
    csr_cfg.sum = csr_mstatus.sum;
    csr_cfg.mxr = csr_mstatus.mxr;
    csr_cfg.translate_fetch = (csr_satp_mode == SATP_MODE_SV39) & (csr_priv != PRIV_M);
    csr_cfg.translate_data = (csr_satp_mode == SATP_MODE_SV39) & (data_priv != PRIV_M);
    csr_cfg.asid = csr_satp_asid;
    csr_cfg.root_ppn = csr_satp_ppn;
    csr_cfg.frm = csr_fcsr[FCSR_W-1:FFLAGS_W];
    csr_cfg.fs_off = (csr_mstatus.fs == FS_OFF);
    csr_cfg.native_mode = native_mode_q;
    csr_cfg.firmware = firmware;
    csr_cfg.guest_enable = dbt_ctrl[DBT_CTRL_GUEST];
    csr_cfg.native_enable = dbt_ctrl[DBT_CTRL_NATIVE];
    csr_cfg.runahead_enable = dbt_ctrl[DBT_CTRL_RUNAHEAD];
    csr_cfg.profile_enable = dbt_ctrl[DBT_CTRL_PROFILE];
    csr_cfg.lookup_enable = dbt_ctrl[DBT_CTRL_LOOKUP];
    csr_cfg.hot_threshold = dbt_hot_threshold;
    csr_cfg.flip_interval = dbt_flip_interval;
    csr_cfg.miss_timer = dbt_miss_timer;
    csr_cfg.tc_base = dbt_tc_base;
    csr_cfg.tc_mask = dbt_tc_mask;
    csr_cfg.hash_base = dbt_hash_base;
    csr_cfg.hash_size_log2 = dbt_hash_size_log2;
    csr_cfg.bitmap_base = dbt_bitmap_base;
    csr_cfg.prefetch_enable = dbt_prefetch_enable;
    csr_cfg.prefetch_distance = dbt_prefetch_distance;
    csr_cfg.prefetch_limit = dbt_prefetch_limit;
    csr_cfg.generation = generation_q;
    csr_cfg.tvm = csr_mstatus.tvm;
    csr_cfg.tw = csr_mstatus.tw;
    csr_cfg.tsr = csr_mstatus.tsr;
  end

endmodule
