// Translation lookup of guest redirect targets: TLC hit and miss
//
// A guest block at a redirect target reads the TLC in F1, and in F2 a hit on
// an entry whose page matches the target's current translation sends fetch to
// the native routine. A miss goes to the refill engine's queue. After a
// rollback the checkpoint PC is not looked up until an instruction there
// retires in guest mode, so a region that keeps rolling back still makes
// progress. A native block probes the TLC with a return address under the
// same hit rule, but its misses refill nothing.
module lod_fetch_lookup
  import lod_pkg::*;
#(
  parameter int unsigned ITLB_WAYS = 4
) (
  input  logic                            clk,
  input  logic                            rst_n,
  input  csr_cfg_t                        csr_cfg,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the enter and exit pulses are needed
  input  runahead_ctrl_t                  runahead_ctrl,
  // Only guest retirements at the held rollback PC are of interest
  input  retire_t                         commit_retire,
  // The cause, mode and address of a redirect
  input  redirect_t                       redirect,
  // Bits 39:1 of the target and its page
  input  logic [XLEN-1:0]                 lookup_pc_f2,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                            redirect_valid,

  // TLC read in F1
  input  logic                            read_valid_f1,
  output logic                            hold_f1,
  input  logic                            read_lookup_f1,
  input  logic                            read_native_f1,
  input  logic [XLEN-1:0]                 read_pc_f1,
  output logic                            read_tlc_f1,
  output logic                            read_probe_f1,
  output logic                            blocked_f1,

  // Hit check in F2
  input  logic                            live_f2,
  input  logic                            lookup_f2,
  input  logic                            probe_f2,
  input  logic                            translate_f2,
  input  logic                            fault_f2,
  input  logic                            need_tlb_f2,
  input  logic [ITLB_WAYS-1:0]            tlb_way_select_f2,
  input  logic [ITLB_WAYS-1:0][PPN_W-1:0] tlb_way_ppn_f2,
  output logic                            hit_f2,
  output logic                            probe_hit_f2,
  output logic                            redirect_f2,
  output logic [PADDR_W-1:0]              native_f2,

  // Invalidates from commit
  input  logic                            invalidate_all,
  input  logic                            invalidate_line,
  input  logic [TLC_GUEST_W-1:0]                 invalidate_guest,
  output logic                            invalidate,

  // Bus, shared with the I-cache line fills
  input  axi_ar_t                         line_ar,
  output logic                            line_ar_ready,
  output axi_ar_t                         fetch_biu_ar,
  input  logic                            biu_fetch_ar_ready,
  input  axi_r_t                          biu_fetch_r,
  output logic                            lookup_error,

  // TLC write, watched by the bound checker
  output logic                            install_done
);

  // Lookup enable and the blocked rollback PC
  logic                   lookup_enabled;
  logic                   rollback_redirect;
  logic                   blocked_release;
  logic                   blocked_valid_q;
  logic [XLEN-1:0]        blocked_pc_q;

  assign lookup_enabled = csr_cfg.lookup_enable && csr_cfg.native_enable;
  assign rollback_redirect = redirect_valid && redirect.cause == RD_ROLLBACK && !redirect.native;
  assign blocked_release = commit_retire.valid && !commit_retire.native && !commit_retire.rollback
                           && commit_retire.guest_count != 2'd0
                           && commit_retire.pc == blocked_pc_q;
  assign blocked_f1 = blocked_valid_q && read_pc_f1 == blocked_pc_q;
  assign read_tlc_f1 = read_valid_f1 && read_lookup_f1 && !read_native_f1 && lookup_enabled
                       && !blocked_f1;

  // A waiting install goes ahead of a probe, so that native code, which
  // would otherwise read the TLC every cycle, never holds it back
  logic install_request;

  assign read_probe_f1 = read_valid_f1 && read_native_f1 && lookup_enabled && !blocked_f1
                         && !install_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blocked_valid_q <= 1'b0;
      blocked_pc_q <= '0;
    end else if (rollback_redirect) begin
      blocked_valid_q <= 1'b1;
      blocked_pc_q <= redirect.pc;
    end else if (blocked_release) begin
      blocked_valid_q <= 1'b0;
    end
  end

  // Lookup hit: an entry for the target and privilege whose guest page is the
  // one the target translates to now, so a remapped page never hits
  logic                   match_f2;
  logic                   page_hit_f2;
  logic [TLC_GUEST_W-1:0] install_guest;
  tlc_entry_t             install_entry;

  // A guest-mode runahead episode stays in guest code, because its checkpoint
  // is a guest PC and a native commit point inside it would mean nothing. The
  // flag is taken from the enter pulse into a flop so that the entry logic
  // stays off the F2 hit path, and a hit in the enter cycle itself still goes
  // native.
  logic                   runahead_guest_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      runahead_guest_q <= 1'b0;
    end else if (runahead_ctrl.enter) begin
      runahead_guest_q <= !csr_cfg.native_mode;
    end else if (runahead_ctrl.exit) begin
      runahead_guest_q <= 1'b0;
    end
  end

  logic target_hit_f2;

  assign target_hit_f2 = page_hit_f2 && !fault_f2 && !need_tlb_f2 && !runahead_guest_q;
  assign hit_f2 = lookup_f2 && target_hit_f2;
  assign probe_hit_f2 = probe_f2 && target_hit_f2;
  assign redirect_f2 = live_f2 && hit_f2;
  assign invalidate = invalidate_all || invalidate_line;

  // Every miss goes to the refill engine, which drops the targets it already
  // holds. A lookup of a faulting block refills nothing.
  logic miss_f2;

  assign miss_f2 = live_f2 && lookup_f2 && !match_f2 && !fault_f2 && !need_tlb_f2 && !invalidate;

  lod_fetch_tlc #(
    .TLB_WAYS(ITLB_WAYS)
  ) u_tlc (
    .clk                 (clk),
    .rst_n               (rst_n),
    .read_valid_f1       (read_tlc_f1 || read_probe_f1),
    .read_guest_f1       (read_pc_f1[TLC_GUEST_W:1]),
    .lookup_guest_f2     (lookup_pc_f2[TLC_GUEST_W:1]),
    .lookup_priv_f2      (csr_cfg.priv),
    .lookup_page_f2      (lookup_pc_f2[PADDR_W-1:PAGE_OFFSET_W]),
    .lookup_translate_f2 (translate_f2),
    .lookup_way_select_f2(tlb_way_select_f2),
    .lookup_way_ppn_f2   (tlb_way_ppn_f2),
    .lookup_match_f2     (match_f2),
    .lookup_page_hit_f2  (page_hit_f2),
    .lookup_native_f2    (native_f2),
    .install_request     (install_request),
    .install_guest       (install_guest),
    .install_entry       (install_entry),
    .install_done        (install_done),
    .invalidate_all      (invalidate_all),
    .invalidate_line     (invalidate_line),
    .invalidate_guest    (invalidate_guest)
  );

  lod_fetch_refill #(
    .SLOTS(TLC_REFILL_SLOTS)
  ) u_refill (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_cfg            (csr_cfg),
    .miss_valid_f2      (miss_f2),
    .miss_guest_f2      (lookup_pc_f2[TLC_GUEST_W:1]),
    .miss_priv_f2       (csr_cfg.priv),
    .install_request    (install_request),
    .install_guest      (install_guest),
    .install_entry      (install_entry),
    .install_done       (install_done),
    .install_steal      (hold_f1),
    .invalidate         (invalidate),
    .line_ar            (line_ar),
    .line_ar_ready      (line_ar_ready),
    .fetch_biu_ar       (fetch_biu_ar),
    .biu_fetch_ar_ready (biu_fetch_ar_ready),
    .biu_fetch_r        (biu_fetch_r),
    .lookup_error       (lookup_error)
  );

endmodule
