module lod_fetch
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [PADDR_W-1:0] boot_address,
  input  csr_cfg_t csr_cfg,
  output fetch_bpu_t fetch_bpu,
  input  nfp_pred_t bpu_fetch_nfp,
  input  block_pred_t bpu_fetch_pred,
  output fetch_block_t [1:0] fetch_dec_window,
  input  fetch_consume_t gdec_fetch_consume,
  input  fetch_consume_t ndec_fetch_consume,
  input  redirect_t gdec_fetch_redirect,
  input  redirect_t ndec_fetch_redirect,
  input  redirect_t issue_fetch_redirect,
  input  commit_fetch_t commit_fetch_ctrl,
  output logic fetch_commit_done,
  input  retire_t commit_retire,
  output tlb_req_t fetch_mmu_itlb_req,
  input  logic mmu_fetch_itlb_ready,
  input  tlb_fill_t mmu_fetch_itlb_fill,
  input  tlb_flush_t mmu_tlb_flush,
  output axi_ar_t fetch_biu_ar,
  input  logic biu_fetch_ar_ready,
  input  axi_r_t biu_fetch_r
);

  assign fetch_bpu = '0;
  assign fetch_dec_window = '0;
  assign fetch_commit_done = '0;
  assign fetch_mmu_itlb_req = '0;
  assign fetch_biu_ar = '0;

endmodule
