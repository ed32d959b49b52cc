module lod_lsu
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  pipe_ctrl_t issue_pipe,
  input  ls_req_t [1:0] issue_lsu_e1,
  output ls_resp_t [1:0] lsu_issue_e3,
  input  ls_data_t [1:0] issue_lsu_e5,
  output ls_return_t lsu_issue_return,
  output lsu_status_t lsu_issue_status,
  input  commit_lsu_t commit_lsu_ctrl,
  output lsu_commit_t lsu_commit_status,
  output tlb_req_t [1:0] lsu_mmu_dtlb_req,
  input  logic [1:0] mmu_lsu_dtlb_ready,
  input  tlb_fill_t mmu_lsu_dtlb_fill,
  input  tlb_flush_t mmu_tlb_flush,
  input  ptw_req_t mmu_lsu_ptw_req,
  output logic lsu_mmu_ptw_ready,
  output ptw_resp_t lsu_mmu_ptw_resp,
  output axi_ar_t lsu_biu_ar,
  input  logic biu_lsu_ar_ready,
  input  axi_r_t biu_lsu_r,
  output axi_aw_t lsu_biu_aw,
  input  logic biu_lsu_aw_ready,
  output axi_w_t lsu_biu_w,
  input  logic biu_lsu_w_ready,
  input  axi_b_t biu_lsu_b,
  input  runahead_ctrl_t runahead_ctrl,
  output lsu_runahead_t lsu_runahead
);

  assign lsu_issue_e3 = '0;
  assign lsu_issue_return = '0;
  assign lsu_issue_status = '0;
  assign lsu_commit_status = '0;
  assign lsu_mmu_dtlb_req = '0;
  assign lsu_mmu_ptw_ready = '0;
  assign lsu_mmu_ptw_resp = '0;
  assign lsu_biu_ar = '0;
  assign lsu_biu_aw = '0;
  assign lsu_biu_w = '0;
  assign lsu_runahead = '0;

endmodule
