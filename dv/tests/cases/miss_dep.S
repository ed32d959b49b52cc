# A missed load paired with an independent ALU op, then a bundle that reads
# both results while the older bundle drains
#include "lib.h"

  .text
  .globl main
main:
  la a0, table
  li s1, 64
  li s0, 0
  li t1, 0
1:
  ld t0, 0(a0)
  addi t1, t1, 3
  add t2, t0, t1
  xor t3, t2, t1
  add s0, s0, t2
  add s0, s0, t3
  lw t4, 8(a0)
  addi t5, s1, 11
  sub t6, t4, t5
  mul a1, t6, t5
  add s0, s0, a1
  addi a0, a0, 128
  addi s1, s1, -1
  bnez s1, 1b
  mv a0, x0
  ret

  .data
  .align 6
table:
  .set value, 0x9e3779b9
  .rept 64 * 8
  .dword value, value * 3 + 1
  .set value, (value * 5 + 0x12345) & 0xffffffff
  .endr
