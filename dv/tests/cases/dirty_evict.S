# Dirty victims of refills: one D-cache set filled with dirty lines from both
# load/store pipes, with committed stores still draining while refills return
#include "lib.h"

#define WAY_BYTES 0x4000
#define SET_BASE 0x81400000
#define DELAY_BASE 0x81500040
#define ROUNDS 24
#define LINES (ROUNDS + 4)

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s0, 0
  li s1, 0x6d00000000000000
  li s2, SET_BASE
  li s3, WAY_BYTES
  li s4, DELAY_BASE

  # Warm up: the first four lines of the set and the three delay lines
  mv t0, s2
  li t1, 4
1:
  ld t2, 0(t0)
  add t0, t0, s3
  addi t1, t1, -1
  bnez t1, 1b
  ld t2, 0(s4)
  ld t2, 64(s4)
  ld t2, 128(s4)
  fence

  # Each round queues 24 committed stores to the delay lines, then stores
  # to the four most recent lines of the set in pairs, then loads a new line
  # of the set. The paired stores drain while the new line's refill is on
  # its way, so the line it evicts may turn dirty after the miss picked it.
  li s5, 0
2:
  mv t0, s4
  li t1, 24
3:
  addi s1, s1, 1
  sd s1, 0(t0)
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 3b

  slli t3, s5, 14
  add t3, t3, s2
  add t4, t3, s3
  add t5, t4, s3
  add t6, t5, s3
  andi a0, s5, 7
  slli a0, a0, 3
  add t3, t3, a0
  add t4, t4, a0
  add t5, t5, a0
  add t6, t6, a0
  addi a1, s1, 0x101
  addi a2, s1, 0x202
  addi a3, s1, 0x303
  addi a4, s1, 0x404
  sd a1, 0(t3)
  sd a2, 0(t4)
  sd a3, 0(t5)
  sd a4, 0(t6)
  sw a2, 4(t3)
  sw a3, 4(t4)
  add t0, t6, s3
  ld a5, 0(t0)
  add s0, s0, a5
  addi s5, s5, 1
  li t1, ROUNDS
  blt s5, t1, 2b

  # A second pass where the delay stores and the set stores are to other
  # words, and every load of the set misses behind them
  li s5, 0
4:
  mv t0, s4
  li t1, 20
5:
  addi s1, s1, 1
  sd s1, 64(t0)
  addi t1, t1, -1
  bnez t1, 5b
  slli t3, s5, 14
  add t3, t3, s2
  add t4, t3, s3
  sd s1, 56(t3)
  sd s5, 48(t4)
  add t0, t4, s3
  add t0, t0, s3
  add t0, t0, s3
  ld a5, 8(t0)
  add s0, s0, a5
  addi s5, s5, 1
  li t1, ROUNDS
  blt s5, t1, 4b

  # Read every word of every line back, in an order that evicts again
  li s5, LINES - 1
6:
  slli t0, s5, 14
  add t0, t0, s2
  li t1, 8
7:
  ld a5, 0(t0)
  add s0, s0, a5
  xor s0, s0, s5
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 7b
  addi s5, s5, -1
  bgez s5, 6b
  mv t0, s4
  li t1, 24
8:
  ld a5, 0(t0)
  add s0, s0, a5
  addi t0, t0, 8
  addi t1, t1, -1
  bnez t1, 8b

  la t0, checksum
  sd s0, 0(t0)
  li a0, 0
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

  .data
  .balign 8
checksum:
  .dword 0
