// FP datapath of one vector pipe (V0 or V1), E4 to E7. Four scalar FMA pipes
// work as lanes on the elements of one part, under the same stage control as
// the rest of the pipeline. The side record travels beside them from E4 and
// in E7 takes the lane results into the old destination: elements in place,
// narrowed halves, or compare bits at the part's mask positions.
module lod_vpu_fp_pipe
  import lod_pkg::*;
  import lod_vpu_fp_pkg::*;
(
  input  logic        clk,
  input  logic        rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Region numbers are not needed here
  input  pipe_ctrl_t  issue_pipe,
  /* verilator lint_on UNUSEDSIGNAL */
  input  vfp_req_t    request_e4,
  output vfp_result_t result_e7
);

  // E4: lane requests and side record
  fp_req_t [LANES-1:0] lane_request_e4;
  vfp_side_t           side_e4;

  lod_vpu_fp_operands u_operands (
    .request_e4      (request_e4),
    .lane_request_e4 (lane_request_e4),
    .side_e4         (side_e4)
  );

  // Lanes
  fp_result_t [LANES-1:0] lane_result_e7;

  for (genvar j = 0; j < LANES; j++) begin : g_lane
    lod_fpu_pipe u_lane (
      .clk                  (clk),
      .rst_n                (rst_n),
      .issue_pipe           (issue_pipe),
      .issue_pipe_req_e4    (lane_request_e4[j]),
      .pipe_issue_result_e7 (lane_result_e7[j])
    );
  end

  // Side record valid bits, moved like the lanes' own
  logic live_e4;
  logic valid_e5;
  logic live_e5;
  logic valid_e6;
  logic live_e6;
  logic valid_e7;

  assign live_e4 = request_e4.valid & ~request_e4.uop.divide & issue_pipe.valid[ST_E4]
                   & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];
  assign live_e5 = valid_e5 & issue_pipe.valid[ST_E5] & ~issue_pipe.hold[ST_E5]
                   & ~issue_pipe.kill[ST_E5];
  assign live_e6 = valid_e6 & issue_pipe.valid[ST_E6] & ~issue_pipe.hold[ST_E6]
                   & ~issue_pipe.kill[ST_E6];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e5 <= 1'b0;
      valid_e6 <= 1'b0;
      valid_e7 <= 1'b0;
    end else begin
      if (!issue_pipe.hold[ST_E5]) begin
        valid_e5 <= live_e4;
      end else if (issue_pipe.kill[ST_E5]) begin
        valid_e5 <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E6]) begin
        valid_e6 <= live_e5;
      end else if (issue_pipe.kill[ST_E6]) begin
        valid_e6 <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E7]) begin
        valid_e7 <= live_e6;
      end else if (issue_pipe.kill[ST_E7]) begin
        valid_e7 <= 1'b0;
      end
    end
  end

  vfp_side_t side_e5;
  vfp_side_t side_e6;
  vfp_side_t side_e7;

  always_ff @(posedge clk) begin
    if (live_e4 && !issue_pipe.hold[ST_E5]) begin
      side_e5 <= side_e4;
    end
    if (live_e5 && !issue_pipe.hold[ST_E6]) begin
      side_e6 <= side_e5;
    end
    if (live_e6 && !issue_pipe.hold[ST_E7]) begin
      side_e7 <= side_e6;
    end
  end

  // E7: lane results into the old destination. Lane k writes word k, or a
  // double into words k and k + 1. The selects come from the part record
  // alone, so each result bit passes one AND-OR level after its lane.
  localparam int unsigned WORDS = VLEN / 32;

  logic [WORDS-1:0]       word_low_e7;
  logic [WORDS-1:0]       word_high_e7;
  logic [WORDS-1:0]       word_base_e7;
  logic [31:0]            bit_compare_e7;
  logic [LANES-1:0]       compare_e7;
  logic [LANES-1:0][31:0] lane_low_e7;
  logic [VLEN-1:0]        data_e7;
  logic [4:0]             flags_e7;

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      word_low_e7[w] = side_e7.take[w] & (side_e7.place != PLACE_MASK);
      word_high_e7[w] = (w % 2 == 1) & (side_e7.place == PLACE_64) & side_e7.take[w-(w%2)];
      word_base_e7[w] = ~word_low_e7[w] & ~word_high_e7[w];
    end
    for (int b = 0; b < 32; b++) begin
      bit_compare_e7[b] = (side_e7.place == PLACE_MASK) & side_e7.take[b%LANES]
                          & (side_e7.mask_group == PART_W'(b / LANES));
    end
  end

  // Round to odd: the lane rounded towards zero, so an inexact result only
  // needs its last bit set
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_low_e7[k] = lane_result_e7[k].data[31:0];
      lane_low_e7[k][0] = lane_result_e7[k].data[0] | (side_e7.rod & lane_result_e7[k].flags[0]);
      compare_e7[k] = lane_result_e7[k].data[0] ^ side_e7.invert;
    end
  end

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      data_e7[32*w+:32] = ({32{word_base_e7[w]}} & side_e7.base[32*w+:32])
                          | ({32{word_low_e7[w]}} & lane_low_e7[w])
                          | ({32{word_high_e7[w]}} & lane_result_e7[w-(w%2)].data[63:32]);
    end
    for (int b = 0; b < 32; b++) begin
      if (bit_compare_e7[b]) begin
        data_e7[b] = compare_e7[b%LANES];
      end
    end
  end

  always_comb begin
    flags_e7 = side_e7.flags;
    for (int k = 0; k < LANES; k++) begin
      flags_e7 = flags_e7 | ({5{side_e7.take[k]}} & lane_result_e7[k].flags);
    end
  end

  assign result_e7.valid = valid_e7 & issue_pipe.valid[ST_E7];
  assign result_e7.write = valid_e7 & issue_pipe.valid[ST_E7] & side_e7.write;
  assign result_e7.data = data_e7;
  assign result_e7.flags = flags_e7;

endmodule
