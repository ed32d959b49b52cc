// Iterative radix-4 divider for DIV, DIVU, REM, REMU and their W forms
//
// We divide magnitudes and fix the signs at the end. Two set-up cycles take
// the magnitudes and three times the divisor, then each cycle compares the
// shifted remainder against d, 2d and 3d in parallel and retires two quotient
// bits (32 cycles for 64-bit operands, 16 for the W forms). The divider owns
// the bundle that started it, follows it with the stage control, and aborts
// when that bundle is killed.
module lod_int_div
  import lod_pkg::*;
(
  input  logic         clk,
  input  logic         rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Regions, invalid bits and branch fields are not used here
  input  pipe_ctrl_t   issue_pipe,
  input  int_req_t     req,
  /* verilator lint_on UNUSEDSIGNAL */
  output int_result_t  int_issue_div,
  output logic         int_issue_div_busy
);

  localparam int unsigned COUNT_W = 5;
  localparam int unsigned REM_W = XLEN + 2;
  localparam int unsigned STEPS_DOUBLE = 32;
  localparam int unsigned STEPS_WORD = 16;

  typedef enum logic [2:0] {
    DIV_IDLE    = 3'd0,
    DIV_ABS     = 3'd1,
    DIV_SCALE   = 3'd2,
    DIV_ITERATE = 3'd3,
    DIV_DONE    = 3'd4
  } div_state_e;

  div_state_e             state_q;
  logic [COUNT_W-1:0]     count_q;
  logic [NUM_STAGES-1:0]  owner_q;
  logic                   word_q;
  logic                   remainder_op_q;
  logic                   quotient_negative_q;
  logic                   remainder_negative_q;
  logic                   divide_by_zero_q;
  logic [XLEN-1:0]        dividend_q;
  logic [XLEN-1:0]        divisor_q;
  logic [XLEN-1:0]        original_q;
  logic [REM_W-1:0]       divisor3_q;
  logic [XLEN-1:0]        remainder_q;

  logic                   start;
  logic                   abort;
  logic [NUM_STAGES-1:0]  owner_next;

  assign start = req.valid && req.uop.unit == UNIT_MD && req.uop.op >= OP_W'(MD_DIV) &&
                 issue_pipe.valid[ST_E4] && !issue_pipe.hold[ST_E4] && !issue_pipe.kill[ST_E4];

  // Owner tracking, as the owner's stage moves or is killed
  assign owner_next = (owner_q & issue_pipe.hold) | ((owner_q & ~issue_pipe.hold) << 1);
  assign abort = (owner_q & issue_pipe.kill) != '0;

  // Operands at start, extended for the W forms
  logic            signed_op;
  logic [XLEN-1:0] a_start;
  logic [XLEN-1:0] b_start;
  assign signed_op = req.uop.op == OP_W'(MD_DIV) || req.uop.op == OP_W'(MD_REM);
  always_comb begin
    a_start = req.a;
    b_start = req.b;
    if (req.uop.word) begin
      a_start = signed_op ? {{32{req.a[31]}}, req.a[31:0]} : {32'b0, req.a[31:0]};
      b_start = signed_op ? {{32{req.b[31]}}, req.b[31:0]} : {32'b0, req.b[31:0]};
    end
  end

  // One radix-4 step
  logic [REM_W-1:0]  shifted;
  logic [REM_W:0]    difference1;
  logic [REM_W:0]    difference2;
  logic [REM_W:0]    difference3;
  logic [1:0]        digit;
  logic [XLEN-1:0]   remainder_next;

  always_comb begin
    shifted = {remainder_q, dividend_q[XLEN-1 -: 2]};
    difference1 = {1'b0, shifted} - {3'b0, divisor_q};
    difference2 = {1'b0, shifted} - {2'b0, divisor_q, 1'b0};
    difference3 = {1'b0, shifted} - {1'b0, divisor3_q};
    if (!difference3[REM_W]) begin
      digit = 2'd3;
      remainder_next = difference3[XLEN-1:0];
    end else if (!difference2[REM_W]) begin
      digit = 2'd2;
      remainder_next = difference2[XLEN-1:0];
    end else if (!difference1[REM_W]) begin
      digit = 2'd1;
      remainder_next = difference1[XLEN-1:0];
    end else begin
      digit = 2'd0;
      remainder_next = shifted[XLEN-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DIV_IDLE;
      count_q <= '0;
      owner_q <= '0;
      word_q <= 1'b0;
      remainder_op_q <= 1'b0;
      quotient_negative_q <= 1'b0;
      remainder_negative_q <= 1'b0;
      divide_by_zero_q <= 1'b0;
      dividend_q <= '0;
      divisor_q <= '0;
      original_q <= '0;
      divisor3_q <= '0;
      remainder_q <= '0;
    end else if (start) begin
      state_q <= DIV_ABS;
      owner_q <= NUM_STAGES'(1) << ST_E5;
      word_q <= req.uop.word;
      remainder_op_q <= req.uop.op == OP_W'(MD_REM) || req.uop.op == OP_W'(MD_REMU);
      quotient_negative_q <= signed_op & (a_start[XLEN-1] ^ b_start[XLEN-1]);
      remainder_negative_q <= signed_op & a_start[XLEN-1];
      divide_by_zero_q <= b_start == '0;
      dividend_q <= a_start;
      divisor_q <= b_start;
      original_q <= a_start;
    end else if (abort) begin
      state_q <= DIV_IDLE;
      owner_q <= '0;
    end else begin
      owner_q <= owner_next;
      case (state_q)
        DIV_ABS: begin
          state_q <= DIV_SCALE;
          if (remainder_negative_q) begin
            dividend_q <= -dividend_q;
          end
          if (remainder_negative_q ^ quotient_negative_q) begin
            divisor_q <= -divisor_q;
          end
        end
        DIV_SCALE: begin
          state_q <= DIV_ITERATE;
          divisor3_q <= REM_W'(divisor_q) + {1'b0, divisor_q, 1'b0};
          remainder_q <= '0;
          // W forms have 32-bit magnitudes: skip the empty upper half
          if (word_q) begin
            dividend_q <= {dividend_q[31:0], 32'b0};
            count_q <= COUNT_W'(STEPS_WORD - 1);
          end else begin
            count_q <= COUNT_W'(STEPS_DOUBLE - 1);
          end
        end
        DIV_ITERATE: begin
          remainder_q <= remainder_next;
          dividend_q <= {dividend_q[XLEN-3:0], digit};
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= DIV_DONE;
          end
        end
        DIV_DONE: begin
          state_q <= DIV_IDLE;
          owner_q <= '0;
        end
        default: begin
          state_q <= DIV_IDLE;
        end
      endcase
    end
  end

  // Sign fix and result selection in the pulse cycle
  always_comb begin
    logic [XLEN-1:0] quotient;
    logic [XLEN-1:0] remainder;
    logic [XLEN-1:0] value;
    quotient = quotient_negative_q ? -dividend_q : dividend_q;
    remainder = remainder_negative_q ? -remainder_q : remainder_q;
    if (divide_by_zero_q) begin
      quotient = '1;
      remainder = original_q;
    end
    value = remainder_op_q ? remainder : quotient;
    int_issue_div.valid = state_q == DIV_DONE;
    int_issue_div.data = word_q ? {{32{value[31]}}, value[31:0]} : value;
  end

  assign int_issue_div_busy = state_q == DIV_ABS || state_q == DIV_SCALE || state_q == DIV_ITERATE;

endmodule
