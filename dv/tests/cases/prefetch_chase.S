# Runahead over a list whose nodes lie 256 bytes apart: each load takes its
# address from the node the previous load read, so in runahead every load
# after the missing one has an invalid address. Without the prefetcher
# runahead drops them; with it (PREFETCH=1) each asks for its predicted line.
#
# With WARM=1 the first four nodes are loaded before the walk, so the walk's
# load trains on hits and is confident when it first misses. With WARM=0 every
# node misses, and the walk's load learns its stride from the loads that the
# episodes replay, which must leave the stride as it is.
#include "lib.h"

#define NODES 256
#define NODE_BYTES 256
#ifndef WARM
#define WARM 1
#endif

  .text
  .globl main
main:
#if PREFETCH
  # dbtprefetch: on, distance 0, four MSHRs. A distance of 0 names the load's
  # own line, so outside runahead nothing is fetched ahead, and every line
  # requested in an episode is a prediction of a load without an address.
  li t0, 0x401
  csrw 0x7cd, t0
#endif
  la a0, chase_list
#if WARM
  ld t0, 0(a0)
  ld t0, NODE_BYTES(a0)
  ld t0, 2 * NODE_BYTES(a0)
  ld t0, 3 * NODE_BYTES(a0)
#endif
  # runahead on, with a short miss timer
  li t0, 4
  csrs 0x7c0, t0
  li t0, 16
  csrw 0x7c3, t0
  li s1, NODES - 1
  .globl window_begin
window_begin:
  nop
1:
  ld a0, 0(a0)
  addi s1, s1, -1
  bnez s1, 1b
  .globl window_end
window_end:
  nop
  # the walk must end at the last node
  la t1, chase_list + (NODES - 1) * NODE_BYTES
  sub a0, a0, t1
  snez a0, a0
  ret

  .section .rodata
  .balign 4096
  .globl watch_low
watch_low:
chase_list:
  .rept NODES
  .dword . + NODE_BYTES
  .skip NODE_BYTES - 8
  .endr
  .globl watch_high
  .set watch_high, . - 1
