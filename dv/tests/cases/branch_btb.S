# A loop of 48 taken jumps, more than the next-fetch predictor holds,
# so the BTB alone predicts them
#include "lib.h"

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
  j block8
  .balign 32
block8:
  addi a1, a1, 1
  j block9
  .balign 32
block9:
  addi a2, a2, 1
  j block10
  .balign 32
block10:
  addi a1, a1, 1
  j block11
  .balign 32
block11:
  addi a2, a2, 1
  j block12
  .balign 32
block12:
  addi a1, a1, 1
  j block13
  .balign 32
block13:
  addi a2, a2, 1
  j block14
  .balign 32
block14:
  addi a1, a1, 1
  j block15
  .balign 32
block15:
  addi a2, a2, 1
  j block16
  .balign 32
block16:
  addi a1, a1, 1
  j block17
  .balign 32
block17:
  addi a2, a2, 1
  j block18
  .balign 32
block18:
  addi a1, a1, 1
  j block19
  .balign 32
block19:
  addi a2, a2, 1
  j block20
  .balign 32
block20:
  addi a1, a1, 1
  j block21
  .balign 32
block21:
  addi a2, a2, 1
  j block22
  .balign 32
block22:
  addi a1, a1, 1
  j block23
  .balign 32
block23:
  addi a2, a2, 1
  j block24
  .balign 32
block24:
  addi a1, a1, 1
  j block25
  .balign 32
block25:
  addi a2, a2, 1
  j block26
  .balign 32
block26:
  addi a1, a1, 1
  j block27
  .balign 32
block27:
  addi a2, a2, 1
  j block28
  .balign 32
block28:
  addi a1, a1, 1
  j block29
  .balign 32
block29:
  addi a2, a2, 1
  j block30
  .balign 32
block30:
  addi a1, a1, 1
  j block31
  .balign 32
block31:
  addi a2, a2, 1
  j block32
  .balign 32
block32:
  addi a1, a1, 1
  j block33
  .balign 32
block33:
  addi a2, a2, 1
  j block34
  .balign 32
block34:
  addi a1, a1, 1
  j block35
  .balign 32
block35:
  addi a2, a2, 1
  j block36
  .balign 32
block36:
  addi a1, a1, 1
  j block37
  .balign 32
block37:
  addi a2, a2, 1
  j block38
  .balign 32
block38:
  addi a1, a1, 1
  j block39
  .balign 32
block39:
  addi a2, a2, 1
  j block40
  .balign 32
block40:
  addi a1, a1, 1
  j block41
  .balign 32
block41:
  addi a2, a2, 1
  j block42
  .balign 32
block42:
  addi a1, a1, 1
  j block43
  .balign 32
block43:
  addi a2, a2, 1
  j block44
  .balign 32
block44:
  addi a1, a1, 1
  j block45
  .balign 32
block45:
  addi a2, a2, 1
  j block46
  .balign 32
block46:
  addi a1, a1, 1
  j block47
  .balign 32
block47:
  addi a2, a2, 1
  bnez s1, block0
  ret
  .balign 32
