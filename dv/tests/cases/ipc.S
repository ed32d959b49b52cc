# Independent RV64GC code with loads and compressed forms, for the guest IPC figure
#include "lib.h"

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
#ifdef PREFETCH
  # dbtprefetch: on, distance 4, four MSHRs
  li t0, 0x441
  csrw 0x7cd, t0
#endif
  la s0, data
  li a0, 0
  li a1, 0
  li a2, 0
  li a3, 0
  li a4, 0
  li a5, 0
  li t0, 0
  li t1, 0
  li t2, 0
  li t3, 0
  li t4, 0
  li t5, 0
  li t6, 0
  li s1, 20
  call kernel
  li s1, 300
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

# The loop runs s1 times from a warm cache
  .balign 32
kernel:
loop:
  addi s1, s1, -1
  c.addi a0, 1
  ld t0, 0(s0)
  c.addi a1, 2
  c.ld a2, 8(s0)
  addi t1, t1, 3
  slli t2, s1, 2
  c.ld a3, 16(s0)
  xor t3, t3, s1
  lw t4, 24(s0)
  c.addi a4, -1
  add t5, s0, s1
  c.ld a5, 32(s0)
  or t6, t6, s1
  lhu t0, 40(s0)
  c.addi a0, 3
  sub t1, t1, s1
  c.ld a2, 48(s0)
  andi t2, t2, 0x7f
  lbu t3, 56(s0)
  c.addi a1, -2
  addiw t4, s1, 9
  ld a3, 64(s0)
  sltu t5, s1, a0
  c.ld a5, 72(s0)
  srai t6, t6, 1
  lw t0, 80(s0)
  c.addi a4, 5
  add t1, t1, s1
  c.ld a2, 88(s0)
  sll t2, t2, s1
  ld t3, 96(s0)
  c.addi a0, 1
  bnez s1, loop
  ret

  .data
  .align 6
data:
  .rept 16
  .dword 0x0102030405060708
  .endr
