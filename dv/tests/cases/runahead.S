# Strided sum over lines that all miss, with runahead on; the stride is set
# when the program is built
#include "lib.h"

#ifndef STRIDE
#define STRIDE 64
#endif

// The array lies outside the image, so start-up code never brings it into the cache
#define ARRAY_BASE 0x81000000

  .text
  .globl main
main:
#ifdef PREFETCH
  # dbtprefetch: on, distance 4, four MSHRs
  li t0, 0x441
  csrw 0x7cd, t0
#endif
  # runahead on, with a short miss timer
  li t0, 4
  csrs 0x7c0, t0
  li t0, 16
  csrw 0x7c3, t0
  li a0, ARRAY_BASE
  li s1, 256
  li s0, 0
  li s2, STRIDE
  .globl window_begin
window_begin:
  nop
1:
  ld t0, 0(a0)
  add s0, s0, t0
  add a0, a0, s2
  addi s1, s1, -1
  bnez s1, 1b
  .globl window_end
window_end:
  nop
  li a0, 0
  ret
