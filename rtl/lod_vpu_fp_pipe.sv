// FP datapath of one vector pipe (V0 or V1). Four scalar FMA pipes work as
// lanes on the elements of one part under the pipeline's stage control, and a
// side record of the part travels beside them from E4. The lane results and
// the record are registered at the end of E7 and merged into the old
// destination in W: elements in place, or compare bits at the mask positions.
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
  output vfp_result_t result_w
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

  // W register: the lane results as they leave E7 and the part record. The
  // lanes finish late in E7, so the lane results go into flops with no load
  // enable (lane_fresh_w) and are copied into lane_held_w after their first
  // cycle in W; the merge below is done in W from flops.
  logic                   live_e7;
  logic                   valid_w;
  logic                   fresh_w;
  fp_result_t [LANES-1:0] lane_fresh_w;
  fp_result_t [LANES-1:0] lane_held_w;
  fp_result_t [LANES-1:0] lane_result_w;
  vfp_side_t              side_w;

  assign live_e7 = valid_e7 & issue_pipe.valid[ST_E7] & ~issue_pipe.hold[ST_E7]
                   & ~issue_pipe.kill[ST_E7];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_w <= 1'b0;
      fresh_w <= 1'b0;
    end else begin
      fresh_w <= ~issue_pipe.hold[ST_W];
      if (!issue_pipe.hold[ST_W]) begin
        valid_w <= live_e7;
      end else if (issue_pipe.kill[ST_W]) begin
        valid_w <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    lane_fresh_w <= lane_result_e7;
    if (fresh_w) begin
      lane_held_w <= lane_fresh_w;
    end
    if (live_e7 && !issue_pipe.hold[ST_W]) begin
      side_w <= side_e7;
    end
  end

  assign lane_result_w = fresh_w ? lane_fresh_w : lane_held_w;

  // W: lane results into the old destination. Lane k writes word k, or a
  // double into words k and k + 1
  localparam int unsigned WORDS = VLEN / 32;

  logic [WORDS-1:0]       word_low_w;
  logic [WORDS-1:0]       word_high_w;
  logic [WORDS-1:0]       word_base_w;
  logic [31:0]            bit_compare_w;
  logic [LANES-1:0]       compare_w;
  logic [LANES-1:0][31:0] lane_low_w;
  logic [VLEN-1:0]        data_w;
  logic [4:0]             flags_w;

  // 16-bit results: the lane converted to 32 bits, so a value out of the
  // 16-bit range saturates here and raises NV alone
  logic [LANES-1:0][15:0] half_value_w;
  logic [LANES-1:0][4:0]  lane_flags_w;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic [31:0] value;
      logic        high;
      logic        low;
      value = lane_result_w[k].data[31:0];
      if (side_w.int_signed) begin
        high = $signed(value) > 32'sd32767;
        low = $signed(value) < -32'sd32768;
      end else begin
        high = value > 32'd65535;
        low = 1'b0;
      end
      half_value_w[k] = high ? (side_w.int_signed ? 16'h7fff : 16'hffff) : low ? 16'h8000 : value[15:0];
      lane_flags_w[k] = lane_result_w[k].flags;
      if ((side_w.place == PLACE_HALF) && (high || low)) begin
        lane_flags_w[k] = 5'b10000;
      end
    end
  end

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      word_low_w[w] = side_w.take[w] & (side_w.place != PLACE_MASK) & (side_w.place != PLACE_HALF);
      word_high_w[w] = (w % 2 == 1) & (side_w.place == PLACE_DOUBLE) & side_w.take[w-(w%2)];
      word_base_w[w] = ~word_low_w[w] & ~word_high_w[w];
    end
    for (int b = 0; b < 32; b++) begin
      bit_compare_w[b] = (side_w.place == PLACE_MASK) & side_w.take[b%LANES]
                         & (side_w.mask_group == PART_W'(b / LANES));
    end
  end

  // Round to odd: the lane rounded towards zero, so an inexact result only
  // needs its last bit set
  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      lane_low_w[k] = lane_result_w[k].data[31:0];
      lane_low_w[k][0] = lane_result_w[k].data[0] | (side_w.rod & lane_result_w[k].flags[0]);
      compare_w[k] = lane_result_w[k].data[0] ^ side_w.invert;
    end
  end

  always_comb begin
    for (int w = 0; w < WORDS; w++) begin
      data_w[32*w+:32] = ({32{word_base_w[w]}} & side_w.base[32*w+:32])
                         | ({32{word_low_w[w]}} & lane_low_w[w])
                         | ({32{word_high_w[w]}} & lane_result_w[w-(w%2)].data[63:32]);
    end
    for (int b = 0; b < 32; b++) begin
      if (bit_compare_w[b]) begin
        data_w[b] = compare_w[b%LANES];
      end
    end
    for (int k = 0; k < LANES; k++) begin
      if ((side_w.place == PLACE_HALF) && side_w.take[k]) begin
        data_w[16*(4*int'(side_w.half)+k)+:16] = half_value_w[k];
      end
    end
  end

  always_comb begin
    flags_w = side_w.flags;
    for (int k = 0; k < LANES; k++) begin
      flags_w = flags_w | ({5{side_w.take[k]}} & lane_flags_w[k]);
    end
  end

  assign result_w.valid = valid_w & issue_pipe.valid[ST_W];
  assign result_w.write = valid_w & issue_pipe.valid[ST_W] & side_w.write;
  assign result_w.data = data_w;
  assign result_w.flags = flags_w;

endmodule
