module lod_mmu
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  tlb_req_t fetch_mmu_itlb_req,
  output logic mmu_fetch_itlb_ready,
  output tlb_fill_t mmu_fetch_itlb_fill,
  input  tlb_req_t [1:0] lsu_mmu_dtlb_req,
  output logic [1:0] mmu_lsu_dtlb_ready,
  output tlb_fill_t mmu_lsu_dtlb_fill,
  output tlb_flush_t mmu_tlb_flush,
  output ptw_req_t mmu_lsu_ptw_req,
  input  logic lsu_mmu_ptw_ready,
  input  ptw_resp_t lsu_mmu_ptw_resp,
  input  commit_mmu_t commit_mmu_ctrl,
  output logic mmu_commit_done
);

  assign mmu_fetch_itlb_ready = '0;
  assign mmu_fetch_itlb_fill = '0;
  assign mmu_lsu_dtlb_ready = '0;
  assign mmu_lsu_dtlb_fill = '0;
  assign mmu_tlb_flush = '0;
  assign mmu_lsu_ptw_req = '0;
  assign mmu_commit_done = '0;

endmodule
