// Vector front of the guest decoder. An instruction is taken in one cycle:
// lod_gdec_vector_decode checks it and lays out its parts, and we register
// that as the crack state, together with the new vtype of vsetvli and
// vsetivli. From the next cycle a part counter gives one bundle a cycle, two
// parts when they may pair, and the next instruction is taken with the last
// bundle of this one. A segment access steps through its fields within each
// range, so a second counter holds the field. A pairwise permutation
// (slides, gathers, vcompress) uses the same counter for its source register.
module lod_gdec_vector
  import lod_pkg::*;
  import lod_gdec_vector_pkg::*;
(
  input  logic                 clk,
  input  logic                 rst_n,
  input  logic                 flush,
  input  logic                 instr_valid,
  input  logic [31:0]          instr,
  input  vtype_t               vtype,
  input  logic [VSTART_W-1:0]  vstart,
  input  logic                 vs_off,
  input  logic                 fs_off,
  input  logic [2:0]           frm,
  output logic                 instr_vector,
  output logic                 instr_ready,
  output logic                 vtype_write,
  output vtype_t               vtype_new,
  output logic                 vstart_clear,
  output logic                 decode_stop,
  output logic                 bundle_valid,
  input  logic                 bundle_ready,
  output vec_front_bundle_t    bundle
);

  vec_crack_t         decoded;
  logic               take;
  logic               busy;
  vec_crack_t         state;
  logic [VPART_W-1:0] part;
  logic [2:0]         field;
  logic [3:0]         next_field;
  logic               range_done;
  logic               second_slot;
  logic               last_bundle;
  logic               step;
  logic [VPART_W:0]   next_part;

  lod_gdec_vector_decode u_decode (
    .instr(instr),
    .vtype(vtype),
    .vstart(vstart),
    .vs_off(vs_off),
    .fs_off(fs_off),
    .frm(frm),
    .is_vector(instr_vector),
    .crack(decoded)
  );

  // Take an instruction when idle or with the last bundle
  assign step = busy && bundle_ready;
  assign instr_ready = (!busy || (step && last_bundle)) && !flush;
  assign take = instr_valid && instr_vector && instr_ready;

  // Decoder vtype and vstart updates at capture
  assign vtype_write = take && decoded.setvl.valid && !decoded.setvl.from_register;
  assign vtype_new = decoded.setvl.vtype;
  assign vstart_clear = take && !decoded.illegal;
  assign decode_stop = take && decoded.setvl.valid && decoded.setvl.from_register;

  // Crack state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      part <= '0;
      field <= '0;
      state <= '0;
    end else if (flush) begin
      busy <= 1'b0;
      part <= '0;
      field <= '0;
    end else if (take) begin
      busy <= 1'b1;
      state <= decoded;
      part <= decoded.start_part;
      field <= decoded.first_source;
    end else if (step) begin
      busy <= !last_bundle;
      part <= next_part[VPART_W-1:0];
      field <= (range_done && state.pairs == PAIR_NONE) ? 3'd0 : next_field[2:0];
    end
  end

  // First and last source register of a pairwise part for destination d. A
  // destination that no source reaches still gets the part (d, d), so that
  // every destination register is written by some part.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [2:0] pair_first(input vec_crack_t crack,
                                            input logic [VPART_W-1:0] dest);
    logic signed [5:0] low;
    unique case (crack.pairs)
      PAIR_DOWN, PAIR_DOWN_ONE: return dest;
      PAIR_UP_ONE: return (dest == '0) ? 3'd0 : dest - 3'd1;
      PAIR_ALL: return crack.pairs_single ? crack.first_source : 3'd0;
      PAIR_UP_IMMEDIATE: begin
        low = 6'(dest) - 6'(crack.offset_registers) - 6'(crack.offset_partial);
        if (6'(dest) < 6'(crack.offset_registers)) return dest;
        return (low < 0) ? 3'd0 : low[2:0];
      end
      PAIR_DOWN_IMMEDIATE: begin
        low = 6'(dest) + 6'(crack.offset_registers);
        return (low > 6'(crack.last_part)) ? dest : low[2:0];
      end
      default: return 3'd0;
    endcase
  endfunction

  function automatic logic [2:0] pair_last(input vec_crack_t crack, input logic [VPART_W-1:0] dest);
    logic signed [5:0] high;
    unique case (crack.pairs)
      PAIR_UP, PAIR_UP_ONE: return dest;
      PAIR_DOWN: return crack.last_part;
      PAIR_DOWN_ONE: return (dest == crack.last_part) ? dest : dest + 3'd1;
      PAIR_ALL: return crack.pairs_single ? pair_first(crack, dest) : crack.last_source;
      PAIR_UP_IMMEDIATE: begin
        high = 6'(dest) - 6'(crack.offset_registers);
        return (high < 0) ? dest : high[2:0];
      end
      PAIR_DOWN_IMMEDIATE: begin
        high = 6'(dest) + 6'(crack.offset_registers);
        if (high > 6'(crack.last_part)) return dest;
        high = high + 6'(crack.offset_partial);
        return (high > 6'(crack.last_part)) ? crack.last_part : high[2:0];
      end
      default: return 3'd0;
    endcase
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fields pair within a range, parts of other accesses pair across parts
  always_comb begin
    if (state.pairs != PAIR_NONE) begin
      second_slot = 1'b0;
      range_done = (field == pair_last(state, part));
      next_field = range_done ? {1'b0, pair_first(state, part + VPART_W'(1))} : {1'b0, field} + 4'd1;
      next_part = {1'b0, part} + (range_done ? (VPART_W + 1)'(1) : (VPART_W + 1)'(0));
    end else if (state.segment) begin
      second_slot = state.paired && (field != state.last_field);
      next_field = {1'b0, field} + (second_slot ? 4'd2 : 4'd1);
      range_done = next_field > {1'b0, state.last_field};
      next_part = {1'b0, part} + (range_done ? (VPART_W + 1)'(1) : (VPART_W + 1)'(0));
    end else begin
      second_slot = state.paired && !state.illegal && (part != state.last_part);
      next_field = 4'd0;
      range_done = 1'b1;
      next_part = {1'b0, part} + (second_slot ? (VPART_W + 1)'(2) : (VPART_W + 1)'(1));
    end
  end

  assign last_bundle = state.illegal || state.setvl.valid || (next_part > {1'b0, state.last_part});

  // Helpers read only the fields of a part
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [4:0] part_register(input vec_operand_t operand,
                                               input logic [VPART_W-1:0] number);
    if (operand.shift == 2'd3) return operand.base;
    return operand.base + 5'(number >> operand.shift);
  endfunction

  function automatic logic [4:0] field_offset(input logic [2:0] number, input logic [1:0] shift);
    return 5'(number) << shift;
  endfunction

  function automatic vec_part_t make_part(input vec_crack_t crack, input logic [VPART_W-1:0] number,
                                          input logic [2:0] source, input logic enable);
    vec_part_t result;
    result.valid = enable;
    result.attr = crack.attr;
    result.attr.part = number;
    result.attr.source = source;
    // A segment part's data adds its field, a pairwise part reads source register SRC
    result.rd = part_register(crack.rd, number) + field_offset(source, crack.field_shift);
    result.rs3 = part_register(crack.rs3, number) + field_offset(source, crack.field_shift);
    result.rs2 = part_register(crack.rs2, number);
    if (crack.pairs != PAIR_NONE) begin
      result.rd = part_register(crack.rd, number);
      result.rs3 = part_register(crack.rs3, number);
      result.rs2 = crack.rs2.base + 5'(source);
    end
    result.rd_type = crack.rd.kind;
    result.rs1 = part_register(crack.rs1, number);
    result.rs1_type = crack.rs1.kind;
    result.rs2_type = crack.rs2.kind;
    result.rs3_type = crack.rs3.kind;
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  logic parts_valid;

  assign parts_valid = busy && !state.illegal && !state.setvl.valid;
  assign bundle_valid = busy;

  always_comb begin
    bundle = '0;
    bundle.illegal = state.illegal;
    bundle.memory = state.memory;
    bundle.last = last_bundle;
    bundle.setvl = state.setvl;
    bundle.setvl.valid = busy && state.setvl.valid;
    bundle.slot[0] = make_part(state, part, field, parts_valid);
    if (state.segment)
      bundle.slot[1] = make_part(state, part, field + 3'd1, parts_valid && second_slot);
    else bundle.slot[1] = make_part(state, part + VPART_W'(1), 3'd0, parts_valid && second_slot);

    // vstart after the bundle: the next part's first element for an access
    bundle.vec.vtype_after = state.setvl.valid && !state.setvl.from_register ?
                             state.setvl.vtype : state.attr.vtype;
    // A field part before the range's last restarts at the range's first segment
    bundle.vec.vstart_next = '0;
    if (state.memory && !last_bundle)
      bundle.vec.vstart_next = VSTART_W'(next_part) << state.element_shift;
    bundle.vec.mid_instruction = !last_bundle;
    bundle.vec.range_last = parts_valid && state.segment && range_done;
    bundle.vec.defer_commit = parts_valid && state.segment && state.store && !range_done;
  end

endmodule
