// Integer and fixed-point lane of one vector pipe, E4 to E7
//
// A part enters when its bundle leaves E4 and its destination register is
// ready at the end of E7. E4 brings the operands to the operation width, E5
// does the element arithmetic, E6 adds the fixed-point rounding increment and
// E7 clips, places and merges with the old destination. Pipe V0 is built with
// HAS_MULTIPLY, which adds the multiplier beside E5 to E7 and the divider,
// whose result comes later on its own port.
module lod_vpu_int_pipe
  import lod_pkg::*;
  import lod_vpu_pkg::*;
#(
  parameter bit HAS_MULTIPLY = 1'b1
) (
  input  logic             clk,
  input  logic             rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Regions are not used here
  input  pipe_ctrl_t       issue_pipe,
  /* verilator lint_on UNUSEDSIGNAL */
  input  vpu_int_req_t     vpu_lane_req_e4,
  output vpu_int_result_t  lane_vpu_result_e7,
  output vpu_int_result_t  lane_vpu_divide,
  output logic             lane_vpu_divide_busy
);

  logic        leave_e4;
  logic        leave_e5;
  logic        leave_e6;
  logic        product_e4;
  logic        divide_e4;
  logic        pipelined_e4;
  logic        valid_e5_q;
  logic        valid_e6_q;
  logic        valid_e7_q;
  vpu_int_e5_t prepared_e4;
  vpu_int_e5_t stage_e5_q;
  vpu_int_e6_t stage_e5;
  vpu_int_e6_t stage_e6_q;
  vpu_int_e6_t stage_e6;
  vpu_int_e6_t stage_e7_q;

  assign leave_e4 = issue_pipe.valid[ST_E4] & ~issue_pipe.hold[ST_E4] & ~issue_pipe.kill[ST_E4];
  assign leave_e5 = issue_pipe.valid[ST_E5] & ~issue_pipe.hold[ST_E5] & ~issue_pipe.kill[ST_E5];
  assign leave_e6 = issue_pipe.valid[ST_E6] & ~issue_pipe.hold[ST_E6] & ~issue_pipe.kill[ST_E6];

  assign product_e4 = vpu_lane_req_e4.ctrl.op inside {[VI_MUL : VI_SMUL]};
  assign divide_e4 = vpu_lane_req_e4.ctrl.divide;
  assign pipelined_e4 = vpu_lane_req_e4.valid & ~divide_e4;

  // E4
  lod_vpu_int_prepare u_prepare (
    .req      (vpu_lane_req_e4),
    .prepared (prepared_e4)
  );

  // E5
  lod_vpu_int_alu u_alu (
    .stage  (stage_e5_q),
    .result (stage_e5)
  );

  // E6
  lod_vpu_int_round u_round (
    .stage   (stage_e6_q),
    .rounded (stage_e6)
  );

  // Stage registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_e5_q <= 1'b0;
      valid_e6_q <= 1'b0;
      valid_e7_q <= 1'b0;
    end else begin
      if (!issue_pipe.hold[ST_E5]) begin
        valid_e5_q <= leave_e4 & pipelined_e4;
      end else if (issue_pipe.kill[ST_E5]) begin
        valid_e5_q <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E6]) begin
        valid_e6_q <= leave_e5 & valid_e5_q;
      end else if (issue_pipe.kill[ST_E6]) begin
        valid_e6_q <= 1'b0;
      end
      if (!issue_pipe.hold[ST_E7]) begin
        valid_e7_q <= leave_e6 & valid_e6_q;
      end else if (issue_pipe.kill[ST_E7]) begin
        valid_e7_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!issue_pipe.hold[ST_E5] && leave_e4 && pipelined_e4) begin
      stage_e5_q <= prepared_e4;
    end
    if (!issue_pipe.hold[ST_E6] && leave_e5 && valid_e5_q) begin
      stage_e6_q <= stage_e5;
    end
    if (!issue_pipe.hold[ST_E7] && leave_e6 && valid_e6_q) begin
      stage_e7_q <= stage_e6;
    end
  end

  // Multiplier and divider
  logic [VLEN-1:0]         product_value_e7;
  logic [MAX_ELEMENTS-1:0] product_saturate_e7;
  logic                    product_select_e7;

  if (HAS_MULTIPLY) begin : g_multiply
    lod_vpu_int_mul u_mul (
      .clk                 (clk),
      .rst_n               (rst_n),
      .issue_pipe          (issue_pipe),
      .start_e4            (vpu_lane_req_e4.valid & product_e4),
      .prepared_e4         (prepared_e4),
      .product_value_e7    (product_value_e7),
      .product_saturate_e7 (product_saturate_e7)
    );

    lod_vpu_int_div u_div (
      .clk                  (clk),
      .rst_n                (rst_n),
      .issue_pipe           (issue_pipe),
      .start_e4             (vpu_lane_req_e4.valid & divide_e4 & leave_e4),
      .prepared_e4          (prepared_e4),
      .lane_vpu_divide      (lane_vpu_divide),
      .lane_vpu_divide_busy (lane_vpu_divide_busy)
    );

    assign product_select_e7 = stage_e7_q.ctrl.op inside {[VI_MUL : VI_SMUL]};
  end else begin : g_no_multiply
    assign product_value_e7 = '0;
    assign product_saturate_e7 = '0;
    assign product_select_e7 = 1'b0;
    assign lane_vpu_divide = '0;
    assign lane_vpu_divide_busy = 1'b0;

    logic unused_product;
    assign unused_product = product_e4;
  end

  // E7
  logic [VLEN-1:0] data_e7;
  logic            vxsat_e7;

  lod_vpu_int_write u_write (
    .stage            (stage_e7_q),
    .product_select   (product_select_e7),
    .product_value    (product_value_e7),
    .product_saturate (product_saturate_e7),
    .data             (data_e7),
    .vxsat            (vxsat_e7)
  );

  always_comb begin
    lane_vpu_result_e7.valid = valid_e7_q & issue_pipe.valid[ST_E7];
    lane_vpu_result_e7.write = lane_vpu_result_e7.valid & stage_e7_q.any_body;
    lane_vpu_result_e7.data = data_e7;
    lane_vpu_result_e7.vxsat = lane_vpu_result_e7.valid & vxsat_e7;
  end

endmodule
