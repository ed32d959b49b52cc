// Assertions on the W decision and the commit-side requests
module lod_commit_checker
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The properties read only some fields of each struct
  input  logic              clk,
  input  logic              rst_n,
  input  w_bundle_t         issue_commit_w,
  input  commit_ctrl_t      commit_issue_ctrl,
  input  redirect_t         commit_issue_redirect,
  input  retire_t           commit_retire,
  input  commit_lsu_t       commit_lsu_ctrl,
  input  commit_mmu_t       commit_mmu_ctrl,
  input  commit_fetch_t     commit_fetch_ctrl,
  input  runahead_ctrl_t    runahead_ctrl,
  input  logic              take_irq_w,
  input  logic              exc_w,
  input  logic              partial_w,
  input  logic              fw_exc_w,
  input  logic              retire_full_w,
  input  logic              lsu_commit_device_sent_w,
  input  logic              xret_w,
  input  logic              serial_w,
  input  logic              rollback_w,
  input  logic              csr_write_valid_w,
  input  seq_state_e        seq_q,
  input  logic              boot_q,
  input  logic [XLEN-1:0]   shadow_pc,
  input  logic              firmware_q,
  input  logic              point_kind_w,
  input  uint_req_t         bpu_commit_uint,
  input  logic              commit_bpu_uint_ack,
  input  logic              return_w,
  input  priv_e             csr_priv,
  input  logic [RESUME_MODE_W-1:0] resume_mode,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] issue_commit_regs_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] issue_commit_regs_f
  /* verilator lint_on UNUSEDSIGNAL */
);

  logic [NUM_SLOTS-1:0] valid_writes;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      valid_writes[s] = issue_commit_w.writes[s].valid;
    end
  end

  // W control
  a_hold_needs_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.w_hold |-> issue_commit_w.valid);

  a_hold_not_flush :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(commit_issue_ctrl.w_hold && commit_issue_ctrl.flush));

  a_sequence_needs_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (seq_q != SEQ_IDLE) |-> issue_commit_w.valid);

  a_mask_subset :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_issue_ctrl.write_mask & ~valid_writes) == '0);

  // One outcome per cycle
  a_outcome_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {take_irq_w, exc_w, xret_w, serial_w, rollback_w}
  ));

  a_flush_redirects :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.flush == commit_issue_redirect.valid);

  a_restore_flushes :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.restore |-> commit_issue_ctrl.flush);

  a_trap_flushes :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_retire.trap |-> (commit_issue_ctrl.flush && (commit_issue_redirect.cause == RD_TRAP)));

  a_csr_write_retires :
  assert property (@(posedge clk) disable iff (!rst_n)
    csr_write_valid_w |-> (commit_retire.valid && !commit_retire.trap && !commit_retire.rollback));

  a_interrupt_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_retire.is_interrupt |-> (commit_retire.cause inside {6'(IRQ_SSI), 6'(IRQ_MSI), 6'(IRQ_STI),
                                   6'(IRQ_MTI), 6'(IRQ_SEI), 6'(IRQ_MEI), 6'(IRQ_BUS_ERROR)}));

  // A rollback retires nothing and may come with W empty
  a_retire_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_retire.valid && !commit_retire.rollback) |-> (commit_retire.guest_count <= issue_commit_w.guest_count));

  // A W bundle whose device read has been sent leaves W by retiring the load:
  // the bundle retires, the first of a pair retires ahead of a fault of the
  // second, or the load itself takes the access fault of an error response,
  // as a guest exception or a firmware exception
  a_device_read_not_discarded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (lsu_commit_device_sent_w && issue_commit_w.valid && commit_issue_ctrl.flush)
    |-> (retire_full_w || partial_w
         || ((exc_w || fw_exc_w) && (issue_commit_w.fault.cause == EXC_LOAD_ACCESS))))
  else $error("a W bundle whose device read has been sent is discarded");

  // Runahead
  a_no_retire_in_runahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.active |-> !(commit_retire.valid && !commit_retire.rollback));

  a_exit_rolls_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.exit |-> (commit_issue_ctrl.restore && commit_lsu_ctrl.clear_runahead
                            && commit_lsu_ctrl.discard_gated
                            && (commit_issue_redirect.no_lookup != commit_issue_redirect.native)
                            && (commit_issue_redirect.cause == RD_ROLLBACK)));

  a_no_commit_in_runahead :
  assert property (@(posedge clk) disable iff (!rst_n)
    (runahead_ctrl.active || runahead_ctrl.enter) |-> !commit_lsu_ctrl.commit);

  // In guest mode the shadow PC names the next bundle to reach W
  a_shadow_pc_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    (issue_commit_w.valid && !issue_commit_w.native && !boot_q && (seq_q == SEQ_IDLE)
     && !runahead_ctrl.active) |-> (shadow_pc == issue_commit_w.pc));

  // Commit points and regions: a commit names the region of the bundle in W
  // and comes only from a commit point
  a_commit_own_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_lsu_ctrl.commit |-> (issue_commit_w.valid && commit_retire.commit_point
                                && (commit_lsu_ctrl.commit_region == issue_commit_w.region)));

  a_no_commit_inside_region :
  assert property (@(posedge clk) disable iff (!rst_n) !point_kind_w |-> !commit_lsu_ctrl.commit);

  // A restore comes from W, where every older bundle has already drained, or
  // from a runahead exit, and never commits in the same cycle
  a_restore_at_w :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.restore |-> (runahead_ctrl.exit
                                   || (issue_commit_w.valid && issue_commit_w.complete)));

  a_restore_no_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.restore |-> !commit_lsu_ctrl.commit);

  a_rollback_to_guest :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_issue_ctrl.restore && !runahead_ctrl.exit)
    |-> (!commit_issue_redirect.native && commit_issue_redirect.no_lookup
         && (commit_issue_redirect.pc == shadow_pc)));

  // Working registers after a restore. The copy is taken at our own output
  // and the registers come back from the issue unit, so a fault anywhere on
  // the way between the two shows up here.
  a_restore_x0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.restore |=> (issue_commit_regs_x[0] == '0));

  for (genvar r = 1; r < NUM_ARCH_REGS; r++) begin : g_restore_x
    a_restore_x :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_issue_ctrl.restore |=> (issue_commit_regs_x[r] == $past(
      commit_issue_shadow_x[r]
    )));
  end

  for (genvar r = 0; r < NUM_ARCH_REGS; r++) begin : g_restore_f
    a_restore_f :
    assert property (@(posedge clk) disable iff (!rst_n)
      commit_issue_ctrl.restore |=> (issue_commit_regs_f[r] == $past(
      commit_issue_shadow_f[r]
    )));
  end

  // Every flush restarts the region count in issue. The store buffer keeps
  // gated stores by region number, so the flush must commit the region of the
  // bundle in W or discard every gated store. A native bundle without the
  // commit attribute can do only the second, by rolling back.
  a_flush_settles_regions :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_issue_ctrl.region_reset |-> (commit_lsu_ctrl.commit || commit_lsu_ctrl.discard_gated));

  a_translation_flush_rolls_back :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_issue_ctrl.region_reset && issue_commit_w.valid && issue_commit_w.native
     && !issue_commit_w.commit.valid && !firmware_q)
    |-> (commit_issue_ctrl.restore && commit_lsu_ctrl.discard_gated));

  // The region count restarts at every flush, so in native mode only a bundle
  // with the commit attribute may flush at W without rolling back
  a_native_flush_needs_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (commit_issue_ctrl.flush && !commit_issue_ctrl.restore && issue_commit_w.valid
     && issue_commit_w.native && !firmware_q)
    |-> issue_commit_w.commit.valid);

  // Firmware context never rolls back and holds interrupts; nothing enters it twice
  a_firmware_no_rollback :
  assert property (@(posedge clk) disable iff (!rst_n) firmware_q |-> !commit_issue_ctrl.restore);

  a_firmware_holds_interrupts :
  assert property (@(posedge clk) disable iff (!rst_n) firmware_q |-> !commit_retire.is_interrupt);

  a_uint_outside_firmware :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_retire.uint_entry |-> (!firmware_q && !runahead_ctrl.active
                                  && (commit_issue_redirect.cause == RD_TRAP)
                                  && commit_issue_redirect.native));

  a_uint_ack_needs_request :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_bpu_uint_ack |-> (bpu_commit_uint.valid && commit_retire.uint_entry));

  // The micro-interrupt return resumes at the privilege in fwresumemode
  a_return_privilege :
  assert property (@(posedge clk) disable iff (!rst_n) return_w |=> (csr_priv == $past(
    resume_mode[RESUME_MODE_W-1:1]
  )));

  a_resume_mode_legal :
  assert property (@(posedge clk) disable iff (!rst_n) resume_mode[RESUME_MODE_W-1:1] != 2'd2);

  // Memory-side requests
  a_one_request :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    {
      commit_lsu_ctrl.drain,
      commit_lsu_ctrl.clean_all,
      commit_lsu_ctrl.clean_line,
      commit_mmu_ctrl.sfence,
      commit_fetch_ctrl.icache_invalidate_all,
      commit_fetch_ctrl.icache_invalidate_line,
      commit_fetch_ctrl.tlc_invalidate_all,
      commit_fetch_ctrl.tlc_invalidate_line
    }
  ));

  a_sfence_flush_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
    commit_mmu_ctrl.sfence |-> commit_mmu_ctrl.flush.valid);

