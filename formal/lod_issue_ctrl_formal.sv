// Formal harness of the issue stage control with every stall and flush free
module lod_issue_ctrl_formal
  import lod_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   is_valid,
  input  logic                   is_commit_point,
  input  logic [NUM_STAGES-1:0]  stage_stall,
  input  logic                   flush_all,
  input  logic                   flush_front,
  input  logic                   region_reset
);

  logic [NUM_STAGES-1:0]               stage_valid;
  logic [NUM_STAGES-1:0]               stage_hold;
  logic [NUM_STAGES-1:0]               stage_kill;
  logic [NUM_STAGES-1:0][REGION_W-1:0] stage_region;

  lod_issue_ctrl dut (
    .clk             (clk),
    .rst_n           (rst_n),
    .is_valid        (is_valid),
    .is_commit_point (is_commit_point),
    .stage_stall     (stage_stall),
    .flush_all       (flush_all),
    .flush_front     (flush_front),
    .region_reset    (region_reset),
    .stage_valid     (stage_valid),
    .stage_hold      (stage_hold),
    .stage_kill      (stage_kill),
    .stage_region    (stage_region)
  );

  // Start in reset
  logic first_q = 1'b1;
  always_ff @(posedge clk) first_q <= 1'b0;
  always_comb if (first_q) assume (!rst_n);

  // Previous cycle
  logic                                was_running_q = 1'b0;
  logic [NUM_STAGES-1:0]               last_valid_q;
  logic [NUM_STAGES-1:0]               last_hold_q;
  logic [NUM_STAGES-1:0]               last_kill_q;
  logic [NUM_STAGES-1:0][REGION_W-1:0] last_region_q;
  logic                                last_region_step_q;
  logic                                last_region_reset_q;
  logic                                last_flush_front_q;
  logic [NUM_STAGES-1:0]               commit_model_q;
  logic                                last_commit_e5_q;

  // Commit-point bit of each stage, moved like the stage's bundle
  always_ff @(posedge clk) begin
    for (int s = 1; s < NUM_STAGES; s++) begin
      if (!rst_n) begin
        commit_model_q[s] <= 1'b0;
      end else if (!stage_hold[s]) begin
        commit_model_q[s] <= (s == 1) ? is_commit_point : commit_model_q[s-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    was_running_q <= rst_n;
    last_valid_q <= stage_valid;
    last_hold_q <= stage_hold;
    last_kill_q <= stage_kill;
    last_region_q <= stage_region;
    last_region_step_q <= is_valid && !stage_hold[ST_IS] && !stage_kill[ST_IS] && is_commit_point;
    last_region_reset_q <= region_reset;
    last_flush_front_q <= flush_front;
    last_commit_e5_q <= commit_model_q[ST_E5];
  end

  // Hold is a thermometer from IS up, raised by the stall of its own or an older stage
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_stage
    always_comb begin
      if (rst_n) begin
        issue_hold_stall: assert (stage_hold[s] == |(stage_stall >> s));
        issue_kill_front: assert (stage_kill[s] == (flush_all || (flush_front && s <= int'(ST_E4))));
        if (s + 1 < NUM_STAGES) begin
          issue_hold_thermometer: assert (!stage_hold[(s+1) % NUM_STAGES] || stage_hold[s]);
        end
      end
    end

    if (s > 0) begin : g_move
      always_ff @(posedge clk) begin
        if (rst_n && was_running_q) begin
          // A killed stage never advances, and a held one is emptied by its kill
          if (last_kill_q[s-1] && !last_hold_q[s]) begin
            issue_killed_no_advance: assert (!stage_valid[s]);
          end
          if (last_kill_q[s] && last_hold_q[s]) begin
            issue_killed_held_empty: assert (!stage_valid[s]);
          end

          // A live stage that is free to move arrives in the next stage with its region
          if (last_valid_q[s-1] && !last_hold_q[s-1] && !last_kill_q[s-1]) begin
            issue_progress: assert (stage_valid[s] && stage_region[s] == last_region_q[s-1]);
          end

          // A held stage against a moving one leaves a bubble, never a copy
          if (last_hold_q[s-1] && !last_hold_q[s]) begin
            issue_bubble: assert (!stage_valid[s]);
          end

          // A held stage keeps its bundle unless killed
          if (last_hold_q[s] && !last_kill_q[s]) begin
            issue_held_stable: assert (stage_valid[s] == last_valid_q[s] && stage_region[s] == last_region_q[s]);
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && was_running_q) begin
      // The IS region counts commit points and restarts on a region reset
      if (last_region_reset_q) begin
        issue_region_reset: assert (stage_region[ST_IS] == '0);
      end else if (last_flush_front_q) begin
        issue_region_rewind: assert (stage_region[ST_IS] == last_region_q[ST_E5] + REGION_W'(last_commit_e5_q));
      end else begin
        issue_region_step: assert (stage_region[ST_IS] == last_region_q[ST_IS] + REGION_W'(last_region_step_q));
      end
    end
    if (!rst_n && !was_running_q && !first_q) begin
      issue_reset_empty: assert ((stage_valid >> 1) == '0 && stage_region[ST_IS] == '0);
    end
  end

endmodule
