// Normalize, round and pack a magnitude into a single or double result.
// The value is mag * 2^exp_lsb with the sticky already folded into mag[0].
// We shift left by the leading-zero count, but never past the minimum
// exponent, so subnormal results come out of the same shifter. Callers place
// the magnitude so that this limit is never negative.
module lod_fpu_round
  import lod_pkg::*;
#(
  parameter int unsigned MAG_W = 167,
  parameter int unsigned COUNT_W = 8
) (
  input  logic [MAG_W-1:0]   mag,
  input  logic [COUNT_W-1:0] lzc,
  input  logic               zero,
  input  logic signed [13:0] exp_lsb,
  input  logic               sign,
  input  fp_fmt_e            fmt,
  input  logic [2:0]         rm,
  output logic [FLEN-1:0]    result,
  output logic [4:0]         flags
);

  localparam int unsigned TOP = MAG_W - 1;
  localparam int unsigned D_P = 53;
  localparam int unsigned S_P = 24;

  localparam logic [2:0] RM_RNE = 3'b000;
  localparam logic [2:0] RM_RTZ = 3'b001;
  localparam logic [2:0] RM_RDN = 3'b010;
  localparam logic [2:0] RM_RUP = 3'b011;
  localparam logic [2:0] RM_RMM = 3'b100;

  function automatic logic round_up(logic [2:0] mode, logic negative, logic lsb, logic guard,
                                    logic sticky);
    case (mode)
      RM_RNE:  return guard & (sticky | lsb);
      RM_RTZ:  return 1'b0;
      RM_RDN:  return negative & (guard | sticky);
      RM_RUP:  return ~negative & (guard | sticky);
      RM_RMM:  return guard;
      default: return 1'b0;
    endcase
  endfunction

  logic                   is_double;
  logic signed [14:0]     shift_limit;
  logic [COUNT_W-1:0]     shift;
  logic signed [14:0]     exp_base;
  logic [MAG_W-1:0]       norm;

  logic [D_P-1:0]         d_sig;
  logic                   d_guard;
  logic                   d_sticky;
  logic [D_P-1:0]         d_sig_low;
  logic                   d_guard_low;
  logic                   d_sticky_low;
  logic [S_P-1:0]         s_sig;
  logic                   s_guard;
  logic                   s_sticky;
  logic [S_P-1:0]         s_sig_low;
  logic                   s_guard_low;
  logic                   s_sticky_low;

  logic                   lsb;
  logic                   guard;
  logic                   sticky;
  logic                   all_ones_low;
  logic                   lsb_low;
  logic                   guard_low;
  logic                   sticky_low;
  logic                   increment;
  logic                   increment_low;
  logic                   inexact;
  logic                   tiny;
  logic                   overflow;
  logic                   overflow_to_inf;

  logic [14+D_P:0]        d_packed;
  logic [14+S_P:0]        s_packed;
  logic [FLEN-1:0]        rounded;
  logic [FLEN-1:0]        overflowed;

  assign is_double = (fmt == FMT_D);

  // Shift limit keeps the top bit at the minimum exponent
  assign shift_limit = 15'(exp_lsb) + 15'sd166 - (is_double ? -15'sd1022 : -15'sd126);
  assign shift = (shift_limit < $signed({7'b0, lzc})) ? COUNT_W'(shift_limit) : lzc;
  assign norm = mag << shift;
  assign exp_base = 15'(exp_lsb) + 15'sd166 - $signed({7'b0, shift})
                    + (is_double ? 15'sd1023 : 15'sd127);

  // Significand, guard and sticky at the result position and one bit lower
  assign d_sig = norm[TOP-:D_P];
  assign d_guard = norm[TOP-D_P];
  assign d_sticky = |norm[TOP-D_P-1:0];
  assign d_sig_low = norm[TOP-1-:D_P];
  assign d_guard_low = norm[TOP-1-D_P];
  assign d_sticky_low = |norm[TOP-D_P-2:0];
  assign s_sig = norm[TOP-:S_P];
  assign s_guard = norm[TOP-S_P];
  assign s_sticky = |norm[TOP-S_P-1:0];
  assign s_sig_low = norm[TOP-1-:S_P];
  assign s_guard_low = norm[TOP-1-S_P];
  assign s_sticky_low = |norm[TOP-S_P-2:0];

  always_comb begin
    if (is_double) begin
      lsb = d_sig[0];
      guard = d_guard;
      sticky = d_sticky;
      all_ones_low = &d_sig_low;
      lsb_low = d_sig_low[0];
      guard_low = d_guard_low;
      sticky_low = d_sticky_low;
    end else begin
      lsb = s_sig[0];
      guard = s_guard;
      sticky = s_sticky;
      all_ones_low = &s_sig_low;
      lsb_low = s_sig_low[0];
      guard_low = s_guard_low;
      sticky_low = s_sticky_low;
    end
  end

  assign increment = round_up(rm, sign, lsb, guard, sticky);
  assign increment_low = round_up(rm, sign, lsb_low, guard_low, sticky_low);
  assign inexact = guard | sticky;

  // Tininess after rounding: below 2^emin unless the unbounded rounding
  // one bit lower carries up to exactly 2^emin
  assign tiny = ~norm[TOP] & ~(all_ones_low & increment_low);

  // Pack; the hidden bit adds one to the exponent field of normal values
  assign d_packed = {exp_base[14:0] - 15'd1, {D_P-1{1'b0}}} + {15'd0, d_sig} + (15+D_P)'(increment);
  assign s_packed = {exp_base[14:0] - 15'd1, {S_P-1{1'b0}}} + {15'd0, s_sig} + (15+S_P)'(increment);

  always_comb begin
    if (is_double) begin
      overflow = (d_packed[14+D_P:D_P-1] >= 16'd2047);
      rounded = {sign, d_packed[62:0]};
    end else begin
      overflow = (s_packed[14+S_P:S_P-1] >= 16'd255);
      rounded = {32'hffff_ffff, sign, s_packed[30:0]};
    end
  end

  assign overflow_to_inf = (rm == RM_RNE) | (rm == RM_RMM) | ((rm == RM_RDN) & sign)
                           | ((rm == RM_RUP) & ~sign);

  always_comb begin
    if (is_double) begin
      overflowed = overflow_to_inf ? {sign, 11'h7ff, 52'h0} : {sign, 11'h7fe, {52{1'b1}}};
    end else begin
      overflowed = overflow_to_inf ? {32'hffff_ffff, sign, 8'hff, 23'h0}
                                   : {32'hffff_ffff, sign, 8'hfe, {23{1'b1}}};
    end
  end

  // Result and flags {NV, DZ, OF, UF, NX}
  always_comb begin
    if (zero) begin
      result = is_double ? {sign, 63'h0} : {32'hffff_ffff, sign, 31'h0};
      flags = 5'b00000;
    end else if (overflow) begin
      result = overflowed;
      flags = 5'b00101;
    end else begin
      result = rounded;
      flags = {2'b00, 1'b0, tiny & inexact, inexact};
    end
  end

endmodule
