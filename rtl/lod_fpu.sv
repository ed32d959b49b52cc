module lod_fpu
  import lod_pkg::*;
(
  input  logic clk,
  input  logic rst_n,
  input  csr_cfg_t csr_cfg,
  input  pipe_ctrl_t issue_pipe,
  input  fp_req_t [1:0] issue_fpu_e4,
  output fp_result_t [1:0] fpu_issue_e7,
  output fp_result_t fpu_issue_divsqrt,
  output logic fpu_issue_divsqrt_busy
);

  assign fpu_issue_e7 = '0;
  assign fpu_issue_divsqrt = '0;
  assign fpu_issue_divsqrt_busy = '0;

endmodule
