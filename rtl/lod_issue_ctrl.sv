// Stage control of the issue pipeline: valid, hold, kill and region per stage
module lod_issue_ctrl
  import lod_pkg::*;
(
  input  logic                   clk,
  input  logic                   rst_n,
  input  logic                   is_valid,
  input  logic                   is_commit_point,
  input  logic [NUM_STAGES-1:0]  stage_stall,
  input  logic                   flush_all,
  input  logic                   flush_front,
  input  logic                   region_reset,
  output logic [NUM_STAGES-1:0]  stage_valid,
  output logic [NUM_STAGES-1:0]  stage_hold,
  output logic [NUM_STAGES-1:0]  stage_kill,
  output logic [NUM_STAGES-1:0][REGION_W-1:0] stage_region
);

  logic [NUM_STAGES-1:0]               valid_q;
  logic [NUM_STAGES-1:0][REGION_W-1:0] region_q;
  logic [NUM_STAGES-1:0]               commit_q;
  logic [NUM_STAGES-1:0]               commit_point;
  logic [NUM_STAGES-1:0]               hold;
  logic [NUM_STAGES-1:0]               kill;
  logic [REGION_W-1:0]                 region_is_q;
  logic                                issue_advance;

  // Hold is a thermometer: a stall holds its own stage and every younger one
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      hold[s] = |(stage_stall >> s);
    end
  end

  // A mispredict kills IS to E4, a commit flush every stage
  always_comb begin
    for (int s = 0; s < NUM_STAGES; s++) begin
      kill[s] = flush_all | (flush_front & (s <= int'(ST_E4)));
    end
  end

  // Stage valid and region registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
      region_q <= '0;
      commit_q <= '0;
    end else begin
      for (int s = 1; s < NUM_STAGES; s++) begin
        if (!hold[s]) begin
          valid_q[s] <= stage_valid[s-1] & ~hold[s-1] & ~kill[s-1];
          region_q[s] <= stage_region[s-1];
          commit_q[s] <= commit_point[s-1];
        end else begin
          valid_q[s] <= valid_q[s] & ~kill[s];
        end
      end
    end
  end

  // Region counter at issue, advanced after each commit point. A mispredict
  // kill rewinds it to the region that follows the branch bundle in E5, so the
  // right path continues the live region instead of taking a new number.
  assign issue_advance = is_valid & ~hold[ST_IS] & ~kill[ST_IS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      region_is_q <= '0;
    end else if (region_reset) begin
      region_is_q <= '0;
    end else if (flush_front) begin
      region_is_q <= region_q[ST_E5] + REGION_W'(commit_q[ST_E5]);
    end else if (issue_advance && is_commit_point) begin
      region_is_q <= region_is_q + 1'b1;
    end
  end

  always_comb begin
    stage_valid = valid_q;
    stage_valid[ST_IS] = is_valid;
    stage_region = region_q;
    stage_region[ST_IS] = region_is_q;
    commit_point = commit_q;
    commit_point[ST_IS] = is_commit_point;
  end

  assign stage_hold = hold;
  assign stage_kill = kill;

endmodule
