# Taken jumps that share BTB sets: 48 jumps, more than the next-fetch
# predictor holds, in blocks 32 KB apart, so each group of four falls in one
# set of the 1,024-set, 4-way BTB (set from block address bits 14:5) and
# fills all of its ways
#include "lib.h"

#define SETS_USED 12

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a1, 0
  li a2, 0
  li s1, 3
  call kernel
  li s1, 40
  .globl window_begin
window_begin:
  nop
  call kernel
  .globl window_end
window_end:
  nop
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .altmacro
  .macro jump_block set, way, next_set, next_way
  .balign 32
block_\set\()_\way:
  addi a2, a2, 1
  j block_\next_set\()_\next_way
  .endm

  .macro way_group way, next_way, set_step
  .balign 32768
  .skip 0x2000
  .set set_number, 0
  .rept SETS_USED
  jump_block %set_number, \way, %(set_number + \set_step), \next_way
  .set set_number, set_number + 1
  .endr
  .endm

# Block (s, w) sits at way w's 32 KB region plus 8 KB plus 32 s and jumps to
# (s, w + 1); the last way jumps on to the next set, and (12, 0) closes the
# loop. The 8 KB keeps the blocks out of the I-cache sets of the caller.
  .set kernel, block_0_0
  way_group 0, 1, 0
  way_group 1, 2, 0
  way_group 2, 3, 0
  way_group 3, 0, 1
  .balign 32
block_12_0:
  addi s1, s1, -1
  bnez s1, block_0_0
  ret
