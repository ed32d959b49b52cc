# Register jumps paired with the instruction before them: eight blocks of an
# independent instruction and a register jump in each of its forms (JALR, C.JR,
# JALR with a link, C.JALR), few enough for the next-fetch predictor, so a
# paired jump keeps two instructions a cycle
#include "lib.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a1, 0
  li a2, 0
  la s2, block1
  la s3, block2
  la s4, block3
  la s5, block4
  la s6, block5
  la s7, block6
  la s8, block7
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

# Each block in a fetch block of its own, so fetch and decode take one cycle
# per block when the pair issues together. The linking forms write ra, so the
# kernel keeps its return address in s9.
kernel:
  mv s9, ra
  .balign 32
block0:
  addi s1, s1, -1
  jalr x0, 0(s2)
  .balign 32
block1:
  addi a2, a2, 1
  jalr x0, 0(s3)
  .balign 32
block2:
  addi a1, a1, 1
  c.jr s4
  .balign 32
block3:
  addi a2, a2, 1
  c.jr s5
  .balign 32
block4:
  addi a1, a1, 1
  jalr ra, 0(s6)
  .balign 32
block5:
  addi a2, a2, 1
  jalr t0, 0(s7)
  .balign 32
block6:
  addi a1, a1, 1
  c.jalr s8
  .balign 32
block7:
  addi a2, a2, 1
  bnez s1, block0
  jr s9
  .balign 32
