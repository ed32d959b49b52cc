// Assertions for lod_fpu: pipe results, divide/square-root handshake
module lod_fpu_checker
  import lod_pkg::*;
#(
  parameter int unsigned DIVSQRT_MAX_CYCLES = 40
) (
  input logic              clk,
  input logic              rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Region numbers are not checked here
  input pipe_ctrl_t        issue_pipe,
  /* verilator lint_on UNUSEDSIGNAL */
  input fp_req_t [1:0]     issue_fpu_e4,
  input fp_result_t [1:0]  fpu_issue_e7,
  input fp_result_t        fpu_issue_divsqrt,
  input logic              fpu_issue_divsqrt_busy,
  input logic [1:0]        divsqrt_request_e4,
  input logic              divsqrt_start_e4,
  input logic [NUM_STAGES-1:ST_E5] divsqrt_owner_stage
);

  // Expected occupancy of E5 to E7 for each pipe
  logic [NUM_FP-1:0] expect_e5;
  logic [NUM_FP-1:0] expect_e6;
  logic [NUM_FP-1:0] expect_e7;
  logic [NUM_FP-1:0] pipelined_e4;
  logic              divsqrt_outstanding;

  always_comb begin
    for (int p = 0; p < NUM_FP; p++) begin
      pipelined_e4[p] = issue_fpu_e4[p].valid & ~divsqrt_request_e4[p]
                        & (fp_op_e'(issue_fpu_e4[p].uop.op) != FP_DIV)
                        & (fp_op_e'(issue_fpu_e4[p].uop.op) != FP_SQRT);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_e5 <= '0;
      expect_e6 <= '0;
      expect_e7 <= '0;
    end else begin
      for (int p = 0; p < NUM_FP; p++) begin
        if (!issue_pipe.hold[ST_E5]) begin
          expect_e5[p] <= pipelined_e4[p] & issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4]
                          & ~issue_pipe.kill[ST_E4];
        end else if (issue_pipe.kill[ST_E5]) begin
          expect_e5[p] <= 1'b0;
        end
        if (!issue_pipe.hold[ST_E6]) begin
          expect_e6[p] <= expect_e5[p] & issue_pipe.valid[ST_E5] & ~issue_pipe.hold[ST_E5]
                          & ~issue_pipe.kill[ST_E5];
        end else if (issue_pipe.kill[ST_E6]) begin
          expect_e6[p] <= 1'b0;
        end
        if (!issue_pipe.hold[ST_E7]) begin
          expect_e7[p] <= expect_e6[p] & issue_pipe.valid[ST_E6] & ~issue_pipe.hold[ST_E6]
                          & ~issue_pipe.kill[ST_E6];
        end else if (issue_pipe.kill[ST_E7]) begin
          expect_e7[p] <= 1'b0;
        end
      end
    end
  end

  // Divide or square root started and neither delivered nor aborted
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divsqrt_outstanding <= 1'b0;
    end else if (divsqrt_start_e4) begin
      divsqrt_outstanding <= 1'b1;
    end else if (fpu_issue_divsqrt.valid | ~fpu_issue_divsqrt_busy) begin
      divsqrt_outstanding <= 1'b0;
    end
  end

  // Pipe results
  for (genvar p = 0; p < NUM_FP; p++) begin : g_pipe
    a_e7_needs_operation :
    assert property (@(posedge clk) disable iff (!rst_n) fpu_issue_e7[p].valid |-> expect_e7[p])
    else $error("FP%0d result in E7 without an operation", p);

    a_e7_delivered :
    assert property (@(posedge clk) disable iff (!rst_n)
      expect_e7[p] & issue_pipe.valid[ST_E7] |-> fpu_issue_e7[p].valid)
    else $error("FP%0d operation in E7 without a result", p);

    a_e7_known :
    assert property (@(posedge clk) disable iff (!rst_n) fpu_issue_e7[p].valid |-> !$isunknown(
      {fpu_issue_e7[p].data, fpu_issue_e7[p].flags}
    ))
    else $error("FP%0d result has unknown bits", p);
  end

  // Divide and square root handshake
  a_one_divsqrt_per_bundle :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(divsqrt_request_e4[0] & divsqrt_request_e4[1]))
  else $error("two divides or square roots leave E4 together");

  a_no_start_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n) divsqrt_start_e4 |-> !fpu_issue_divsqrt_busy)
  else $error("divide or square root left E4 while the unit is busy");

  a_start_sets_busy :
  assert property (@(posedge clk) disable iff (!rst_n) divsqrt_start_e4 |=> fpu_issue_divsqrt_busy)
  else $error("divide or square root started without busy");

  a_pulse_while_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_issue_divsqrt.valid |-> fpu_issue_divsqrt_busy)
  else $error("divide or square root result while idle");

  a_pulse_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_issue_divsqrt.valid |=> !fpu_issue_divsqrt_busy)
  else $error("divide or square root still busy after its result");

  a_pulse_needs_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    fpu_issue_divsqrt.valid |-> divsqrt_outstanding)
  else $error("divide or square root result without an operation");

  a_owner_one_stage :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_issue_divsqrt_busy |-> $onehot(
    divsqrt_owner_stage
  ))
  else $error("divide or square root owner is not in exactly one stage");

  a_busy_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
    fpu_issue_divsqrt_busy
  ) |-> ##[1:DIVSQRT_MAX_CYCLES] !fpu_issue_divsqrt_busy)
  else $error("divide or square root busy too long");

  a_busy_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    fpu_issue_divsqrt_busy
  ) && !$isunknown(
    fpu_issue_divsqrt.valid
  ))
  else $error("divide or square root control has unknown bits");

  a_divsqrt_known :
  assert property (@(posedge clk) disable iff (!rst_n) fpu_issue_divsqrt.valid |-> !$isunknown(
    {fpu_issue_divsqrt.data, fpu_issue_divsqrt.flags}
  ))
  else $error("divide or square root result has unknown bits");

endmodule

bind lod_fpu lod_fpu_checker u_fpu_checker (
  .clk                    (clk),
  .rst_n                  (rst_n),
  .issue_pipe             (issue_pipe),
  .issue_fpu_e4           (issue_fpu_e4),
  .fpu_issue_e7           (fpu_issue_e7),
  .fpu_issue_divsqrt      (fpu_issue_divsqrt),
  .fpu_issue_divsqrt_busy (fpu_issue_divsqrt_busy),
  .divsqrt_request_e4     (divsqrt_request_e4),
  .divsqrt_start_e4       (divsqrt_start_e4),
  .divsqrt_owner_stage    (u_divsqrt.owner_stage)
);
