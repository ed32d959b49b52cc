// Iterative divider for DIV, DIVU, REM, REMU and their W forms
//
// We divide magnitudes with radix-2 SRT, two steps a cycle, on a remainder
// kept in carry-save form, so a step needs only a 4-bit estimate and never a
// full carry chain. A set-up cycle takes the magnitudes and shifts the divisor
// up to its top bit, and the dividend with it. After 32 cycles (16 for the W
// forms) a fix-up cycle adds the remainder, corrects a negative one, shifts it
// back and applies the signs. The divider owns the bundle that started it,
// follows it with the stage control, and aborts when that bundle is killed.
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
  localparam int unsigned SHIFT_W = $clog2(XLEN);
  localparam int unsigned LEVELS = SHIFT_W;
  localparam int unsigned REM_W = XLEN + 3;
  localparam int unsigned ESTIMATE_W = 4;
  localparam int unsigned STEPS_DOUBLE = 32;
  localparam int unsigned STEPS_WORD = 16;

  typedef enum logic [2:0] {
    DIV_IDLE    = 3'd0,
    DIV_PREPARE = 3'd1,
    DIV_ITERATE = 3'd2,
    DIV_FIX     = 3'd3,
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
  logic [SHIFT_W-1:0]     shift_q;
  logic [REM_W-1:0]       partial_sum_q;
  logic [REM_W-1:0]       partial_carry_q;
  logic [XLEN-1:0]        quotient_q;
  logic [XLEN-1:0]        quotient_minus_q;
  logic [XLEN-1:0]        result_q;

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

  // Set-up: magnitudes, then both shifted by the divisor's leading zeros
  logic [XLEN-1:0]    dividend_magnitude;
  logic [XLEN-1:0]    divisor_magnitude;
  logic [SHIFT_W-1:0] divisor_zeros;
  logic [2*XLEN-1:0]  dividend_scaled;
  logic [XLEN-1:0]    remainder_first;
  logic [XLEN-1:0]    dividend_rest;

  assign dividend_magnitude = remainder_negative_q ? -dividend_q : dividend_q;
  assign divisor_magnitude = (remainder_negative_q ^ quotient_negative_q) ? -divisor_q : divisor_q;

  // Leading zeros as a tree of blocks, each with a found bit and its count.
  // A zero divisor gives a wrong count, but its result is replaced anyway.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_zeros
    localparam int unsigned NODES = XLEN >> level;
    logic [NODES-1:0]              found;
    logic [NODES-1:0][SHIFT_W-1:0] zeros;

    if (level == 0) begin : g_leaf
      assign found = divisor_magnitude;
      assign zeros = '0;
    end else begin : g_node
      for (genvar node = 0; node < NODES; node++) begin : g_merge
        logic upper_found;
        assign upper_found = g_zeros[level-1].found[2*node+1];
        assign found[node] = upper_found | g_zeros[level-1].found[2*node];
        always_comb begin
          zeros[node] = upper_found ? g_zeros[level-1].zeros[2*node+1]
                                    : g_zeros[level-1].zeros[2*node];
          zeros[node][level-1] = ~upper_found;
        end
      end
    end
  end

  logic unused_found;
  assign unused_found = g_zeros[LEVELS].found[0];
  assign divisor_zeros = g_zeros[LEVELS].zeros[0];

  // The W forms have 32-bit magnitudes and a shift of at least 32, so their
  // dividend starts 32 bits lower and only zeros follow it
  assign dividend_scaled = {{XLEN{1'b0}}, dividend_magnitude} << divisor_zeros;
  assign remainder_first = word_q ? dividend_scaled[XLEN+XLEN/2-1:XLEN/2] : dividend_scaled[2*XLEN-1:XLEN];
  assign dividend_rest = word_q ? '0 : dividend_scaled[XLEN-1:0];

  // Two SRT steps. The divisor has its top bit set, so the remainder stays
  // within one divisor of zero and the digit follows from the top four bits
  // of the doubled remainder: +1 from 0 up, 0 at -1/2 and -1 below.
  logic [1:0][REM_W-1:0] step_sum;
  logic [1:0][REM_W-1:0] step_carry;
  logic [1:0][XLEN-1:0]  step_quotient;
  logic [1:0][XLEN-1:0]  step_quotient_minus;

  always_comb begin
    logic [REM_W-1:0]      doubled_sum;
    logic [REM_W-1:0]      doubled_carry;
    logic [REM_W-1:0]      addend;
    logic [ESTIMATE_W-1:0] estimate;
    logic                  digit_plus;
    logic                  digit_zero;
    // The top bits of each step's inputs fall off the doubling
    /* verilator lint_off UNUSEDSIGNAL */
    logic [REM_W-1:0]      sum_in;
    logic [REM_W-1:0]      carry_in;
    logic [XLEN-1:0]       quotient_in;
    logic [XLEN-1:0]       quotient_minus_in;
    /* verilator lint_on UNUSEDSIGNAL */
    sum_in = partial_sum_q;
    carry_in = partial_carry_q;
    quotient_in = quotient_q;
    quotient_minus_in = quotient_minus_q;
    for (int step = 0; step < 2; step++) begin
      doubled_sum = {sum_in[REM_W-2:0], dividend_q[XLEN-1-step]};
      doubled_carry = {carry_in[REM_W-2:0], 1'b0};
      estimate = doubled_sum[REM_W-1-:ESTIMATE_W] + doubled_carry[REM_W-1-:ESTIMATE_W];
      digit_plus = !estimate[ESTIMATE_W-1];
      digit_zero = estimate == '1;

      // Subtract with the inverted divisor and a carry in at bit 0
      if (digit_plus) begin
        addend = ~REM_W'(divisor_q);
      end else if (digit_zero) begin
        addend = '0;
      end else begin
        addend = REM_W'(divisor_q);
      end
      step_sum[step] = doubled_sum ^ doubled_carry ^ addend;
      step_carry[step] = {(doubled_sum[REM_W-2:0] & doubled_carry[REM_W-2:0]) |
                          (doubled_sum[REM_W-2:0] & addend[REM_W-2:0]) |
                          (doubled_carry[REM_W-2:0] & addend[REM_W-2:0]), digit_plus};

      // Quotient and quotient minus one, converted as the digits come
      if (digit_plus) begin
        step_quotient[step] = {quotient_in[XLEN-2:0], 1'b1};
        step_quotient_minus[step] = {quotient_in[XLEN-2:0], 1'b0};
      end else if (digit_zero) begin
        step_quotient[step] = {quotient_in[XLEN-2:0], 1'b0};
        step_quotient_minus[step] = {quotient_minus_in[XLEN-2:0], 1'b1};
      end else begin
        step_quotient[step] = {quotient_minus_in[XLEN-2:0], 1'b1};
        step_quotient_minus[step] = {quotient_minus_in[XLEN-2:0], 1'b0};
      end

      sum_in = step_sum[step];
      carry_in = step_carry[step];
      quotient_in = step_quotient[step];
      quotient_minus_in = step_quotient_minus[step];
    end
  end

  // Fix-up: a negative final remainder takes one divisor back and the
  // quotient one down. The sign flip is folded into the adders, because a
  // remainder that is a multiple of 2^shift negates exactly before the shift.
  logic [REM_W-1:0] final_remainder;
  logic             final_negative;
  logic [REM_W-1:0] flip_sum;
  logic [REM_W-1:0] flip_carry;
  logic [REM_W-1:0] flip_divisor;
  logic [REM_W-1:0] flip_plain;
  logic [REM_W-1:0] flip_corrected;
  logic [REM_W-1:0] remainder_signed;
  logic [REM_W-1:0] remainder_shifted;
  logic [XLEN-1:0]  quotient_signed;
  logic [XLEN-1:0]  quotient_minus_signed;
  logic [XLEN-1:0]  result_next;

  assign final_remainder = partial_sum_q + partial_carry_q;
  assign final_negative = final_remainder[REM_W-1];

  assign flip_sum = partial_sum_q ^ {REM_W{remainder_negative_q}};
  assign flip_carry = partial_carry_q ^ {REM_W{remainder_negative_q}};
  assign flip_divisor = REM_W'(divisor_q) ^ {REM_W{remainder_negative_q}};
  assign flip_plain = flip_sum + flip_carry + (remainder_negative_q ? REM_W'(2) : REM_W'(0));
  assign flip_corrected = flip_sum + flip_carry + flip_divisor
                          + (remainder_negative_q ? REM_W'(3) : REM_W'(0));
  assign remainder_signed = final_negative ? flip_corrected : flip_plain;
  assign remainder_shifted = REM_W'($signed(remainder_signed) >>> shift_q);

  assign quotient_signed = quotient_negative_q ? -quotient_q : quotient_q;
  assign quotient_minus_signed = quotient_negative_q ? -quotient_minus_q : quotient_minus_q;

  always_comb begin
    logic [XLEN-1:0] quotient;
    logic [XLEN-1:0] remainder;
    logic [XLEN-1:0] value;
    quotient = final_negative ? quotient_minus_signed : quotient_signed;
    remainder = remainder_shifted[XLEN-1:0];
    if (divide_by_zero_q) begin
      quotient = '1;
      remainder = original_q;
    end
    value = remainder_op_q ? remainder : quotient;
    result_next = word_q ? {{32{value[31]}}, value[31:0]} : value;
  end

  logic unused_remainder;
  assign unused_remainder = ^remainder_shifted[REM_W-1:XLEN];

  // Control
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
    end else if (start) begin
      state_q <= DIV_PREPARE;
      owner_q <= NUM_STAGES'(1) << ST_E5;
      word_q <= req.uop.word;
      remainder_op_q <= req.uop.op == OP_W'(MD_REM) || req.uop.op == OP_W'(MD_REMU);
      quotient_negative_q <= signed_op & (a_start[XLEN-1] ^ b_start[XLEN-1]);
      remainder_negative_q <= signed_op & a_start[XLEN-1];
      divide_by_zero_q <= b_start == '0;
    end else if (abort) begin
      state_q <= DIV_IDLE;
      owner_q <= '0;
    end else begin
      owner_q <= owner_next;
      case (state_q)
        DIV_PREPARE: begin
          state_q <= DIV_ITERATE;
          count_q <= word_q ? COUNT_W'(STEPS_WORD - 1) : COUNT_W'(STEPS_DOUBLE - 1);
        end
        DIV_ITERATE: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= DIV_FIX;
          end
        end
        DIV_FIX: begin
          state_q <= DIV_DONE;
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

  // Datapath
  always_ff @(posedge clk) begin
    if (start) begin
      dividend_q <= a_start;
      divisor_q <= b_start;
      original_q <= a_start;
    end else if (state_q == DIV_PREPARE) begin
      dividend_q <= dividend_rest;
      divisor_q <= divisor_magnitude << divisor_zeros;
      shift_q <= divisor_zeros;
      partial_sum_q <= REM_W'(remainder_first);
      partial_carry_q <= '0;
      quotient_q <= '0;
      quotient_minus_q <= '1;
    end else if (state_q == DIV_ITERATE) begin
      dividend_q <= {dividend_q[XLEN-3:0], 2'b00};
      partial_sum_q <= step_sum[1];
      partial_carry_q <= step_carry[1];
      quotient_q <= step_quotient[1];
      quotient_minus_q <= step_quotient_minus[1];
    end else if (state_q == DIV_FIX) begin
      result_q <= result_next;
    end
  end

  assign int_issue_div.valid = state_q == DIV_DONE;
  assign int_issue_div.data = result_q;

  assign int_issue_div_busy = state_q == DIV_PREPARE || state_q == DIV_ITERATE ||
                              state_q == DIV_FIX;

endmodule
