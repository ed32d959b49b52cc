// Conversion to integer, E6 half: round the fixed-point image and saturate
module lod_fpu_to_int
  import lod_pkg::*;
#(
  parameter int unsigned INT_W = 66
) (
  input  logic [INT_W-1:0] int_value,
  input  logic             guard,
  input  logic             sticky,
  input  logic             sign,
  input  logic             big,
  input  logic             nan,
  input  logic             int_unsigned,
  input  logic             int_long,
  input  logic [2:0]       rm,
  output logic [INT_W-1:0] rounded,
  output logic             invalid,
  output logic [XLEN-1:0]  saturated,
  output logic             inexact
);

  logic increment;
  logic over;
  logic saturate_high;

  always_comb begin
    case (rm)
      3'b000:  increment = guard & (sticky | int_value[0]);
      3'b010:  increment = sign & (guard | sticky);
      3'b011:  increment = ~sign & (guard | sticky);
      3'b100:  increment = guard;
      default: increment = 1'b0;
    endcase
  end

  assign rounded = int_value + INT_W'(increment);

  // Range of each integer type; an unsigned result may only round to zero
  always_comb begin
    case ({
      int_unsigned, int_long
    })
      2'b00: over = sign ? (rounded > INT_W'(64'h8000_0000)) : (rounded > INT_W'(64'h7fff_ffff));
      2'b01: over = sign ? (rounded > INT_W'(64'h8000_0000_0000_0000))
                         : (rounded > INT_W'(64'h7fff_ffff_ffff_ffff));
      2'b10: over = sign ? (rounded != '0) : (rounded > INT_W'(64'hffff_ffff));
      default: over = sign ? (rounded != '0) : (rounded > INT_W'(64'hffff_ffff_ffff_ffff));
    endcase
  end

  assign invalid = nan | big | over;
  assign saturate_high = nan | ~sign;

  // Saturated values, 32-bit ones sign-extended
  always_comb begin
    case ({
      int_unsigned, int_long
    })
      2'b00: saturated = saturate_high ? 64'h0000_0000_7fff_ffff : 64'hffff_ffff_8000_0000;
      2'b01: saturated = saturate_high ? 64'h7fff_ffff_ffff_ffff : 64'h8000_0000_0000_0000;
      default: saturated = saturate_high ? 64'hffff_ffff_ffff_ffff : 64'h0;
    endcase
  end

  // An invalid conversion raises NV alone
  assign inexact = ~invalid & (guard | sticky);

endmodule
