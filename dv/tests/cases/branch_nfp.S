# A loop of eight taken jumps, few enough for the next-fetch predictor
#include "lib.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a1, 0
  li a2, 0
  li s1, 4
  call kernel
  li s1, 200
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

# Blocks of two instructions, each in a fetch block of its own, so fetch
# and not decode sets the pace
  .balign 32
kernel:
block0:
  addi s1, s1, -1
  j block1
  .balign 32
block1:
  addi a2, a2, 1
  j block2
  .balign 32
block2:
  addi a1, a1, 1
  j block3
  .balign 32
block3:
  addi a2, a2, 1
  j block4
  .balign 32
block4:
  addi a1, a1, 1
  j block5
  .balign 32
block5:
  addi a2, a2, 1
  j block6
  .balign 32
block6:
  addi a1, a1, 1
  j block7
  .balign 32
block7:
  addi a2, a2, 1
  bnez s1, block0
  ret
  .balign 32
