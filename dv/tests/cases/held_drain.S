# A load held behind a missed load's consumer while the store it picked drains
#include "lib.h"

#define MISS_BASE 0x81000000
#define MISS_STEP (4096 + 64)

  # store X, load Y (miss), consumer of Y, PAD unrelated ops, load X in LS0
  .macro HELD_LS0 pad
  addi t6, t6, 13
  sd t6, 0(s2)
  ld a2, 0(s3)
  add a3, a2, t6
  .rept \pad
  addi a4, a4, 1
  .endr
  ld a5, 0(s2)
  ld a6, 0(s5)
  add s0, s0, a5
  add s1, s1, a3
  add s6, s6, a6
  add s3, s3, s7
  .endm

  # the same with load X paired behind another load, so it takes LS1
  .macro HELD_LS1 pad
  addi t6, t6, 17
  sw t6, 8(s2)
  ld a2, 0(s3)
  add a3, a2, t6
  .rept \pad
  addi a4, a4, 1
  .endr
  ld a6, 0(s5)
  lw a5, 8(s2)
  add s0, s0, a5
  add s1, s1, a3
  add s6, s6, a6
  add s3, s3, s7
  .endm

  # bundle of load A (miss) and store A, then load A held while the store drains
  .macro MISS_THEN_STORE pad
  addi t6, t6, 19
  ld a2, 16(s3)
  sd t6, 16(s3)
  .rept \pad
  addi a4, a4, 1
  .endr
  ld a5, 16(s3)
  add s0, s0, a5
  add s1, s1, a2
  add s3, s3, s7
  .endm

  # two loads of one missing line, then a third load of it
  .macro MISS_PAIR_THEN_LOAD pad
  ld a2, 24(s3)
  ld a3, 32(s3)
  .rept \pad
  addi a4, a4, 1
  .endr
  ld a5, 40(s3)
  add s0, s0, a5
  add s1, s1, a2
  add s6, s6, a3
  add s3, s3, s7
  .endm

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  la s2, cached
  la s5, other
  li s3, MISS_BASE
  li s7, MISS_STEP
  li t6, 0x0123456789abcdef
  li s0, 0
  li s1, 0
  li s6, 0
  li a4, 0
  li s4, 6
  ld t0, 0(s2)
  ld t0, 0(s5)
1:
  HELD_LS0 0
  HELD_LS0 1
  HELD_LS0 2
  HELD_LS0 3
  HELD_LS1 0
  HELD_LS1 1
  HELD_LS1 2
  HELD_LS1 3
  MISS_THEN_STORE 0
  MISS_THEN_STORE 1
  MISS_THEN_STORE 2
  MISS_PAIR_THEN_LOAD 0
  MISS_PAIR_THEN_LOAD 1
  addi s4, s4, -1
  bnez s4, 1b

  # the last stored values read back once the buffer is empty
  fence
  ld t0, 0(s2)
  lw t1, 8(s2)
  add s0, s0, t0
  add s0, s0, t1
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .data
  .align 6
cached:
  .dword 0x1111, 0x2222, 0x3333, 0x4444, 0, 0, 0, 0
  .align 6
other:
  .dword 0x5555, 0, 0, 0, 0, 0, 0, 0
