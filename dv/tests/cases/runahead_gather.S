# Gather with runahead on: each load's address comes from an index array that
# stays in the D-cache, so runahead can send the next misses only with the
# index data it loads itself
#include "lib.h"

#define COUNT 256
#define STEP 192
#define ARRAY_BASE 0x81000000

  .text
  .globl main
main:
  # index i holds i * STEP; warm the index array
  la a1, indices
  li t0, 0
  li t1, COUNT
1:
  sd t0, 0(a1)
  addi t0, t0, STEP
  addi a1, a1, 8
  addi t1, t1, -1
  bnez t1, 1b
  la a1, indices
  li t1, COUNT
2:
  ld t0, 0(a1)
  addi a1, a1, 8
  addi t1, t1, -1
  bnez t1, 2b
  fence

  # runahead on, with a short miss timer
  li t0, 4
  csrs 0x7c0, t0
  li t0, 16
  csrw 0x7c3, t0
  la a1, indices
  li s3, ARRAY_BASE
  li s1, COUNT
  li s0, 0
  .globl window_begin
window_begin:
  nop
3:
  ld t1, 0(a1)
  add t2, s3, t1
  ld t0, 0(t2)
  add s0, s0, t0
  addi a1, a1, 8
  addi s1, s1, -1
  bnez s1, 3b
  .globl window_end
window_end:
  nop
  li a0, 0
  ret

  .bss
  .balign 64
indices:
  .skip COUNT * 8
