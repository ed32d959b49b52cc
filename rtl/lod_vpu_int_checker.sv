// Assertions for one vector integer lane: request rules, results, divider handshake
module lod_vpu_int_checker
  import lod_pkg::*;
  import lod_vpu_pkg::*;
#(
  parameter bit HAS_MULTIPLY = 1'b1
) (
  input logic             clk,
  input logic             rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Regions, operands and vxsat are not checked here
  input pipe_ctrl_t       issue_pipe,
  input vpu_int_req_t     vpu_lane_req_e4,
  input vpu_int_result_t  lane_vpu_result_e7,
  input vpu_int_result_t  lane_vpu_divide,
  /* verilator lint_on UNUSEDSIGNAL */
  input logic             lane_vpu_divide_busy
);

  logic leave_e4;
  assign leave_e4 = issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];

  // Requests
  assert property (@(posedge clk) disable iff (!rst_n)
    vpu_lane_req_e4.valid |-> issue_pipe.valid[ST_E4] && vpu_lane_req_e4.ctrl.legal)
  else $error("lane request in E4 without a bundle there, or with an illegal operation");

  assert property (@(posedge clk) disable iff (!rst_n)
    vpu_lane_req_e4.valid && (vpu_lane_req_e4.ctrl.widen || vpu_lane_req_e4.ctrl.narrow)
    |-> vpu_lane_req_e4.sew != SEW_64)
  else $error("widening or narrowing part at SEW 64");

  assert property (@(posedge clk) disable iff (!rst_n)
    vpu_lane_req_e4.valid |-> HAS_MULTIPLY || !vpu_lane_req_e4.ctrl.needs_v0)
  else $error("multiply or divide part on a pipe without the multiplier");

  assert property (@(posedge clk) disable iff (!rst_n)
    vpu_lane_req_e4.valid && vpu_lane_req_e4.ctrl.divide && leave_e4 |-> !lane_vpu_divide_busy)
  else $error("divide part started while the divider is busy");

  // Results
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_vpu_result_e7.valid |-> issue_pipe.valid[ST_E7])
  else $error("lane result with no bundle in E7");

  assert property (@(posedge clk) disable iff (!rst_n)
    lane_vpu_result_e7.write |-> lane_vpu_result_e7.valid && !$isunknown(
    lane_vpu_result_e7.data
  ))
  else $error("lane result written while not valid, or with unknown data");

  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {lane_vpu_result_e7.valid, lane_vpu_divide.valid, lane_vpu_divide_busy}
  ))
  else $error("lane valid or busy unknown");

  // Divider: one pulse, never while busy
  assert property (@(posedge clk) disable iff (!rst_n)
    lane_vpu_divide.valid |-> !lane_vpu_divide_busy ##1 !lane_vpu_divide.valid)
  else $error("divide result longer than one cycle, or while busy");

  assert property (@(posedge clk) disable iff (!rst_n) lane_vpu_divide.write |-> !$isunknown(
    lane_vpu_divide.data
  ))
  else $error("divide result with unknown data");

endmodule

bind lod_vpu_int_pipe lod_vpu_int_checker #(
  .HAS_MULTIPLY(HAS_MULTIPLY)
) u_vpu_int_checker (
  .clk                  (clk),
  .rst_n                (rst_n),
  .issue_pipe           (issue_pipe),
  .vpu_lane_req_e4      (vpu_lane_req_e4),
  .lane_vpu_result_e7   (lane_vpu_result_e7),
  .lane_vpu_divide      (lane_vpu_divide),
  .lane_vpu_divide_busy (lane_vpu_divide_busy)
);
