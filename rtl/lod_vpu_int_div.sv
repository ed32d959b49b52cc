// Vector integer divider of pipe V0: vdiv, vdivu, vrem and vremu
//
// We divide one element at a time with a restoring divider on magnitudes,
// one quotient bit per cycle. An active element takes a load cycle, a cycle
// that takes the magnitudes, SEW steps and a cycle that applies the signs and
// writes the element into the result, which starts as the old destination. An inactive element takes one
// cycle. Like the scalar divider, it owns the bundle that started it,
// follows it with the stage control and aborts when that bundle is killed.
module lod_vpu_int_div
  import lod_pkg::*;
  import lod_vpu_pkg::*;
(
  input  logic             clk,
  input  logic             rst_n,
  /* verilator lint_off UNUSEDSIGNAL */
  // Regions are not used here
  input  pipe_ctrl_t       issue_pipe,
  input  logic             start_e4,
  input  vpu_int_e5_t      prepared_e4,
  /* verilator lint_on UNUSEDSIGNAL */
  output vpu_int_result_t  lane_vpu_divide,
  output logic             lane_vpu_divide_busy
);

  localparam int unsigned WIDTHS = NUM_SEW;
  localparam int unsigned ELEMENT_W = $clog2(MAX_ELEMENTS);
  localparam int unsigned COUNT_W = $clog2(ELEN);

  typedef enum logic [2:0] {
    DIV_IDLE   = 3'd0,
    DIV_LOAD   = 3'd1,
    DIV_SIGN   = 3'd2,
    DIV_STEP   = 3'd3,
    DIV_FINISH = 3'd4,
    DIV_DONE   = 3'd5
  } div_state_e;

  div_state_e               state_q;
  logic [NUM_STAGES-1:0]    owner_q;
  logic [ELEMENT_W-1:0]     element_q;
  logic [COUNT_W-1:0]       count_q;
  sew_e                     width_q;
  logic                     signed_q;
  logic                     remainder_op_q;
  logic                     any_body_q;
  logic [MAX_ELEMENTS-1:0]  active_q;
  logic [VLEN-1:0]          dividend_vector_q;
  logic [VLEN-1:0]          divisor_vector_q;
  logic [VLEN-1:0]          result_q;
  logic [ELEN-1:0]          dividend_q;
  logic [ELEN-1:0]          divisor_q;
  logic [ELEN-1:0]          remainder_q;
  logic [ELEN-1:0]          quotient_q;
  logic                     quotient_negative_q;
  logic                     remainder_negative_q;
  logic                     divide_by_zero_q;

  logic                     abort;
  logic [NUM_STAGES-1:0]    owner_next;
  logic                     last_element;
  logic [ELEMENT_W-1:0]     last_index;

  assign owner_next = (owner_q & issue_pipe.hold) | ((owner_q & ~issue_pipe.hold) << 1);
  assign abort = (owner_q & issue_pipe.kill) != '0;

  always_comb begin
    case (width_q)
      SEW_8: last_index = ELEMENT_W'(15);
      SEW_16: last_index = ELEMENT_W'(7);
      SEW_32: last_index = ELEMENT_W'(3);
      default: last_index = ELEMENT_W'(1);
    endcase
  end
  assign last_element = element_q == last_index;

  // The source vectors shift down one element as each element is done, so
  // the current element is always at the bottom, extended to 64 bits
  logic [WIDTHS-1:0][ELEN-1:0] width_dividend;
  logic [WIDTHS-1:0][ELEN-1:0] width_divisor;
  logic [WIDTHS-1:0][VLEN-1:0] width_dividend_next;
  logic [WIDTHS-1:0][VLEN-1:0] width_divisor_next;
  logic [ELEN-1:0]             dividend_element;
  logic [ELEN-1:0]             divisor_element;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_element
    localparam int unsigned W = 8 << w;
    logic [W-1:0] dividend;
    logic [W-1:0] divisor;
    assign dividend = dividend_vector_q[W-1:0];
    assign divisor = divisor_vector_q[W-1:0];
    assign width_dividend[w] = {{(ELEN - W) {signed_q & dividend[W-1]}}, dividend};
    assign width_divisor[w] = {{(ELEN - W) {signed_q & divisor[W-1]}}, divisor};
    assign width_dividend_next[w] = dividend_vector_q >> W;
    assign width_divisor_next[w] = divisor_vector_q >> W;
  end

  assign dividend_element = width_dividend[width_q];
  assign divisor_element = width_divisor[width_q];

  // Kogge-Stone carries, written out because synthesis otherwise builds these
  // adders as ripple chains that miss the clock
  function automatic logic [ELEN:0] prefix_add(logic [ELEN:0] x, logic [ELEN:0] y, logic carry_in);
    logic [ELEN:0] generate_bits;
    logic [ELEN:0] propagate_bits;
    logic [ELEN:0] half_sum;
    logic [ELEN:0] carry;
    generate_bits = x & y;
    propagate_bits = x ^ y;
    half_sum = propagate_bits;
    for (int distance = 1; distance <= ELEN; distance = distance * 2) begin
      logic [ELEN:0] generate_next;
      logic [ELEN:0] propagate_next;
      generate_next = generate_bits;
      propagate_next = propagate_bits;
      for (int i = distance; i <= ELEN; i++) begin
        generate_next[i] = generate_bits[i] | (propagate_bits[i] & generate_bits[i-distance]);
        propagate_next[i] = propagate_bits[i] & propagate_bits[i-distance];
      end
      generate_bits = generate_next;
      propagate_bits = propagate_next;
    end
    carry[0] = carry_in;
    for (int i = 0; i < ELEN; i++) begin
      carry[i+1] = generate_bits[i] | (propagate_bits[i] & carry_in);
    end
    return half_sum ^ carry;
  endfunction

  function automatic logic [ELEN-1:0] negate(logic [ELEN-1:0] value);
    // The carry out of a negation is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    logic [ELEN:0] result;
    /* verilator lint_on UNUSEDSIGNAL */
    result = prefix_add({1'b0, ~value}, '0, 1'b1);
    return result[ELEN-1:0];
  endfunction

  logic dividend_negative;
  logic divisor_negative;
  assign dividend_negative = signed_q & dividend_q[ELEN-1];
  assign divisor_negative = signed_q & divisor_q[ELEN-1];

  // One restoring step
  logic [ELEN:0] shifted;
  logic [ELEN:0] difference;
  assign shifted = {remainder_q, dividend_q[ELEN-1]};
  assign difference = prefix_add(shifted, ~{1'b0, divisor_q}, 1'b1);

  // Signs and the special cases of the V specification
  logic [ELEN-1:0] quotient_value;
  logic [ELEN-1:0] remainder_value;
  logic [ELEN-1:0] element_value;
  always_comb begin
    quotient_value = quotient_negative_q ? negate(quotient_q) : quotient_q;
    remainder_value = remainder_negative_q ? negate(remainder_q) : remainder_q;
    if (divide_by_zero_q) begin
      quotient_value = '1;
      remainder_value = dividend_element;
    end
    element_value = remainder_op_q ? remainder_value : quotient_value;
  end

  logic [WIDTHS-1:0][VLEN-1:0] width_result;
  for (genvar w = 0; w < WIDTHS; w++) begin : g_write
    localparam int unsigned W = 8 << w;
    localparam int unsigned INDEX_W = ELEMENT_W - w;
    logic [INDEX_W-1:0] index;
    assign index = element_q[INDEX_W-1:0];
    always_comb begin
      width_result[w] = result_q;
      width_result[w][int'(index)*W+:W] = element_value[W-1:0];
    end
  end

  // Control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= DIV_IDLE;
      owner_q <= '0;
      element_q <= '0;
      count_q <= '0;
    end else if (start_e4) begin
      state_q <= DIV_LOAD;
      owner_q <= NUM_STAGES'(1) << ST_E5;
      element_q <= '0;
    end else if (abort) begin
      state_q <= DIV_IDLE;
      owner_q <= '0;
    end else begin
      owner_q <= owner_next;
      case (state_q)
        DIV_LOAD: begin
          if (active_q[0]) begin
            state_q <= DIV_SIGN;
            count_q <= COUNT_W'((8 << width_q) - 1);
          end else if (last_element) begin
            state_q <= DIV_DONE;
          end else begin
            element_q <= element_q + 1'b1;
          end
        end
        DIV_SIGN: state_q <= DIV_STEP;
        DIV_STEP: begin
          count_q <= count_q - 1'b1;
          if (count_q == '0) begin
            state_q <= DIV_FINISH;
          end
        end
        DIV_FINISH: begin
          if (last_element) begin
            state_q <= DIV_DONE;
          end else begin
            state_q <= DIV_LOAD;
            element_q <= element_q + 1'b1;
          end
        end
        DIV_DONE: begin
          state_q <= DIV_IDLE;
          owner_q <= '0;
        end
        default: state_q <= DIV_IDLE;
      endcase
    end
  end

  // Datapath
  always_ff @(posedge clk) begin
    if (start_e4) begin
      width_q <= prepared_e4.width;
      signed_q <= prepared_e4.ctrl.op inside {VI_DIV, VI_REM};
      remainder_op_q <= prepared_e4.ctrl.op inside {VI_REMU, VI_REM};
      any_body_q <= prepared_e4.any_body;
      active_q <= prepared_e4.active;
      dividend_vector_q <= prepared_e4.a;
      divisor_vector_q <= prepared_e4.b;
      result_q <= prepared_e4.old;
    end else if (state_q == DIV_LOAD && !active_q[0]) begin
      dividend_vector_q <= width_dividend_next[width_q];
      divisor_vector_q <= width_divisor_next[width_q];
      active_q <= active_q >> 1;
    end else if (state_q == DIV_LOAD) begin
      dividend_q <= dividend_element;
      divisor_q <= divisor_element;
    end else if (state_q == DIV_SIGN) begin
      dividend_q <= (dividend_negative ? negate(dividend_q) : dividend_q) << (ELEN - (8 << width_q));
      divisor_q <= divisor_negative ? negate(divisor_q) : divisor_q;
      remainder_q <= '0;
      quotient_q <= '0;
      quotient_negative_q <= dividend_negative ^ divisor_negative;
      remainder_negative_q <= dividend_negative;
      divide_by_zero_q <= divisor_q == '0;
    end else if (state_q == DIV_STEP) begin
      dividend_q <= dividend_q << 1;
      remainder_q <= difference[ELEN] ? shifted[ELEN-1:0] : difference[ELEN-1:0];
      quotient_q <= {quotient_q[ELEN-2:0], !difference[ELEN]};
    end else if (state_q == DIV_FINISH) begin
      result_q <= width_result[width_q];
      dividend_vector_q <= width_dividend_next[width_q];
      divisor_vector_q <= width_divisor_next[width_q];
      active_q <= active_q >> 1;
    end
  end

  assign lane_vpu_divide.valid = state_q == DIV_DONE;
  assign lane_vpu_divide.write = state_q == DIV_DONE && any_body_q;
  assign lane_vpu_divide.data = result_q;
  assign lane_vpu_divide.vxsat = 1'b0;

  assign lane_vpu_divide_busy = state_q inside {DIV_LOAD, DIV_SIGN, DIV_STEP, DIV_FINISH};

endmodule
