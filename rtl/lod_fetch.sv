// Instruction fetch: F1 address and array read, F2 translation, hit and
// prediction check, F3 write into the fetch queue
//
// F1 issues one 32-byte block a cycle while the queue has room for every block
// in flight, and takes the next address from the next-fetch predictor. F2
// translates, checks permissions, picks the way and compares the block
// prediction with the next-fetch guess; on a difference it redirects F1. A TLB
// or cache miss sends the block back to F1, which waits for the fill and then
// fetches it again. A fault travels with its block and stops fetch until the
// next redirect. A guest block at a redirect target also reads the
// translation lookup cache in F1; a hit in F2 sends F1 to the native routine
// instead, and a miss starts a bucket refill that fetch never waits for. A
// native block leaves the ITLB and TLC free, so it looks up the return stack
// top there, and an exit return predicted in F2 goes straight to its hit.
module lod_fetch
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [PADDR_W-1:0] commit_fetch_boot_pc,
  input  csr_cfg_t csr_cfg,
  output fetch_bpu_t fetch_bpu,
  input  nfp_pred_t bpu_fetch_nfp,
  input  block_pred_t bpu_fetch_pred,
  input  logic [XLEN-1:0] bpu_fetch_return,
  output fetch_block_t [1:0] fetch_dec_window,
  input  fetch_consume_t gdec_fetch_consume,
  input  fetch_consume_t ndec_fetch_consume,
  input  redirect_t gdec_fetch_redirect,
  input  redirect_t ndec_fetch_redirect,
  input  redirect_t issue_fetch_redirect,
  input  commit_fetch_t commit_fetch_ctrl,
  output logic fetch_commit_done,
  input  runahead_ctrl_t runahead_ctrl,
  input  retire_t commit_retire,
  output tlb_req_t fetch_mmu_itlb_req,
  input  logic mmu_fetch_itlb_ready,
  input  tlb_fill_t mmu_fetch_itlb_fill,
  input  tlb_flush_t mmu_tlb_flush,
  output axi_ar_t fetch_biu_ar,
  input  logic biu_fetch_ar_ready,
  input  axi_r_t biu_fetch_r,
  output logic fetch_commit_lookup_error
);

  localparam int unsigned QUEUE_DEPTH = 8;
  localparam int unsigned ITLB_WAYS = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH) + 1;

  typedef enum logic [2:0] {
    F1_BOOT        = 3'd0,
    F1_RUN         = 3'd1,
    F1_WAIT_TLB    = 3'd2,
    F1_WAIT_LINE   = 3'd3,
    F1_WAIT_BUFFER = 3'd4,
    F1_STOP        = 3'd5
  } f1_state_e;

  // Redirects from issue and the decoders
  logic         redirect_valid;
  redirect_t    redirect;

  assign redirect_valid = issue_fetch_redirect.valid || gdec_fetch_redirect.valid
                          || ndec_fetch_redirect.valid;
  assign redirect = issue_fetch_redirect.valid ? issue_fetch_redirect
                  : gdec_fetch_redirect.valid ? gdec_fetch_redirect
                  : ndec_fetch_redirect;

  // F1 state
  f1_state_e                  state_f1_q;
  logic [XLEN-1:0]            pc_f1_q;
  logic                       native_f1_q;
  logic                       lookup_f1_q;
  logic                       wait_id_f1_q;
  logic                       wait_half_f1_q;
  logic                       fire_f1;
  logic                       tlc_hold_f1;
  logic                       correct_valid_q;
  logic                       credit_f1;
  logic [QUEUE_COUNT_W-1:0]   queue_count;
  logic [XLEN-1:0]            sequential_f1;
  logic [XLEN-1:0]            next_f1;

  // F2 state
  logic                       valid_f2_q;
  logic [XLEN-1:0]            pc_f2_q;
  logic                       native_f2_q;
  logic                       lookup_f2_q;
  logic                       probe_f2_q;
  logic [XLEN-1:0]            target_f2_q;
  /* verilator lint_off UNUSEDSIGNAL */
  // A next-fetch hit is always a taken guess
  nfp_pred_t                  nfp_f2_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // F3 state
  logic                       valid_f3_q;
  fetch_block_t               block_f3_q;

  assign credit_f1 = QUEUE_COUNT_W'(queue_count + QUEUE_COUNT_W'(valid_f2_q)
                                    + QUEUE_COUNT_W'(valid_f3_q)) < QUEUE_COUNT_W'(QUEUE_DEPTH);

  // F1 leaves the arrays alone in a redirect cycle, whose read would be thrown
  // away, and when the predictor needs its write port. It also waits while a
  // decode correction is on its way to the predictor, which then holds F1
  // until the stale entry is gone, and for one cycle when a lookup refill
  // result has waited too long for the TLC port.
  assign fire_f1 = state_f1_q == F1_RUN && credit_f1 && bpu_fetch_pred.valid && !redirect_valid
                   && !correct_valid_q && !tlc_hold_f1;

  // Next block address with the upper half carry-selected, to keep the
  // increment off a 59-bit carry chain in front of pc_f1_q
  logic low_full_f1;

  assign low_full_f1 = &pc_f1_q[XLEN/2-1:FETCH_OFFSET_W];
  assign sequential_f1[FETCH_OFFSET_W-1:0] = '0;
  assign sequential_f1[XLEN/2-1:FETCH_OFFSET_W] = pc_f1_q[XLEN/2-1:FETCH_OFFSET_W] + 1'b1;
  assign sequential_f1[XLEN-1:XLEN/2] = low_full_f1 ? pc_f1_q[XLEN-1:XLEN/2] + 1'b1
                                                    : pc_f1_q[XLEN-1:XLEN/2];
  assign next_f1 = (bpu_fetch_nfp.hit && bpu_fetch_nfp.taken) ? bpu_fetch_nfp.target
                                                              : sequential_f1;

  // A predicted EXIT goes on at its guest target, which is looked up like any
  // other predicted guest target
  logic nfp_exit_f1;
  logic correct_exit_f2;

  assign nfp_exit_f1 = bpu_fetch_nfp.hit && bpu_fetch_nfp.taken && bpu_fetch_nfp.exit;
  assign correct_exit_f2 = bpu_fetch_pred.taken && bpu_fetch_pred.pred.exit;

  // Lookup of guest redirect targets
  logic                       redirect_lookup;
  logic                       tlc_read_f1;
  /* verilator lint_off UNUSEDSIGNAL */
  // Watched by the bound checker
  logic                       blocked_f1;
  /* verilator lint_on UNUSEDSIGNAL */

  assign redirect_lookup = !redirect.native && !redirect.no_lookup && redirect.cause != RD_ROLLBACK;

  // Guest address for the ITLB and TLC: the block's own, or for a native
  // block the return address that an exit return in it would go to
  logic [XLEN-1:0]            target_f1;
  logic                       probe_read_f1;

  assign target_f1 = native_f1_q ? bpu_fetch_return : pc_f1_q;

  // Translation and address checks in F2
  logic                       live_f2;
  logic                       translate_f2;
  logic                       tlb_hit_f2;
  logic [PPN_W-1:0]           tlb_ppn_f2;
  logic                       tlb_user_f2;
  logic                       tlb_executable_f2;
  logic                       tlb_accessed_f2;
  logic                       tlb_fault_f2;
  logic                       tlb_access_fault_f2;
  logic [ITLB_WAYS-1:0]       tlb_way_select_f2;
  logic [ITLB_WAYS-1:0][PPN_W-1:0] tlb_way_ppn_f2;
  logic                       tlb_busy;
  logic                       tlb_fill_event;
  logic [PADDR_W-1:0]         paddr_f2;
  logic                       need_tlb_f2;
  logic                       fault_f2;
  cause_e                     fault_cause_f2;

  lod_fetch_check #(
    .ITLB_WAYS(ITLB_WAYS)
  ) u_check (
    .csr_cfg             (csr_cfg),
    .pc_f2               (pc_f2_q),
    .native_f2           (native_f2_q),
    .tlb_hit_f2          (tlb_hit_f2),
    .tlb_ppn_f2          (tlb_ppn_f2),
    .tlb_user_f2         (tlb_user_f2),
    .tlb_executable_f2   (tlb_executable_f2),
    .tlb_accessed_f2     (tlb_accessed_f2),
    .tlb_fault_f2        (tlb_fault_f2),
    .tlb_access_fault_f2 (tlb_access_fault_f2),
    .tlb_way_select_f2   (tlb_way_select_f2),
    .tlb_way_ppn_f2      (tlb_way_ppn_f2),
    .translate_f2        (translate_f2),
    .paddr_f2            (paddr_f2),
    .need_tlb_f2         (need_tlb_f2),
    .fault_f2            (fault_f2),
    .fault_cause_f2      (fault_cause_f2)
  );

  lod_fetch_itlb #(
    .ITLB_WAYS(ITLB_WAYS)
  ) u_itlb (
    .clk                    (clk),
    .rst_n                  (rst_n),
    .csr_cfg                (csr_cfg),
    .read_valid_f1          (fire_f1),
    .read_pc_f1             (target_f1),
    .lookup_pc_f2           (target_f2_q),
    .lookup_hit_f2          (tlb_hit_f2),
    .lookup_ppn_f2          (tlb_ppn_f2),
    .lookup_user_f2         (tlb_user_f2),
    .lookup_executable_f2   (tlb_executable_f2),
    .lookup_accessed_f2     (tlb_accessed_f2),
    .lookup_fault_f2        (tlb_fault_f2),
    .lookup_access_fault_f2 (tlb_access_fault_f2),
    .lookup_way_select_f2   (tlb_way_select_f2),
    .lookup_way_ppn_f2      (tlb_way_ppn_f2),
    .miss_request_f2        (live_f2 && need_tlb_f2),
    .miss_busy              (tlb_busy),
    .fill_event             (tlb_fill_event),
    .fault_clear            (redirect_valid),
    .fetch_mmu_itlb_req     (fetch_mmu_itlb_req),
    .mmu_fetch_itlb_ready   (mmu_fetch_itlb_ready),
    .mmu_fetch_itlb_fill    (mmu_fetch_itlb_fill),
    .mmu_tlb_flush          (mmu_tlb_flush)
  );

  // Cache lookup in F2
  logic                       cache_hit_f2;
  logic [FETCH_BITS-1:0]      cache_data_f2;
  logic                       buffer_match_f2;
  logic                       buffer_ready_f2;
  logic                       buffer_error_f2;
  logic                       buffer_id_f2;
  logic                       buffer_free;
  logic                       buffer_allocate_id;
  logic [1:0]                 buffer_busy;
  logic [1:0][1:0]            buffer_half_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Fill buffer details, watched by the bound checker
  logic [1:0][2:0]            buffer_state;
  logic [1:0][PADDR_W-LINE_OFFSET_W-1:0] buffer_line;
  logic [1:0]                 buffer_stale;
  logic [1:0][2:0]            buffer_beats;
  logic [1:0][1:0]            buffer_error;
  logic                       buffer_install_valid;
  logic                       buffer_install_id;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       lookup_f2;
  logic                       data_ready_f2;
  logic                       buffer_fault_f2;
  logic                       line_wait_f2;
  logic                       line_miss_f2;
  logic                       allocate_f2;
  logic                       invalidate_all;
  logic                       invalidate_line;

  assign live_f2 = valid_f2_q && !redirect_valid;

  // The lookup's own checks treat its address as a guest fetch. For a guest
  // block they give what u_check gives.
  logic                       target_translate_f2;
  logic                       target_need_tlb_f2;
  logic                       target_fault_f2;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only whether the address would fetch matters
  logic [PADDR_W-1:0]         target_paddr_f2;
  cause_e                     target_fault_cause_f2;
  /* verilator lint_on UNUSEDSIGNAL */

  lod_fetch_check #(
    .ITLB_WAYS(ITLB_WAYS)
  ) u_target_check (
    .csr_cfg             (csr_cfg),
    .pc_f2               (target_f2_q),
    .native_f2           (1'b0),
    .tlb_hit_f2          (tlb_hit_f2),
    .tlb_ppn_f2          (tlb_ppn_f2),
    .tlb_user_f2         (tlb_user_f2),
    .tlb_executable_f2   (tlb_executable_f2),
    .tlb_accessed_f2     (tlb_accessed_f2),
    .tlb_fault_f2        (tlb_fault_f2),
    .tlb_access_fault_f2 (tlb_access_fault_f2),
    .tlb_way_select_f2   (tlb_way_select_f2),
    .tlb_way_ppn_f2      (tlb_way_ppn_f2),
    .translate_f2        (target_translate_f2),
    .paddr_f2            (target_paddr_f2),
    .need_tlb_f2         (target_need_tlb_f2),
    .fault_f2            (target_fault_f2),
    .fault_cause_f2      (target_fault_cause_f2)
  );

  // Lookup hit and refill
  logic [PADDR_W-1:0]         tlc_native_f2;
  logic                       tlc_hit_f2;
  logic                       probe_hit_f2;
  logic                       tlc_redirect_f2;
  logic                       tlc_invalidate_all;
  logic                       tlc_invalidate_line;
  axi_ar_t                    line_ar;
  logic                       line_ar_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Refill state, watched by the bound checker
  logic                       tlc_invalidate;
  logic                       install_done;
  /* verilator lint_on UNUSEDSIGNAL */

  lod_fetch_lookup #(
    .ITLB_WAYS(ITLB_WAYS)
  ) u_lookup (
    .clk                (clk),
    .rst_n              (rst_n),
    .csr_cfg            (csr_cfg),
    .runahead_ctrl      (runahead_ctrl),
    .commit_retire      (commit_retire),
    .redirect_valid     (redirect_valid),
    .redirect           (redirect),
    .read_valid_f1      (fire_f1),
    .hold_f1            (tlc_hold_f1),
    .read_lookup_f1     (lookup_f1_q),
    .read_native_f1     (native_f1_q),
    .read_pc_f1         (target_f1),
    .read_tlc_f1        (tlc_read_f1),
    .read_probe_f1      (probe_read_f1),
    .blocked_f1         (blocked_f1),
    .live_f2            (live_f2),
    .lookup_f2          (lookup_f2_q),
    .probe_f2           (probe_f2_q),
    .lookup_pc_f2       (target_f2_q),
    .translate_f2       (target_translate_f2),
    .fault_f2           (target_fault_f2),
    .need_tlb_f2        (target_need_tlb_f2),
    .tlb_way_select_f2  (tlb_way_select_f2),
    .tlb_way_ppn_f2     (tlb_way_ppn_f2),
    .hit_f2             (tlc_hit_f2),
    .probe_hit_f2       (probe_hit_f2),
    .redirect_f2        (tlc_redirect_f2),
    .native_f2          (tlc_native_f2),
    .invalidate_all     (tlc_invalidate_all),
    .invalidate_line    (tlc_invalidate_line),
    .invalidate_guest   (commit_fetch_ctrl.address[TLC_GUEST_W:1]),
    .invalidate         (tlc_invalidate),
    .line_ar            (line_ar),
    .line_ar_ready      (line_ar_ready),
    .fetch_biu_ar       (fetch_biu_ar),
    .biu_fetch_ar_ready (biu_fetch_ar_ready),
    .biu_fetch_r        (biu_fetch_r),
    .lookup_error       (fetch_commit_lookup_error),
    .install_done       (install_done)
  );

  assign lookup_f2 = !fault_f2 && !need_tlb_f2;
  assign data_ready_f2 = lookup_f2 && (cache_hit_f2 || (buffer_match_f2 && buffer_ready_f2
                                                        && !buffer_error_f2));
  assign buffer_fault_f2 = lookup_f2 && !cache_hit_f2 && buffer_match_f2 && buffer_ready_f2
                           && buffer_error_f2;
  assign line_wait_f2 = lookup_f2 && !cache_hit_f2 && buffer_match_f2 && !buffer_ready_f2;
  assign line_miss_f2 = lookup_f2 && !cache_hit_f2 && !buffer_match_f2;
  assign allocate_f2 = live_f2 && line_miss_f2 && buffer_free && !tlc_hit_f2;

  lod_fetch_icache #(
    .TLB_WAYS(ITLB_WAYS)
  ) u_icache (
    .clk                  (clk),
    .rst_n                (rst_n),
    .read_valid_f1        (fire_f1),
    .read_pc_f1           (pc_f1_q),
    .lookup_paddr_f2      (paddr_f2),
    .lookup_translate_f2  (translate_f2),
    .lookup_way_select_f2 (tlb_way_select_f2),
    .lookup_way_ppn_f2    (tlb_way_ppn_f2),
    .lookup_hit_f2        (cache_hit_f2),
    .lookup_data_f2       (cache_data_f2),
    .buffer_match_f2      (buffer_match_f2),
    .buffer_ready_f2      (buffer_ready_f2),
    .buffer_error_f2      (buffer_error_f2),
    .buffer_id_f2         (buffer_id_f2),
    .allocate_f2          (allocate_f2),
    .allocate_pc_f2       (pc_f2_q),
    .allocate_free        (buffer_free),
    .allocate_id          (buffer_allocate_id),
    .buffer_busy          (buffer_busy),
    .buffer_half_ready    (buffer_half_ready),
    .buffer_error_release (redirect_valid || state_f1_q == F1_WAIT_BUFFER),
    .buffer_state         (buffer_state),
    .buffer_line          (buffer_line),
    .buffer_stale         (buffer_stale),
    .buffer_beats         (buffer_beats),
    .buffer_error         (buffer_error),
    .buffer_install_valid (buffer_install_valid),
    .buffer_install_id    (buffer_install_id),
    .invalidate_all       (invalidate_all),
    .invalidate_line      (invalidate_line),
    .invalidate_address   (commit_fetch_ctrl.address),
    .fetch_biu_ar         (line_ar),
    .biu_fetch_ar_ready   (line_ar_ready),
    .biu_fetch_r          (biu_fetch_r)
  );

  // F2 outcome
  logic                       accept_f2;
  logic                       fault_block_f2;
  logic                       replay_f2;
  logic                       mismatch_f2;
  logic                       probe_taken_f2;
  logic                       correct_f2;
  logic [XLEN-1:0]            block_base_f2;
  logic [XLEN-1:0]            correct_target_f2;
  f1_state_e                  replay_state_f2;

  assign accept_f2 = live_f2 && data_ready_f2 && !tlc_hit_f2;
  assign fault_block_f2 = live_f2 && !tlc_hit_f2 && (fault_f2 || buffer_fault_f2);
  assign replay_f2 = live_f2 && !tlc_hit_f2 && (need_tlb_f2 || line_wait_f2 || line_miss_f2);
  assign block_base_f2 = {pc_f2_q[XLEN-1:FETCH_OFFSET_W], FETCH_OFFSET_W'(0)};

  assign mismatch_f2 = bpu_fetch_pred.taken != nfp_f2_q.taken
                       || (bpu_fetch_pred.taken
                           && (bpu_fetch_pred.finish != nfp_f2_q.finish
                               || bpu_fetch_pred.pred.exit != nfp_f2_q.exit
                               || bpu_fetch_pred.pred.target != nfp_f2_q.target));
  // An exit return to the probed address goes native at once. The bundle
  // keeps its guest target, which is what resolution compares with.
  assign probe_taken_f2 = probe_hit_f2 && bpu_fetch_pred.probe_match;
  assign correct_f2 = accept_f2 && (mismatch_f2 || probe_taken_f2);
  assign correct_target_f2 = bpu_fetch_pred.taken ? bpu_fetch_pred.pred.target
                                                  : block_base_f2 + XLEN'(FETCH_BYTES);

  always_comb begin
    replay_state_f2 = F1_WAIT_LINE;
    if (need_tlb_f2) begin
      replay_state_f2 = F1_WAIT_TLB;
    end else if (line_miss_f2 && !buffer_free) begin
      replay_state_f2 = F1_WAIT_BUFFER;
    end
  end

  // Wake-up of a waiting F1
  logic wake_f1;

  always_comb begin
    case (state_f1_q)
      F1_WAIT_TLB: wake_f1 = tlb_fill_event || !tlb_busy;
      F1_WAIT_LINE: wake_f1 = buffer_half_ready[wait_id_f1_q][wait_half_f1_q]
                              || !buffer_busy[wait_id_f1_q];
      F1_WAIT_BUFFER: wake_f1 = !(&buffer_busy);
      default: wake_f1 = 1'b0;
    endcase
  end

  // F1 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_f1_q <= F1_BOOT;
      pc_f1_q <= '0;
      native_f1_q <= 1'b0;
      lookup_f1_q <= 1'b0;
      wait_id_f1_q <= 1'b0;
      wait_half_f1_q <= 1'b0;
    end else if (state_f1_q == F1_BOOT) begin
      // Holds the boot PC until the predictor sweep is over
      pc_f1_q <= XLEN'(commit_fetch_boot_pc);
      if (bpu_fetch_pred.valid) begin
        state_f1_q <= F1_RUN;
      end
    end else if (redirect_valid) begin
      state_f1_q <= F1_RUN;
      pc_f1_q <= redirect.pc;
      native_f1_q <= redirect.native;
      lookup_f1_q <= redirect_lookup;
    end else if (tlc_redirect_f2) begin
      pc_f1_q <= XLEN'(tlc_native_f2);
      native_f1_q <= 1'b1;
      lookup_f1_q <= 1'b0;
    end else if (replay_f2) begin
      state_f1_q <= replay_state_f2;
      pc_f1_q <= pc_f2_q;
      native_f1_q <= native_f2_q;
      lookup_f1_q <= lookup_f2_q;
      wait_id_f1_q <= allocate_f2 ? buffer_allocate_id : buffer_id_f2;
      wait_half_f1_q <= pc_f2_q[FETCH_OFFSET_W];
    end else if (fault_block_f2) begin
      state_f1_q <= F1_STOP;
    end else if (correct_f2) begin
      pc_f1_q <= probe_taken_f2 ? XLEN'(tlc_native_f2) : correct_target_f2;
      native_f1_q <= probe_taken_f2 || (native_f2_q && !correct_exit_f2);
      lookup_f1_q <= !probe_taken_f2 && bpu_fetch_pred.taken
                     && (!native_f2_q || correct_exit_f2);
    end else if (fire_f1) begin
      pc_f1_q <= next_f1;
      native_f1_q <= native_f1_q && !nfp_exit_f1;
      lookup_f1_q <= bpu_fetch_nfp.hit && bpu_fetch_nfp.taken && (!native_f1_q || nfp_exit_f1);
    end else if (wake_f1) begin
      state_f1_q <= F1_RUN;
    end
  end

  // F2 registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f2_q <= 1'b0;
    end else begin
      valid_f2_q <= fire_f1 && !redirect_valid && !replay_f2 && !fault_block_f2 && !correct_f2
                    && !tlc_redirect_f2;
    end
  end

  always_ff @(posedge clk) begin
    if (fire_f1) begin
      pc_f2_q <= pc_f1_q;
      native_f2_q <= native_f1_q;
      lookup_f2_q <= tlc_read_f1;
      probe_f2_q <= probe_read_f1;
      target_f2_q <= target_f1;
      nfp_f2_q <= bpu_fetch_nfp;
    end
  end

  // F3 register: the block as it enters the queue
  fetch_block_t block_f2;

  always_comb begin
    block_f2 = '0;
    block_f2.valid = 1'b1;
    block_f2.native = native_f2_q;
    block_f2.pc = block_base_f2;
    block_f2.start = pc_f2_q[FETCH_OFFSET_W-1:0];
    block_f2.finish = (FETCH_OFFSET_W + 1)'(FETCH_BYTES);
    if (fault_f2 || buffer_fault_f2) begin
      block_f2.fault.valid = 1'b1;
      block_f2.fault.cause = fault_f2 ? fault_cause_f2 : EXC_INST_ACCESS;
      block_f2.fault.tval = pc_f2_q;
    end else begin
      block_f2.data = cache_data_f2;
      block_f2.pred = bpu_fetch_pred.pred;
      if (bpu_fetch_pred.taken) begin
        block_f2.finish = bpu_fetch_pred.finish;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_f3_q <= 1'b0;
      block_f3_q <= '0;
    end else begin
      valid_f3_q <= (accept_f2 || fault_block_f2);
      if (accept_f2 || fault_block_f2) begin
        block_f3_q <= block_f2;
      end
    end
  end

  // Fetch queue
  fetch_consume_t consume;

  assign consume = fetch_dec_window[0].native ? ndec_fetch_consume : gdec_fetch_consume;

  lod_fetch_queue #(
    .DEPTH(QUEUE_DEPTH)
  ) u_queue (
    .clk        (clk),
    .rst_n      (rst_n),
    .flush      (redirect_valid),
    .push       (valid_f3_q && !redirect_valid),
    .push_block (block_f3_q),
    .consume    (consume),
    .window     (fetch_dec_window),
    .count      (queue_count)
  );

  // Decode corrections
  logic                       dec_correct_valid;
  logic                       dec_correct_native;
  logic [XLEN-1:0]            dec_correct_pc;

  lod_fetch_correct u_correct (
    .clk                  (clk),
    .rst_n                (rst_n),
    .redirect             (redirect),
    .issue_redirect_valid (issue_fetch_redirect.valid),
    .window               (fetch_dec_window),
    .pending              (correct_valid_q),
    .bpu_valid            (dec_correct_valid),
    .bpu_native           (dec_correct_native),
    .bpu_pc               (dec_correct_pc)
  );

  // Predictor handshake
  assign fetch_bpu = '{
      f1_valid: fire_f1,
      f1_pc: pc_f1_q,
      f1_native: native_f1_q,
      f1_stall: state_f1_q == F1_RUN && !credit_f1,
      f2_accept: accept_f2,
      f2_kill: valid_f2_q && !accept_f2,
      dec_correct_valid: dec_correct_valid,
      dec_correct_native: dec_correct_native,
      dec_correct_pc: dec_correct_pc
    };

  // Cache and lookup cache maintenance from commit
  logic                       maintenance_request;
  logic                       maintenance_act;
  logic                       maintenance_done_q;

  assign maintenance_request = commit_fetch_ctrl.icache_invalidate_all
                               || commit_fetch_ctrl.icache_invalidate_line
                               || commit_fetch_ctrl.tlc_invalidate_all
                               || commit_fetch_ctrl.tlc_invalidate_line;
  assign maintenance_act = maintenance_request && !maintenance_done_q;
  assign invalidate_all = maintenance_act && commit_fetch_ctrl.icache_invalidate_all;
  assign invalidate_line = maintenance_act && commit_fetch_ctrl.icache_invalidate_line;
  assign tlc_invalidate_all = maintenance_act && commit_fetch_ctrl.tlc_invalidate_all;
  assign tlc_invalidate_line = maintenance_act && commit_fetch_ctrl.tlc_invalidate_line;
  assign fetch_commit_done = maintenance_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maintenance_done_q <= 1'b0;
    end else begin
      maintenance_done_q <= maintenance_act;
    end
  end

endmodule
