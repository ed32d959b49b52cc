// Assertions for lod_vpu_fp: lanes in step with the part record, divide handshake
module lod_vpu_fp_checker
  import lod_pkg::*;
  import lod_vpu_fp_pkg::*;
#(
  parameter int unsigned RUN_MAX_CYCLES = 4 * 36
) (
  input logic                         clk,
  input logic                         rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Region numbers and most request fields are not checked here
  input pipe_ctrl_t                   issue_pipe,
  input vfp_req_t [1:0]               vpu_fp_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  input vfp_result_t [1:0]            fp_vpu_w,
  input vfp_result_t                  fp_vpu_divide,
  input logic                         fp_vpu_divide_busy,
  input logic [1:0]                   pipe_valid_e7,
  input logic [1:0][LANES-1:0]        pipe_take_e7,
  input logic [1:0][LANES-1:0]        lane_valid_e7,
  input logic [1:0]                   divide_state,
  input logic [NUM_STAGES-1:0]        divide_owner_stage
);

  localparam logic [1:0] STATE_IDLE = 2'd0;
  localparam logic [1:0] STATE_RUN = 2'd1;
  localparam logic [1:0] STATE_DONE = 2'd2;

  // Lanes and the part record move together, so a lane has a result in E7
  // exactly where the part takes one
  for (genvar p = 0; p < 2; p++) begin : g_pipe
    a_lanes_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      lane_valid_e7[p] == ((pipe_valid_e7[p] & issue_pipe.valid[ST_E7]) ? pipe_take_e7[p] : '0))
    else $error("pipe %0d: lane results %b out of step with the part record", p, lane_valid_e7[p]);

    a_valid_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(fp_vpu_w[p].valid))
    else $error("pipe %0d: result valid unknown", p);

    a_result_known :
    assert property (@(posedge clk) disable iff (!rst_n) fp_vpu_w[p].valid |-> !$isunknown(
      {fp_vpu_w[p].write, fp_vpu_w[p].data, fp_vpu_w[p].flags}
    ))
    else $error("pipe %0d: result has unknown bits", p);
  end

  // Divide: the owner is tracked exactly while a part is held
  a_owner_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
    divide_owner_stage
  ) && ((divide_state == STATE_IDLE) == (divide_owner_stage == '0)))
  else $error("divide owner stage %b in state %0d", divide_owner_stage, divide_state);

  a_divide_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    (vpu_fp_e4[0].valid && vpu_fp_e4[0].uop.divide && issue_pipe.valid[ST_E4]
     && !issue_pipe.hold[ST_E4] && !issue_pipe.kill[ST_E4]) |-> !fp_vpu_divide_busy)
  else $error("a divide part left E4 while the divider was busy");

  a_divide_only_v0 :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(vpu_fp_e4[1].valid && vpu_fp_e4[1].uop.divide && issue_pipe.valid[ST_E4]))
  else $error("a divide part in V1");

  a_owner_waits :
  assert property (@(posedge clk) disable iff (!rst_n)
    (divide_owner_stage[ST_W] && !issue_pipe.hold[ST_W] && !issue_pipe.kill[ST_W])
    |-> (divide_state == STATE_DONE) && fp_vpu_divide.valid)
  else $error("a divide bundle left W before its result");

  a_divide_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
    {fp_vpu_divide_busy, fp_vpu_divide.valid}
  ))
  else $error("divide busy or valid unknown");

  a_divide_known :
  assert property (@(posedge clk) disable iff (!rst_n) fp_vpu_divide.valid |-> !$isunknown(
    {fp_vpu_divide.write, fp_vpu_divide.data, fp_vpu_divide.flags}
  ))
  else $error("divide result has unknown bits");

  // Elements always finish: four single or two double elements per part
  int unsigned run_cycles;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_cycles <= 0;
    end else if (divide_state == STATE_RUN) begin
      run_cycles <= run_cycles + 1;
    end else begin
      run_cycles <= 0;
    end
  end

  a_divide_progress :
  assert property (@(posedge clk) disable iff (!rst_n) run_cycles <= RUN_MAX_CYCLES)
  else $error("divide part running for %0d cycles", run_cycles);

endmodule

bind lod_vpu_fp lod_vpu_fp_checker u_vpu_fp_checker (
  .clk                (clk),
  .rst_n              (rst_n),
  .issue_pipe         (issue_pipe),
  .vpu_fp_e4          (vpu_fp_e4),
  .fp_vpu_w          (fp_vpu_w),
  .fp_vpu_divide      (fp_vpu_divide),
  .fp_vpu_divide_busy (fp_vpu_divide_busy),
  .pipe_valid_e7      ({g_pipe[1].u_pipe.valid_e7, g_pipe[0].u_pipe.valid_e7}),
  .pipe_take_e7       ({g_pipe[1].u_pipe.side_e7.take, g_pipe[0].u_pipe.side_e7.take}),
  .lane_valid_e7      ({
    g_pipe[1].u_pipe.g_lane[3].u_lane.pipe_issue_result_e7.valid,
    g_pipe[1].u_pipe.g_lane[2].u_lane.pipe_issue_result_e7.valid,
    g_pipe[1].u_pipe.g_lane[1].u_lane.pipe_issue_result_e7.valid,
    g_pipe[1].u_pipe.g_lane[0].u_lane.pipe_issue_result_e7.valid,
    g_pipe[0].u_pipe.g_lane[3].u_lane.pipe_issue_result_e7.valid,
    g_pipe[0].u_pipe.g_lane[2].u_lane.pipe_issue_result_e7.valid,
    g_pipe[0].u_pipe.g_lane[1].u_lane.pipe_issue_result_e7.valid,
    g_pipe[0].u_pipe.g_lane[0].u_lane.pipe_issue_result_e7.valid
  }),
  .divide_state       (u_divide.state),
  .divide_owner_stage (u_divide.owner_stage)
);
