// Floating-point unit: two FMA pipes (FP0, FP1) with results in E7, and one
// divide/square-root unit shared by both, started from either pipe when its
// bundle leaves E4. lod_issue holds a second divide or square root in E4
// while the shared unit is busy.
module lod_fpu
  import lod_pkg::*;
(
  input  logic clk,
  /* verilator lint_off SYNCASYNCNET */
  // The bound checker also samples the reset in its disable conditions
  input  logic rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  csr_cfg_t csr_cfg,
  input  pipe_ctrl_t issue_pipe,
  input  fp_req_t [1:0] issue_fpu_e4,
  output fp_result_t [1:0] fpu_issue_e7,
  output fp_result_t fpu_issue_divsqrt,
  output logic fpu_issue_divsqrt_busy
);

  // The rounding mode arrives resolved in each request
  csr_cfg_t unused_csr_cfg;
  assign unused_csr_cfg = csr_cfg;

  // FMA pipes
  for (genvar p = 0; p < NUM_FP; p++) begin : g_pipe
    lod_fpu_pipe u_pipe (
      .clk                 (clk),
      .rst_n               (rst_n),
      .issue_pipe          (issue_pipe),
      .issue_pipe_req_e4   (issue_fpu_e4[p]),
      .pipe_issue_result_e7 (fpu_issue_e7[p])
    );
  end

  // Divide and square root start when the bundle leaves E4
  logic [NUM_FP-1:0] divsqrt_request_e4;
  logic              divsqrt_start_e4;
  fp_req_t           divsqrt_req_e4;

  always_comb begin
    for (int p = 0; p < NUM_FP; p++) begin
      divsqrt_request_e4[p] = issue_fpu_e4[p].valid
                              & ((fp_op_e'(issue_fpu_e4[p].uop.op) == FP_DIV)
                                 | (fp_op_e'(issue_fpu_e4[p].uop.op) == FP_SQRT))
                              & issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4]
                              & ~issue_pipe.kill[ST_E4];
    end
  end

  assign divsqrt_start_e4 = |divsqrt_request_e4;
  assign divsqrt_req_e4 = divsqrt_request_e4[0] ? issue_fpu_e4[0] : issue_fpu_e4[1];

  lod_fpu_divsqrt u_divsqrt (
    .clk                  (clk),
    .rst_n                (rst_n),
    .issue_pipe           (issue_pipe),
    .start_divsqrt_e4     (divsqrt_start_e4),
    .start_divsqrt_req_e4 (divsqrt_req_e4),
    .divsqrt_issue_result (fpu_issue_divsqrt),
    .divsqrt_issue_busy   (fpu_issue_divsqrt_busy)
  );

endmodule
