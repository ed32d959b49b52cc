// Sequence machine of the commit unit. FENCE with stores left, FENCE.I,
// SFENCE.VMA and the firmware maintenance operations hold W while it drains
// the store buffer, sends one request to the D-cache, the TLBs or fetch and
// waits for the done pulse. WFI holds W until an interrupt wakes it. The
// translation generation is counted here too.
module lod_commit_seq
  import lod_pkg::*;
  import lod_commit_pkg::*;
(
  input  logic                     clk,
  input  logic                     rst_n,

  // Start and kind, from the W decision
  input  logic                     seq_start_w,
  input  logic                     wfi_w,
  input  logic                     fence_i_w,
  input  logic                     sfence_w,
  input  logic                     tlb_flush_w,
  input  logic                     icache_inval_w,
  input  logic                     dcache_clean_w,
  input  logic                     tlc_inval_w,
  input  logic                     uint_entry_w,

  // Operands of the held bundle
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the operands and the instruction's register fields are read
  input  w_bundle_t                w_bundle,
  /* verilator lint_on UNUSEDSIGNAL */

  // Progress
  input  logic                     sb_empty,
  input  logic                     clean_done,
  input  logic                     fetch_done,
  input  logic                     mmu_done,
  input  logic                     wfi_wake,

  output seq_state_e               seq_q,
  output logic [GENERATION_W-1:0]  generation_q,

  // Requests
  output logic                     lsu_drain,
  output logic                     lsu_clean_all,
  output logic                     lsu_clean_line,
  output commit_mmu_t              commit_mmu_ctrl,
  output commit_fetch_t            commit_fetch_ctrl
);

  seq_state_e  seq_d;
  seq_kind_e   seq_kind_q;
  seq_kind_e   seq_kind_d;

  // Sequence state
  always_comb begin
    seq_d = seq_q;
    seq_kind_d = seq_kind_q;
    unique case (seq_q)
      SEQ_IDLE: begin
        if (seq_start_w) begin
          if (wfi_w) begin
            seq_d = SEQ_WFI;
          end else begin
            seq_d = SEQ_DRAIN;
          end
          if (fence_i_w) begin
            seq_kind_d = SEQ_KIND_FENCE_I;
          end else if (sfence_w) begin
            seq_kind_d = SEQ_KIND_SFENCE;
          end else if (tlb_flush_w) begin
            seq_kind_d = SEQ_KIND_TLB_FLUSH;
          end else if (icache_inval_w) begin
            seq_kind_d = SEQ_KIND_ICACHE;
          end else if (dcache_clean_w) begin
            seq_kind_d = SEQ_KIND_DCACHE;
          end else if (tlc_inval_w) begin
            seq_kind_d = SEQ_KIND_TLC;
          end else begin
            seq_kind_d = SEQ_KIND_FENCE;
          end
        end
      end
      SEQ_DRAIN: begin
        if (sb_empty) begin
          unique case (seq_kind_q)
            SEQ_KIND_FENCE_I,
            SEQ_KIND_DCACHE:    seq_d = SEQ_CLEAN;
            SEQ_KIND_SFENCE,
            SEQ_KIND_TLB_FLUSH: seq_d = SEQ_SFENCE;
            SEQ_KIND_ICACHE,
            SEQ_KIND_TLC:       seq_d = SEQ_INVALIDATE;
            default:            seq_d = SEQ_RETIRE;
          endcase
        end
      end
      SEQ_CLEAN: begin
        if (clean_done) begin
          seq_d = (seq_kind_q == SEQ_KIND_DCACHE) ? SEQ_RETIRE : SEQ_INVALIDATE;
        end
      end
      SEQ_INVALIDATE: begin
        if (fetch_done) begin
          seq_d = SEQ_RETIRE;
        end
      end
      SEQ_SFENCE: begin
        seq_d = mmu_done ? SEQ_RETIRE : SEQ_SFENCE_WAIT;
      end
      SEQ_SFENCE_WAIT: begin
        if (mmu_done) begin
          seq_d = SEQ_RETIRE;
        end
      end
      SEQ_WFI: begin
        if (wfi_wake) begin
          seq_d = SEQ_IDLE;
        end
      end
      default: begin
        seq_d = SEQ_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q <= SEQ_IDLE;
      seq_kind_q <= SEQ_KIND_FENCE;
    end else begin
      seq_q <= seq_d;
      seq_kind_q <= seq_kind_d;
    end
  end

  // Generation advances as a TLB flush or lookup invalidate starts, and at
  // micro-interrupt entry
  logic generation_step;

  assign generation_step = ((seq_q == SEQ_DRAIN) & sb_empty
                            & ((seq_kind_q == SEQ_KIND_SFENCE) | (seq_kind_q == SEQ_KIND_TLB_FLUSH)
                               | (seq_kind_q == SEQ_KIND_TLC)))
                         | uint_entry_w;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      generation_q <= '0;
    end else if (generation_step) begin
      generation_q <= generation_q + 1'b1;
    end
  end

  // A register 0 operand of a firmware operation names the whole structure
  logic maintenance_all;

  assign maintenance_all = w_bundle.sys_rs1_zero;

  assign lsu_drain = (seq_q == SEQ_DRAIN);
  assign lsu_clean_all = (seq_q == SEQ_CLEAN)
                       & ((seq_kind_q == SEQ_KIND_FENCE_I) | maintenance_all);
  assign lsu_clean_line = (seq_q == SEQ_CLEAN) & (seq_kind_q == SEQ_KIND_DCACHE)
                        & ~maintenance_all;

  // The TLB flush request is a single pulse, answered by one done pulse.
  // SFENCE.VMA with rs1 = x0 covers every address, with rs2 = x0 every ASID.
  // The firmware flush covers every ASID.
  logic tlb_flush_seq;

  assign tlb_flush_seq = (seq_kind_q == SEQ_KIND_TLB_FLUSH);

  always_comb begin
    commit_mmu_ctrl.sfence = (seq_q == SEQ_SFENCE);
    commit_mmu_ctrl.flush_all = 1'b0;
    commit_mmu_ctrl.flush.valid = (seq_q == SEQ_SFENCE);
    commit_mmu_ctrl.flush.all_addresses = tlb_flush_seq ? maintenance_all
                                                        : (w_bundle.fault_inst[19:15] == 5'd0);
    commit_mmu_ctrl.flush.all_asids = tlb_flush_seq | (w_bundle.fault_inst[24:20] == 5'd0);
    commit_mmu_ctrl.flush.vpn = w_bundle.sys_a[VPN_W+PAGE_OFFSET_W-1:PAGE_OFFSET_W];
    commit_mmu_ctrl.flush.asid = w_bundle.sys_b[ASID_W-1:0];
  end

  logic invalidate_state;

  assign invalidate_state = (seq_q == SEQ_INVALIDATE);

  always_comb begin
    commit_fetch_ctrl.icache_invalidate_all = invalidate_state & ((seq_kind_q == SEQ_KIND_FENCE_I)
                                            | ((seq_kind_q == SEQ_KIND_ICACHE) & maintenance_all));
    commit_fetch_ctrl.icache_invalidate_line = invalidate_state & (seq_kind_q == SEQ_KIND_ICACHE)
                                             & ~maintenance_all;
    commit_fetch_ctrl.tlc_invalidate_all = invalidate_state & (seq_kind_q == SEQ_KIND_TLC) & maintenance_all;
    commit_fetch_ctrl.tlc_invalidate_line = invalidate_state & (seq_kind_q == SEQ_KIND_TLC) & ~maintenance_all;
    commit_fetch_ctrl.address = w_bundle.sys_a;
  end

endmodule
