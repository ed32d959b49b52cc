# Calls and returns nested 24 deep, within the 32-entry return stack, through
# two functions that call each other, so returns go to two different sites
#include "lib.h"

#define DEPTH 24

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li s1, 3
  call kernel
  li s1, 3
  call kernel
  li s1, 30
  .globl window_begin
window_begin:
  nop
  call kernel
  .globl window_end
window_end:
  # Straight-line code after the window, so no later transfer resolves
  # before the window closes
  .rept 16
  nop
  .endr
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

kernel:
  addi sp, sp, -16
  sd ra, 0(sp)
1:
  li a0, DEPTH
  call even
  addi s1, s1, -1
  bnez s1, 1b
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

even:
  addi sp, sp, -16
  sd ra, 0(sp)
  addi a0, a0, -1
  beqz a0, 2f
  call odd
2:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret

odd:
  addi sp, sp, -16
  sd ra, 0(sp)
  addi a0, a0, -1
  beqz a0, 3f
  call even
3:
  ld ra, 0(sp)
  addi sp, sp, 16
  ret
