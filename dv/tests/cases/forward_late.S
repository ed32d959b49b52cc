# Loads forwarding from stores whose data is still on its way
#include "lib.h"

  # bundle of load A and store A with late FP data, then load A
  .macro FP_LATE offset, pad
  fmadd.d fa2, fa0, fa1, fa2
  ld a1, \offset(s2)
  fsd fa2, \offset(s2)
  .rept \pad
  addi a4, a4, 1
  .endr
  ld a2, \offset(s2)
  add s0, s0, a1
  add s1, s1, a2
  .endm

  # the same with a multiply result as store data and a narrower load
  .macro MUL_LATE offset, pad
  mul t1, t1, t2
  ld a1, \offset(s2)
  sd t1, \offset(s2)
  .rept \pad
  addi a4, a4, 1
  .endr
  lw a2, \offset+4(s2)
  add s0, s0, a1
  add s1, s1, a2
  .endm

  # an FP load forwarding from a late integer store
  .macro FLD_LATE offset
  mul t1, t1, t2
  sd t1, \offset(s2)
  fld fa3, \offset(s2)
  fadd.d fa4, fa4, fa3
  .endm

  # committed stores to many cached lines, so drains keep the array port busy
  .macro DRAIN_STREAM
  sd t2, 0(s3)
  sd t2, 64(s3)
  sd t2, 128(s3)
  sd t2, 192(s3)
  sd t2, 256(s3)
  sd t2, 320(s3)
  sd t2, 384(s3)
  sd t2, 448(s3)
  sd t2, 512(s3)
  sd t2, 576(s3)
  sd t2, 640(s3)
  sd t2, 704(s3)
  .endm

  .text
  .globl main
main:
  la s2, area
  la s3, stream
  li s0, 0
  li s1, 0
  li a4, 0
  li t1, 3
  li t2, 0x9e3779b97f4a7c15
  li t0, 0x3ff8000000000000
  fmv.d.x fa0, t0
  li t0, 0x3ff4000000000000
  fmv.d.x fa1, t0
  fmv.d.x fa2, t0
  fmv.d.x fa4, zero
  li s4, 24

  # warm the stream lines so drains hit
  mv t3, s3
  li t4, 12
2:
  ld t0, 0(t3)
  addi t3, t3, 64
  addi t4, t4, -1
  bnez t4, 2b

1:
  FP_LATE 0, 0
  FP_LATE 8, 1
  MUL_LATE 16, 0
  MUL_LATE 24, 2
  FLD_LATE 32
  DRAIN_STREAM
  FP_LATE 40, 0
  MUL_LATE 48, 0
  DRAIN_STREAM
  FLD_LATE 56
  MUL_LATE 64, 1
  addi t2, t2, 77
  addi s2, s2, 128
  addi s4, s4, -1
  bnez s4, 1b

  fmv.x.d t0, fa4
  add s0, s0, t0
  fmv.x.d t0, fa2
  add s0, s0, t0
  li a0, 0
  ret

  .bss
  .align 6
area:
  .space 128 * 24 + 128
  .align 6
stream:
  .space 64 * 12
