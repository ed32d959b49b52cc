// Handshake, flush and fill checks of the page walker
/* verilator lint_off UNUSEDSIGNAL */
// A checker watches only part of each bus it is given
module lod_mmu_checker
  import lod_pkg::*;
(
  input  logic            clk,
  input  logic            rst_n,
  input  tlb_req_t        fetch_mmu_itlb_req,
  input  logic            mmu_fetch_itlb_ready,
  input  tlb_fill_t       mmu_fetch_itlb_fill,
  input  tlb_req_t [1:0]  lsu_mmu_dtlb_req,
  input  logic [1:0]      mmu_lsu_dtlb_ready,
  input  tlb_fill_t       mmu_lsu_dtlb_fill,
  input  tlb_flush_t      mmu_tlb_flush,
  input  ptw_req_t        mmu_lsu_ptw_req,
  input  logic            lsu_mmu_ptw_ready,
  input  ptw_resp_t       lsu_mmu_ptw_resp,
  input  commit_mmu_t     commit_mmu_ctrl,
  input  logic            mmu_commit_done
);

  localparam int unsigned NUM_WALKS = 2;

  function automatic bit fill_consistent(input tlb_fill_t fill);
    return !(fill.page_fault && fill.access_fault)
        && fill.entry.valid == !(fill.page_fault || fill.access_fault)
        && fill.entry.vpn == fill.vpn;
  endfunction

  // Requesters hold a miss until we take it
  itlb_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    fetch_mmu_itlb_req.valid && !mmu_fetch_itlb_ready
      |=> fetch_mmu_itlb_req.valid && $stable(fetch_mmu_itlb_req.vpn) && $stable(fetch_mmu_itlb_req.asid));
  dtlb0_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_mmu_dtlb_req[0].valid && !mmu_lsu_dtlb_ready[0]
      |=> lsu_mmu_dtlb_req[0].valid && $stable(lsu_mmu_dtlb_req[0].vpn) && $stable(lsu_mmu_dtlb_req[0].asid));
  dtlb1_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_mmu_dtlb_req[1].valid && !mmu_lsu_dtlb_ready[1]
      |=> lsu_mmu_dtlb_req[1].valid && $stable(lsu_mmu_dtlb_req[1].vpn) && $stable(lsu_mmu_dtlb_req[1].asid));

  ready_only_with_request: assert property (@(posedge clk) disable iff (!rst_n)
    (mmu_fetch_itlb_ready |-> fetch_mmu_itlb_req.valid)
    and (mmu_lsu_dtlb_ready[0] |-> lsu_mmu_dtlb_req[0].valid)
    and (mmu_lsu_dtlb_ready[1] |-> lsu_mmu_dtlb_req[1].valid));

  reset_quiet: assert property (@(posedge clk)
    !rst_n |-> !mmu_fetch_itlb_ready && mmu_lsu_dtlb_ready == '0 && !mmu_fetch_itlb_fill.valid
               && !mmu_lsu_dtlb_fill.valid && !mmu_tlb_flush.valid && !mmu_lsu_ptw_req.valid
               && !mmu_commit_done);

  // Page-table reads
  ptw_req_held: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_lsu_ptw_req.valid && !lsu_mmu_ptw_ready |=> mmu_lsu_ptw_req.valid && $stable(mmu_lsu_ptw_req));
  ptw_req_shape: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_lsu_ptw_req.valid |-> !mmu_lsu_ptw_req.bitmap && mmu_lsu_ptw_req.paddr[2:0] == 3'b000);

  logic [NUM_WALKS-1:0] read_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_open_q <= '0;
    end else begin
      if (lsu_mmu_ptw_resp.valid) begin
        read_open_q[lsu_mmu_ptw_resp.walk_id] <= 1'b0;
      end
      if (mmu_lsu_ptw_req.valid && lsu_mmu_ptw_ready) begin
        read_open_q[mmu_lsu_ptw_req.walk_id] <= 1'b1;
      end
    end
  end

  ptw_one_read_per_walk: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_lsu_ptw_req.valid && lsu_mmu_ptw_ready |-> !read_open_q[mmu_lsu_ptw_req.walk_id]);
  ptw_response_expected: assert property (@(posedge clk) disable iff (!rst_n)
    lsu_mmu_ptw_resp.valid |-> read_open_q[lsu_mmu_ptw_resp.walk_id]);

  // Fills
  itlb_fill_shape: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_fetch_itlb_fill.valid |-> fill_consistent(mmu_fetch_itlb_fill) && !$isunknown(mmu_fetch_itlb_fill));
  dtlb_fill_shape: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_lsu_dtlb_fill.valid |-> fill_consistent(mmu_lsu_dtlb_fill) && !$isunknown(mmu_lsu_dtlb_fill));
  no_fill_with_flush: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_tlb_flush.valid |-> !mmu_fetch_itlb_fill.valid && !mmu_lsu_dtlb_fill.valid);

  // Flush requests are single pulses, each answered by one done pulse
  logic flush_open_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flush_open_q <= 1'b0;
    end else if (commit_mmu_ctrl.sfence || commit_mmu_ctrl.flush_all) begin
      flush_open_q <= 1'b1;
    end else if (mmu_commit_done) begin
      flush_open_q <= 1'b0;
    end
  end

  flush_one_at_a_time: assert property (@(posedge clk) disable iff (!rst_n)
    commit_mmu_ctrl.sfence || commit_mmu_ctrl.flush_all |-> !flush_open_q);
  flush_done_expected: assert property (@(posedge clk) disable iff (!rst_n)
    mmu_commit_done |-> flush_open_q);
  flush_broadcast: assert property (@(posedge clk) disable iff (!rst_n)
    commit_mmu_ctrl.sfence || commit_mmu_ctrl.flush_all |=> mmu_tlb_flush.valid);

endmodule

bind lod_mmu lod_mmu_checker u_mmu_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .fetch_mmu_itlb_req   (fetch_mmu_itlb_req),
  .mmu_fetch_itlb_ready (mmu_fetch_itlb_ready),
  .mmu_fetch_itlb_fill  (mmu_fetch_itlb_fill),
  .lsu_mmu_dtlb_req     (lsu_mmu_dtlb_req),
  .mmu_lsu_dtlb_ready   (mmu_lsu_dtlb_ready),
  .mmu_lsu_dtlb_fill    (mmu_lsu_dtlb_fill),
  .mmu_tlb_flush        (mmu_tlb_flush),
  .mmu_lsu_ptw_req      (mmu_lsu_ptw_req),
  .lsu_mmu_ptw_ready    (lsu_mmu_ptw_ready),
  .lsu_mmu_ptw_resp     (lsu_mmu_ptw_resp),
  .commit_mmu_ctrl      (commit_mmu_ctrl),
  .mmu_commit_done      (mmu_commit_done)
);
