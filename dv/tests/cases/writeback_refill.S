# Dirty evictions against refills, device stores and device reads
#include "lib.h"

#define WAY_BYTES 0x4000
#define SET_BASE 0x81200000

  .text
  .globl main
main:
  li s0, 0
  li s2, SET_BASE
  li s3, WAY_BYTES
  li s4, DEVICE_BASE + 0x100
  li t6, 0x5151000000000000

  # Refill after a writeback: store line X, drain, evict it with lines of
  # its set, then load X at once
  li s5, 4
1:
  addi t6, t6, 1
  sd t6, 8(s2)
  fence
  mv t0, s2
  li t1, 8
2:
  add t0, t0, s3
  ld t2, 0(t0)
  addi t1, t1, -1
  bnez t1, 2b
  ld a1, 8(s2)
  add s0, s0, a1
  addi s2, s2, 64
  addi s5, s5, -1
  bnez s5, 1b

  # A device store waiting for its response while refills evict dirty lines
  li s2, SET_BASE + 0x400
  li s5, 4
3:
  mv t0, s2
  li t1, 6
4:
  addi t6, t6, 3
  sd t6, 16(t0)
  add t0, t0, s3
  addi t1, t1, -1
  bnez t1, 4b
  sd t6, 0(s4)
  li t1, 6
5:
  ld t2, 0(t0)
  add t0, t0, s3
  addi t1, t1, -1
  bnez t1, 5b
  mv t0, s2
  li t1, 6
6:
  ld a1, 16(t0)
  add s0, s0, a1
  add t0, t0, s3
  addi t1, t1, -1
  bnez t1, 6b
  ld a2, 0(s4)
  add s0, s0, a2
  addi s2, s2, 64
  addi s5, s5, -1
  bnez s5, 3b

  # A device read behind a burst of store refills to new lines
  li s2, SET_BASE + 0x800
  li s5, 6
7:
  addi t6, t6, 5
  sd t6, 8(s4)
  mv t0, s2
  li t1, 8
8:
  sd t6, 0(t0)
  addi t0, t0, 64
  addi t1, t1, -1
  bnez t1, 8b
  ld a2, 8(s4)
  add s0, s0, a2
  ld a1, -64(t0)
  add s0, s0, a1
  addi s2, s2, 1024
  addi s5, s5, -1
  bnez s5, 7b

  li a0, 0
  ret
