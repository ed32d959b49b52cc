# Compressed instructions of every quadrant, mixed with full-size ones
#include "lib.h"

  .text
  .globl main
main:
  .option push
  .option rvc
  c.addi16sp sp, -32
  c.sdsp ra, 24(sp)
  c.li a0, 5
  c.li a1, -3
  c.add a0, a1
  c.mv a2, a0
  c.addi a2, 7
  c.addiw a2, 1
  c.slli a2, 3
  c.srli a2, 1
  c.srai a2, 1
  c.andi a2, 13
  c.sub a0, a2
  c.xor a0, a2
  c.or a0, a2
  c.and a0, a2
  c.subw a0, a2
  c.addw a0, a2
  c.lui a3, 0x12
  c.addi16sp sp, -64
  c.addi4spn a4, sp, 16
  c.sd a0, 0(a4)
  c.sw a2, 8(a4)
  c.ld a5, 0(a4)
  c.lw s0, 8(a4)
  c.swsp a3, 4(sp)
  c.lwsp s1, 4(sp)
  c.ldsp a1, 16(sp)
  c.addi16sp sp, 64
  li t0, 0x3ff8000000000000
  fmv.d.x fa0, t0
  c.fsdsp fa0, 8(sp)
  c.fldsp fa1, 8(sp)
  c.fsd fa1, 0(a4)
  c.fld fa2, 0(a4)
  li s1, 10
  li s0, 0
1:
  c.addi s0, 3
  c.addi s1, -1
  c.bnez s1, 1b
  c.beqz s1, 2f
  c.li s0, 0
2:
  la t2, 3f
  c.jr t2
  c.li s0, 0
3:
  la t2, 4f
  c.jalr t2
  c.j 5f
4:
  c.mv s1, ra
  c.jr ra
5:
  c.nop
  addi a0, s0, -30
  snez a0, a0
  c.ldsp ra, 24(sp)
  c.addi16sp sp, 32
  c.jr ra
  .option pop
