// Runahead control. We count the cycles that the oldest bundle in E3 to W
// holds on a cacheable data miss and enter runahead when the count reaches the
// CSR miss timer. Entry is a one-cycle pulse taken while the held load is still
// outstanding. The exit is registered, and the commit unit performs it as a
// rollback to the checkpoint. After an exit, runahead stays off until the next
// commit point.
module lod_runahead
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the runahead enable, mode, firmware flag and miss timer are read here
  input  csr_cfg_t csr_cfg,
  input  issue_runahead_t issue_runahead,
  // The W-only wait is for the load/store unit's own use
  input  lsu_runahead_t lsu_runahead,
  /* verilator lint_on UNUSEDSIGNAL */
  input  commit_runahead_t commit_runahead,
  output runahead_ctrl_t runahead_ctrl,
  output runahead_bpu_t runahead_bpu_ctrl
);

  localparam int unsigned TIMER_W = 16;

  logic                 waiting;
  logic [TIMER_W-1:0]   timer_q;
  logic                 timer_expired;
  logic                 allowed_q;
  logic                 active_q;
  logic                 exit_q;
  logic                 enter;
  logic                 exit_request;
  logic                 mode_allowed;

  assign waiting = issue_runahead.held_waiting_load & lsu_runahead.oldest_miss_wait
                 & (lsu_runahead.oldest_stage == issue_runahead.held_stage);

  // The episode takes the mode of the last bundle that left W, so the held
  // bundle must be in that mode. A native one also needs a native checkpoint.
  assign mode_allowed = issue_runahead.held_native
                      ? (csr_cfg.native_mode & commit_runahead.native_checkpoint)
                      : ~csr_cfg.native_mode;
  assign timer_expired = (timer_q >= csr_cfg.miss_timer);

  // Miss timer, saturating
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timer_q <= '0;
    end else if (!waiting || active_q) begin
      timer_q <= '0;
    end else if (timer_q != '1) begin
      timer_q <= timer_q + 1'b1;
    end
  end

  // A pending interrupt is taken at W after the miss rather than in runahead
  assign enter = csr_cfg.runahead_enable & ~commit_runahead.firmware & mode_allowed
               & waiting & timer_expired & allowed_q & ~active_q & ~commit_runahead.interrupt_pending;

  // The trigger may come back in the entry cycle itself
  assign exit_request = (enter | (active_q & ~exit_q))
                      & (lsu_runahead.trigger_returned | commit_runahead.interrupt_pending);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
    end else if (enter) begin
      active_q <= 1'b1;
    end else if (exit_q) begin
      active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_q <= 1'b0;
    end else begin
      exit_q <= exit_request;
    end
  end

  // Re-entry waits for a commit point after the exit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allowed_q <= 1'b1;
    end else if (exit_q) begin
      allowed_q <= 1'b0;
    end else if (commit_runahead.commit_point) begin
      allowed_q <= 1'b1;
    end
  end

  always_comb begin
    runahead_ctrl.active = active_q;
    runahead_ctrl.enter = enter;
    runahead_ctrl.exit = exit_q;
    runahead_bpu_ctrl.save = enter;
    runahead_bpu_ctrl.restore = exit_q;
  end

endmodule
