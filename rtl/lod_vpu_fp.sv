// FP datapath of the vector unit: pipes V0 and V1 with their lanes, and the
// divide and square-root unit that only V0 feeds.
module lod_vpu_fp
  import lod_pkg::*;
  import lod_vpu_fp_pkg::*;
(
  input  logic                clk,
  /* verilator lint_off SYNCASYNCNET */
  // The bound checker also samples the reset in its disable conditions
  input  logic                rst_n,
  /* verilator lint_on SYNCASYNCNET */
  input  pipe_ctrl_t          issue_pipe,
  input  vfp_req_t [1:0]      vpu_fp_e4,
  output vfp_result_t [1:0]   fp_vpu_w,
  output vfp_result_t         fp_vpu_divide,
  output logic                fp_vpu_divide_busy
);

  // Pipes V0 and V1
  for (genvar p = 0; p < 2; p++) begin : g_pipe
    lod_vpu_fp_pipe u_pipe (
      .clk        (clk),
      .rst_n      (rst_n),
      .issue_pipe (issue_pipe),
      .request_e4 (vpu_fp_e4[p]),
      .result_w   (fp_vpu_w[p])
    );
  end

  // Divide and square root, from V0 only
  lod_vpu_fp_divide u_divide (
    .clk           (clk),
    .rst_n         (rst_n),
    .issue_pipe    (issue_pipe),
    .request_e4    (vpu_fp_e4[0]),
    .divide_result (fp_vpu_divide),
    .divide_busy   (fp_vpu_divide_busy)
  );

endmodule