endmodule

bind lod_commit lod_commit_checker u_commit_checker (
  .clk                   (clk),
  .rst_n                 (rst_n),
  .issue_commit_w        (issue_commit_w),
  .commit_issue_ctrl     (commit_issue_ctrl),
  .commit_issue_redirect (commit_issue_redirect),
  .commit_retire         (commit_retire),
  .commit_lsu_ctrl       (commit_lsu_ctrl),
  .commit_mmu_ctrl       (commit_mmu_ctrl),
  .commit_fetch_ctrl     (commit_fetch_ctrl),
  .runahead_ctrl         (runahead_ctrl),
  .take_irq_w            (take_irq_w),
  .exc_w                 (exc_w),
  .partial_w             (partial_w),
  .fw_exc_w              (fw_exc_w),
  .retire_full_w         (retire_full_w),
  .lsu_commit_device_sent_w (lsu_commit_device_sent_w),
  .xret_w                (xret_w),
  .serial_w              (serial_w),
  .rollback_w            (rollback_w),
  .csr_write_valid_w     (csr_write_w.valid),
  .seq_q                 (seq_q),
  .boot_q                (boot_q),
  .shadow_pc             (shadow_pc),
  .firmware_q            (firmware_q),
  .point_kind_w          (point_kind_w),
  .bpu_commit_uint       (bpu_commit_uint),
  .commit_bpu_uint_ack   (commit_bpu_uint_ack),
  .return_w              (return_w),
  .csr_priv              (csr_priv),
  .resume_mode           (resume_mode),
  .commit_issue_shadow_x (commit_issue_shadow_x),
  .commit_issue_shadow_f (commit_issue_shadow_f),
  .issue_commit_regs_x   (issue_commit_regs_x),
  .issue_commit_regs_f   (issue_commit_regs_f)
);
