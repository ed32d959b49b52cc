# Store followed by a load of the same bytes at distances 0 to 3, with full and
# partial overlap, through lines that hit and lines that miss
#include "lib.h"

  .text
  .globl main
main:
  la a0, buffer
  li s0, 0
  li s1, 64
  li t6, 0x1122334455667788
1:
  # distance 0, full overlap
  sd t6, 0(a0)
  ld a1, 0(a0)
  add s0, s0, a1
  # distance 1
  addi t6, t6, 7
  sd t6, 8(a0)
  addi a2, a2, 1
  ld a1, 8(a0)
  add s0, s0, a1
  # distance 2
  sw t6, 16(a0)
  addi a2, a2, 1
  addi a3, a3, 1
  lw a1, 16(a0)
  add s0, s0, a1
  # distance 3
  sh t6, 24(a0)
  addi a2, a2, 1
  addi a3, a3, 1
  addi a4, a4, 1
  lh a1, 24(a0)
  add s0, s0, a1
  # partial overlaps: narrow store under a wide load and the reverse
  sb t6, 33(a0)
  ld a1, 32(a0)
  add s0, s0, a1
  sd t6, 40(a0)
  lbu a1, 45(a0)
  add s0, s0, a1
  sw t6, 52(a0)
  addi a2, a2, 1
  ld a1, 48(a0)
  add s0, s0, a1
  sh t6, 58(a0)
  lw a1, 56(a0)
  add s0, s0, a1
  # same-bundle candidates: store then load of another address
  sd t6, 64(a0)
  ld a1, 128(a0)
  add s0, s0, a1
  # FP store then integer load and the reverse
  fmv.d.x fa0, t6
  fsd fa0, 72(a0)
  ld a1, 72(a0)
  add s0, s0, a1
  sd s0, 80(a0)
  fld fa1, 80(a0)
  fmv.x.d a1, fa1
  add s0, s0, a1
  addi a0, a0, 192
  addi s1, s1, -1
  bnez s1, 1b
  mv a0, x0
  ret

  .bss
  .align 6
buffer:
  .space 64 * 192 + 256
