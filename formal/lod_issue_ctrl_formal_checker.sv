// Simulation twins of the issue stage control proof
module lod_issue_ctrl_formal_checker
  import lod_pkg::*;
(
  input  logic                                 clk,
  input  logic                                 rst_n,
  input  logic                                 is_valid,
  input  logic                                 is_commit_point,
  input  logic [NUM_STAGES-1:0]                stage_stall,
  input  logic                                 flush_all,
  input  logic                                 flush_front,
  input  logic                                 region_reset,
  input  logic [NUM_STAGES-1:0]                stage_valid,
  input  logic [NUM_STAGES-1:0]                stage_hold,
  input  logic [NUM_STAGES-1:0]                stage_kill,
  input  logic [NUM_STAGES-1:0][REGION_W-1:0]  stage_region,
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the commit-point bit of E5 matters for the rewind
  input  logic [NUM_STAGES-1:0]                commit_point
  /* verilator lint_on UNUSEDSIGNAL */
);

  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    issue_hold_stall: assert property (@(posedge clk) disable iff (!rst_n)
      stage_hold[s] == |(stage_stall >> s));
    issue_kill_front: assert property (@(posedge clk) disable iff (!rst_n)
      stage_kill[s] == (flush_all || (flush_front && s <= int'(ST_E4))));

    if (s > 0) begin : g_move
      issue_killed_no_advance: assert property (@(posedge clk) disable iff (!rst_n)
        stage_kill[s-1] && !stage_hold[s] |=> !stage_valid[s]);
      issue_killed_held_empty: assert property (@(posedge clk) disable iff (!rst_n)
        stage_kill[s] && stage_hold[s] |=> !stage_valid[s]);
      issue_progress: assert property (@(posedge clk) disable iff (!rst_n)
        stage_valid[s-1] && !stage_hold[s-1] && !stage_kill[s-1]
        |=> stage_valid[s] && stage_region[s] == $past(stage_region[s-1]));
      issue_bubble: assert property (@(posedge clk) disable iff (!rst_n)
        stage_hold[s-1] && !stage_hold[s] |=> !stage_valid[s]);
      issue_held_stable: assert property (@(posedge clk) disable iff (!rst_n)
        stage_hold[s] && !stage_kill[s] |=> $stable(stage_valid[s]) && $stable(stage_region[s]));
    end
  end

  issue_region_reset: assert property (@(posedge clk) disable iff (!rst_n)
    region_reset |=> stage_region[ST_IS] == '0);
  issue_region_step: assert property (@(posedge clk) disable iff (!rst_n)
    !region_reset && !flush_front |=> stage_region[ST_IS] == $past(stage_region[ST_IS])
                      + REGION_W'($past(is_valid && !stage_hold[ST_IS] && !stage_kill[ST_IS] && is_commit_point)));
  issue_region_rewind: assert property (@(posedge clk) disable iff (!rst_n)
    !region_reset && flush_front |=> stage_region[ST_IS] == $past(stage_region[ST_E5])
                                     + REGION_W'($past(commit_point[ST_E5])));
  issue_reset_empty: assert property (@(posedge clk)
    !rst_n |-> (stage_valid >> 1) == '0 && stage_region[ST_IS] == '0);

endmodule

bind lod_issue_ctrl lod_issue_ctrl_formal_checker u_issue_ctrl_formal_checker (.*);
