# A load that misses, followed by a younger write of its destination, and a
# divide likewise: the younger value must survive
#include "lib.h"

  .text
  .globl main
main:
  la a0, lines
  li s1, 48
  li s0, 0
  li t3, 1000003
  li t4, 17
1:
  ld a5, 0(a0)
  li a5, 5
  add s0, s0, a5
  ld a6, 64(a0)
  addi a7, a7, 1
  mv a6, a7
  add s0, s0, a6
  lw t0, 128(a0)
  addi t0, x0, -3
  add s0, s0, t0
  div t1, t3, t4
  li t1, 9
  add s0, s0, t1
  remu t2, t3, t4
  addi t2, s1, 0
  add s0, s0, t2
  divw t5, t3, s1
  mv t5, s0
  add s0, s0, t5
  # the late result is used after the younger write of another register
  ld a4, 192(a0)
  li a3, 1
  add s0, s0, a4
  addi a0, a0, 256
  addi s1, s1, -1
  bnez s1, 1b
  li t0, 0
  mv a0, t0
  ret

  .data
  .align 6
lines:
  .rept 48 * 32
  .dword 0x0123456789abcdef, 0x1111111111111111
  .endr
  .space 256
