// Widths, stage registers and result select of the FMA pipes
package lod_fpu_pkg;
  import lod_pkg::*;

  localparam int unsigned MANT_W = 53;
  localparam int unsigned EXP_W = 13;
  localparam int unsigned PROD_W = 2 * MANT_W;
  localparam int unsigned ROWS_MID = 8;
  localparam int unsigned WINDOW_W = 165;
  localparam int unsigned MAG_W = WINDOW_W + 2;
  localparam int unsigned SUM_W = MAG_W + 1;
  localparam int unsigned ALIGN_W = WINDOW_W + MANT_W;
  localparam int unsigned LZC_W = 8;
  localparam int unsigned INT_W = 66;
  localparam int unsigned F2I_W = INT_W + 64;

  // Addend shift: the addend starts at the top of the window, the product
  // sits at window bits 108:3, and a negative shift means the product is
  // only a sticky bit below the addend
  localparam int signed ALIGN_OFFSET = 57;
  localparam int signed WINDOW_LSB_PRODUCT = 107;
  localparam int signed WINDOW_LSB_ADDEND = 164;

  localparam logic [2:0] RM_RDN = 3'b010;

  // Every LSB exponent of the FMA pipes lies in -4096 to 4095, so the stage
  // registers hold 13 bits and the rounder takes them sign-extended

  // Bits of the carry-save rows that can be set. Partial product i covers
  // bits i to i+52, and each level of the tree widens a row only where its
  // inputs reach, so E5 registers the span of each middle row and E6 the
  // carry row from its lowest live bit up.
  typedef logic [MANT_W-1:0][PROD_W-1:0] product_rows_t;

  function automatic int unsigned tree_rows_after(int unsigned rows);
    return 2 * (rows / 3) + rows % 3;
  endfunction

  function automatic product_rows_t tree_live_rows(product_rows_t rows_in, int unsigned rows,
                                                   int unsigned target);
    product_rows_t level;
    product_rows_t next;
    int unsigned   count;
    level = rows_in;
    count = rows;
    while (count > target) begin
      next = '0;
      for (int unsigned g = 0; g < count / 3; g++) begin
        next[2*g] = level[3*g] | level[3*g+1] | level[3*g+2];
        next[2*g+1] = {(level[3*g][PROD_W-2:0] & level[3*g+1][PROD_W-2:0])
                       | (level[3*g][PROD_W-2:0] & level[3*g+2][PROD_W-2:0])
                       | (level[3*g+1][PROD_W-2:0] & level[3*g+2][PROD_W-2:0]), 1'b0};
      end
      for (int unsigned r = 3 * (count / 3); r < count; r++) begin
        next[2*(count/3)+r-3*(count/3)] = level[r];
      end
      level = next;
      count = tree_rows_after(count);
    end
    return level;
  endfunction

  function automatic product_rows_t partial_product_live();
    product_rows_t rows;
    for (int unsigned i = 0; i < MANT_W; i++) begin
      rows[i] = PROD_W'({MANT_W{1'b1}}) << i;
    end
    return rows;
  endfunction

  localparam product_rows_t PRODUCT_MID_LIVE = tree_live_rows(
    partial_product_live(), MANT_W, ROWS_MID
  );
  localparam product_rows_t PRODUCT_PAIR_LIVE = tree_live_rows(PRODUCT_MID_LIVE, ROWS_MID, 2);

  function automatic int unsigned lowest_live(logic [PROD_W-1:0] live);
    for (int unsigned b = 0; b < PROD_W; b++) begin
      if (live[b]) begin
        return b;
      end
    end
    return PROD_W - 1;
  endfunction

  function automatic int unsigned highest_live(logic [PROD_W-1:0] live);
    for (int unsigned b = PROD_W; b > 0; b--) begin
      if (live[b-1]) begin
        return b - 1;
      end
    end
    return 0;
  endfunction

  localparam int unsigned CARRY_LSB = lowest_live(PRODUCT_PAIR_LIVE[1]);

  // One unpacked operand: raw bits after the NaN-box check, unbiased
  // exponent, significand with its hidden bit, and class
  typedef struct packed {
    logic [FLEN-1:0]          bits;
    logic                     sign;
    logic signed [EXP_W-1:0]  exponent;
    logic [MANT_W-1:0]        mantissa;
    logic                     zero;
    logic                     subnormal;
    logic                     normal;
    logic                     infinity;
    logic                     nan;
    logic                     snan;
  } fp_operand_t;

  typedef enum logic [1:0] {
    SEL_ROUND = 2'd0,
    SEL_MISC  = 2'd1,
    SEL_INT   = 2'd2
  } result_sel_e;

  typedef struct packed {
    fp_fmt_e                  fmt;
    logic [2:0]               rm;
    result_sel_e              sel;
    logic                     fma;
    logic                     convert;
    logic                     sign_product;
    logic                     sign_addend;
    logic                     product_sticky;
    logic signed [12:0]       exp_lsb;
    logic [LZC_W-1:0]         align_shift;
    logic [63:0]              addend;
    logic [FLEN-1:0]          misc_data;
    logic                     misc_invalid;
    logic [6:0]               int_shift;
    logic                     int_small;
    logic                     int_big;
    logic                     int_nan;
    logic                     int_unsigned;
    logic                     int_long;
  } stage_e5_t;

  typedef struct packed {
    fp_fmt_e                  fmt;
    logic [2:0]               rm;
    result_sel_e              sel;
    logic                     fma;
    logic                     sign_product;
    logic                     sign_addend;
    logic                     product_sticky;
    logic signed [12:0]       exp_lsb;
    logic [PROD_W-1:0]        product_sum;
    logic [PROD_W-1:CARRY_LSB] product_carry;
    logic [MAG_W-2:0]         addend;
    logic [FLEN-1:0]          misc_data;
    logic                     misc_invalid;
    logic [INT_W-1:0]         int_value;
    logic                     int_guard;
    logic                     int_sticky;
    logic                     int_big;
    logic                     int_nan;
    logic                     int_unsigned;
    logic                     int_long;
  } stage_e6_t;

  typedef struct packed {
    fp_fmt_e                  fmt;
    logic [2:0]               rm;
    result_sel_e              sel;
    logic                     sign;
    logic signed [12:0]       exp_lsb;
    logic [MAG_W-1:0]         mag;
    logic [LZC_W-1:0]         lzc;
    logic                     zero;
    logic [FLEN-1:0]          misc_data;
    logic                     misc_invalid;
    logic                     misc_inexact;
    logic                     int_long;
  } stage_e7_t;

endpackage
