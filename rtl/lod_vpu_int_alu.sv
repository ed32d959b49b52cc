// Vector integer lane, E5: one add, compare, logic or shift per element
//
// Each element width has its own adder and shifter. The adder gives the sum,
// the carry and the signed overflow, from which come the compares, min/max,
// the clamps of the saturating forms and the averaging sum. Fixed-point
// shifts leave the rounding increment for E6, which adds it.
module lod_vpu_int_alu
  import lod_pkg::*;
  import lod_vpu_pkg::*;
(
  input  vpu_int_e5_t  stage,
  output vpu_int_e6_t  result
);

  localparam int unsigned WIDTHS = NUM_SEW;

  logic [WIDTHS-1:0][VLEN-1:0]         width_value;
  logic [WIDTHS-1:0][MAX_ELEMENTS-1:0] width_increment;
  logic [WIDTHS-1:0][MAX_ELEMENTS-1:0] width_flag;
  logic [WIDTHS-1:0][MAX_ELEMENTS-1:0] width_saturate;

  vpu_int_op_e op;
  logic        subtract;
  logic        reverse;
  logic        signed_average;
  logic        arithmetic_shift;

  assign op = stage.ctrl.op;
  assign reverse = stage.reverse;
  assign subtract = stage.subtract;
  assign signed_average = stage.signed_average;
  assign arithmetic_shift = stage.arithmetic_shift;

  for (genvar w = 0; w < WIDTHS; w++) begin : g_width
    localparam int unsigned W = 8 << w;
    localparam int unsigned COUNT = VLEN / W;
    localparam int unsigned SHIFT_W = 3 + w;

    // Kogge-Stone carries, written out because synthesis otherwise builds this
    // adder as a ripple chain that misses the clock
    function automatic logic [W:0] prefix_add(logic [W-1:0] x, logic [W-1:0] y, logic carry_in);
      logic [W-1:0] generate_bits;
      logic [W-1:0] propagate_bits;
      logic [W-1:0] half_sum;
      logic [W:0]   carry;
      generate_bits = x & y;
      propagate_bits = x ^ y;
      half_sum = propagate_bits;
      for (int distance = 1; distance < W; distance = distance * 2) begin
        logic [W-1:0] generate_next;
        logic [W-1:0] propagate_next;
        generate_next = generate_bits;
        propagate_next = propagate_bits;
        for (int i = distance; i < W; i++) begin
          generate_next[i] = generate_bits[i] | (propagate_bits[i] & generate_bits[i-distance]);
          propagate_next[i] = propagate_bits[i] & propagate_bits[i-distance];
        end
        generate_bits = generate_next;
        propagate_bits = propagate_next;
      end
      carry[0] = carry_in;
      for (int i = 0; i < W; i++) begin
        carry[i+1] = generate_bits[i] | (propagate_bits[i] & carry_in);
      end
      return {carry[W], half_sum ^ carry[W-1:0]};
    endfunction

    always_comb begin
      width_value[w] = '0;
      width_increment[w] = '0;
      width_flag[w] = '0;
      width_saturate[w] = '0;

      for (int e = 0; e < COUNT; e++) begin
        logic [W-1:0]       a;
        logic [W-1:0]       b;
        logic [W-1:0]       x;
        logic [W-1:0]       y;
        logic [W-1:0]       sum;
        logic [W-1:0]       value;
        logic [W-1:0]       logical;
        logic [W-1:0]       shifted;
        logic [W-1:0]       below;
        logic [W-1:0]       signed_max;
        logic [SHIFT_W-1:0] amount;
        logic               v0;
        logic               carry_in;
        logic               carry;
        logic               overflow;
        logic               equal;
        logic               less_unsigned;
        logic               less_signed;
        logic               top;
        logic               guard;
        logic               sticky;
        logic               round_lsb;
        logic               round_guard;
        logic               round_sticky;
        logic               increment;
        logic               flag;
        logic               saturate;

        a = stage.a[e*W+:W];
        b = stage.b[e*W+:W];
        v0 = stage.v0[e];

        // Add or subtract with carry
        x = reverse ? b : a;
        y = subtract ? ~(reverse ? a : b) : b;
        carry_in = subtract;
        if (stage.carry_v0) begin
          carry_in = v0;
        end else if (stage.borrow_v0) begin
          carry_in = !v0;
        end
        {carry, sum} = prefix_add(x, y, carry_in);
        overflow = (x[W-1] == y[W-1]) && (sum[W-1] != x[W-1]);
        equal = a == b;
        less_unsigned = !carry;
        less_signed = sum[W-1] ^ overflow;

        // Shifts, with the bits that scaling shifts round on
        amount = b[SHIFT_W-1:0];
        logical = a >> amount;
        shifted = arithmetic_shift ? W'($signed(a) >>> amount) : logical;
        below = a & ~({W{1'b1}} << amount);
        guard = amount != '0 && a[amount-1'b1];
        sticky = (below & ~({W{1'b1}} << (amount - 1'b1))) != '0 && amount > SHIFT_W'(1);

        // Averaging: the sum at W + 1 bits, halved
        top = (signed_average & x[W-1]) ^ (signed_average ? y[W-1] : subtract) ^ carry;

        signed_max = {1'b0, {(W - 1) {1'b1}}};
        saturate = 1'b0;
        flag = 1'b0;
        round_lsb = 1'b0;
        round_guard = 1'b0;
        round_sticky = 1'b0;
        value = sum;
        case (op)
          VI_AND: value = a & b;
          VI_OR: value = a | b;
          VI_XOR: value = a ^ b;
          VI_SLL: value = a << amount;
          VI_SRL: value = logical;
          VI_SRA: value = shifted;
          VI_SEQ: flag = equal;
          VI_SNE: flag = !equal;
          VI_SLTU: flag = less_unsigned;
          VI_SLT: flag = less_signed;
          VI_SLEU: flag = less_unsigned | equal;
          VI_SLE: flag = less_signed | equal;
          VI_SGTU: flag = !(less_unsigned | equal);
          VI_SGT: flag = !(less_signed | equal);
          VI_MADC: flag = carry;
          VI_MSBC: flag = !carry;
          VI_MINU: value = less_unsigned ? a : b;
          VI_MIN: value = less_signed ? a : b;
          VI_MAXU: value = less_unsigned ? b : a;
          VI_MAX: value = less_signed ? b : a;
          VI_MERGE: value = v0 ? b : a;
          VI_MOVE: value = b;
          VI_EXTEND: value = a;
          VI_SADDU: begin
            saturate = carry;
            value = carry ? '1 : sum;
          end
          VI_SSUBU: begin
            saturate = !carry;
            value = carry ? sum : '0;
          end
          VI_SADD, VI_SSUB: begin
            saturate = overflow;
            if (overflow) begin
              value = a[W-1] ? ~signed_max : signed_max;
            end
          end
          VI_AADDU, VI_AADD, VI_ASUBU, VI_ASUB: begin
            value = {top, sum[W-1:1]};
            round_guard = sum[0];
            round_lsb = sum[1];
          end
          VI_SSRL, VI_SSRA, VI_CLIPU, VI_CLIP: begin
            value = shifted;
            round_guard = guard;
            round_sticky = sticky;
            round_lsb = shifted[0];
          end
          default: value = sum;
        endcase

        // Rounding increment by vxrm
        case (stage.vxrm)
          VXRM_RNU: increment = round_guard;
          VXRM_RNE: increment = round_guard & (round_sticky | round_lsb);
          VXRM_RDN: increment = 1'b0;
          default: increment = !round_lsb & (round_guard | round_sticky);
        endcase

        width_value[w][e*W+:W] = value;
        width_increment[w][e] = increment;
        width_flag[w][e] = flag;
        width_saturate[w][e] = saturate;
      end
    end
  end

  always_comb begin
    result.ctrl = stage.ctrl;
    result.sew = stage.sew;
    result.width = stage.width;
    result.part = stage.part;
    result.half = stage.half;
    result.old = stage.old;
    result.active = stage.active;
    result.any_body = stage.any_body;
    result.value = width_value[stage.width];
    result.increment = width_increment[stage.width];
    result.flag = width_flag[stage.width];
    result.saturate = width_saturate[stage.width];
  end

endmodule
