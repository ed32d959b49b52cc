// Assertions on runahead entry and exit
module lod_runahead_checker
  import lod_pkg::*;
(
  /* verilator lint_off UNUSEDSIGNAL */
  // The properties read only some fields of each struct
  input  logic              clk,
  input  logic              rst_n,
  input  csr_cfg_t          csr_cfg,
  input  commit_runahead_t  commit_runahead,
  input  issue_runahead_t   issue_runahead,
  input  lsu_runahead_t     lsu_runahead,
  input  runahead_ctrl_t    runahead_ctrl,
  input  runahead_bpu_t     runahead_bpu_ctrl
  /* verilator lint_on UNUSEDSIGNAL */
);

  // Pulses alternate around the active window
  a_enter_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.enter |-> !runahead_ctrl.active);

  a_exit_when_active :
  assert property (@(posedge clk) disable iff (!rst_n) runahead_ctrl.exit |-> runahead_ctrl.active);

  a_enter_activates :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.enter |=> (runahead_ctrl.active && !runahead_ctrl.enter));

  a_exit_deactivates :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.exit |=> (!runahead_ctrl.active && !runahead_ctrl.exit));

  a_active_until_exit :
  assert property (@(posedge clk) disable iff (!rst_n)
    (runahead_ctrl.active && !runahead_ctrl.exit) |=> runahead_ctrl.active);

  a_idle_until_enter :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!runahead_ctrl.active && !runahead_ctrl.enter) |=> !runahead_ctrl.active);

  // Entry conditions
  a_enter_enabled :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.enter |-> (csr_cfg.runahead_enable && !commit_runahead.firmware));

  // The oldest pending load waits on a refill in the held bundle, which is in
  // the mode of the last bundle that left W
  a_enter_held_miss :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.enter |-> (issue_runahead.held_waiting_load && lsu_runahead.oldest_miss_wait
                             && lsu_runahead.oldest_stage == issue_runahead.held_stage
                             && issue_runahead.held_stage >= ST_E3));

  a_enter_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.enter |-> (issue_runahead.held_native
                             ? (csr_cfg.native_mode && commit_runahead.native_checkpoint)
                             : !csr_cfg.native_mode));

  a_enter_no_interrupt :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_ctrl.enter |-> !commit_runahead.interrupt_pending);

  // Predictor checkpoint follows the pulses
  a_bpu_save :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_bpu_ctrl.save == runahead_ctrl.enter);

  a_bpu_restore :
  assert property (@(posedge clk) disable iff (!rst_n)
    runahead_bpu_ctrl.restore == runahead_ctrl.exit);

endmodule

bind lod_runahead lod_runahead_checker u_runahead_checker (
  .clk               (clk),
  .rst_n             (rst_n),
  .csr_cfg           (csr_cfg),
  .commit_runahead   (commit_runahead),
  .issue_runahead    (issue_runahead),
  .lsu_runahead      (lsu_runahead),
  .runahead_ctrl     (runahead_ctrl),
  .runahead_bpu_ctrl (runahead_bpu_ctrl)
);
