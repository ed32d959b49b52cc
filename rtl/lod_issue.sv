module lod_issue
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  bundle_t gdec_issue_bundle,
  input  bundle_t ndec_issue_bundle,
  output logic issue_dec_stall,
  output logic issue_dec_flush,
  output redirect_t issue_fetch_redirect,
  output pipe_ctrl_t issue_pipe,
  output int_req_t [2:0] issue_int_e4,
  input  int_result_t [1:0] int_issue_alu_e4,
  input  int_result_t int_issue_mul_e6,
  input  int_result_t int_issue_div,
  input  logic int_issue_div_busy,
  input  redirect_t int_issue_redirect,
  output fp_req_t [1:0] issue_fpu_e4,
  input  fp_result_t [1:0] fpu_issue_e7,
  input  fp_result_t fpu_issue_divsqrt,
  input  logic fpu_issue_divsqrt_busy,
  output ls_req_t [1:0] issue_lsu_e1,
  input  ls_resp_t [1:0] lsu_issue_e3,
  output ls_data_t [1:0] issue_lsu_e5,
  input  ls_return_t lsu_issue_return,
  input  lsu_status_t lsu_issue_status,
  output w_bundle_t issue_commit_w,
  input  commit_ctrl_t commit_issue_ctrl,
  input  redirect_t commit_issue_redirect,
  input  logic [NUM_ARCH_REGS-1:0][XLEN-1:0] commit_issue_shadow_x,
  input  logic [NUM_ARCH_REGS-1:0][FLEN-1:0] commit_issue_shadow_f,
  input  runahead_ctrl_t runahead_ctrl,
  output issue_runahead_t issue_runahead
);

  assign issue_dec_stall = '0;
  assign issue_dec_flush = '0;
  assign issue_fetch_redirect = '0;
  assign issue_pipe = '0;
  assign issue_int_e4 = '0;
  assign issue_fpu_e4 = '0;
  assign issue_lsu_e1 = '0;
  assign issue_lsu_e5 = '0;
  assign issue_commit_w = '0;
  assign issue_runahead = '0;

endmodule
