module lod_commit
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  logic [PADDR_W-1:0] boot_address,
  input  logic [XLEN-1:0] hart_id,
  input  logic [XLEN-1:0] time_value,
  input  logic m_external_irq,
  input  logic s_external_irq,
  input  logic m_software_irq,
  output csr_cfg_t csr_cfg,
  input  w_bundle_t issue_commit_w,
  output commit_ctrl_t commit_issue_ctrl,
  output redirect_t commit_issue_redirect,
  output logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x,
  output logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f,
  output retire_t commit_retire,
  output commit_lsu_t commit_lsu_ctrl,
  input  lsu_commit_t lsu_commit_status,
  input  lsu_status_t lsu_issue_status,
  output commit_mmu_t commit_mmu_ctrl,
  input  logic mmu_commit_done,
  output commit_fetch_t commit_fetch_ctrl,
  input  logic fetch_commit_done,
  input  uint_req_t bpu_commit_uint,
  output logic commit_bpu_uint_ack,
  input  logic biu_commit_bus_error,
  input  runahead_ctrl_t runahead_ctrl,
  output commit_runahead_t commit_runahead
);

  assign csr_cfg = '0;
  assign commit_issue_ctrl = '0;
  assign commit_issue_redirect = '0;
  assign commit_issue_shadow_x = '0;
  assign commit_issue_shadow_f = '0;
  assign commit_retire = '0;
  assign commit_lsu_ctrl = '0;
  assign commit_mmu_ctrl = '0;
  assign commit_fetch_ctrl = '0;
  assign commit_bpu_uint_ack = '0;
  assign commit_runahead = '0;

endmodule
