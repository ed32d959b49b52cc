module lod_int
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  pipe_ctrl_t issue_pipe,
  input  int_req_t [2:0] issue_int_e4,
  output int_result_t [1:0] int_issue_alu_e4,
  output int_result_t int_issue_mul_e6,
  output int_result_t int_issue_div,
  output logic int_issue_div_busy,
  output redirect_t int_issue_redirect,
  output bpu_update_t int_bpu_update,
  input  runahead_ctrl_t runahead_ctrl
);

  assign int_issue_alu_e4 = '0;
  assign int_issue_mul_e6 = '0;
  assign int_issue_div = '0;
  assign int_issue_div_busy = '0;
  assign int_issue_redirect = '0;
  assign int_bpu_update = '0;

endmodule
