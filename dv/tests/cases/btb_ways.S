# More taken jumps than one BTB way holds: 1,536 jumps in consecutive fetch
# blocks against 1,024 sets of 4 ways, so every set needs a second way
# whatever the set index is, and all of them fit in four
#include "lib.h"

#define JUMPS 1536

  .text
  .globl main
main:
  addi sp, sp, -16
  sd ra, 0(sp)
  li a1, 0
  li a2, 0
  li s1, 2
  call kernel
  li s1, 4
  .globl window_begin
window_begin:
  nop
  call kernel
  .globl window_end
window_end:
  .rept 16
  nop
  .endr
  ld ra, 0(sp)
  addi sp, sp, 16
  li a0, 0
  ret

  .altmacro
  .macro jump_block number, next
  .balign 32
jump_\number:
  addi a2, a2, 1
  j jump_\next
  .endm

# Block n jumps to block n + 1; the last one closes the loop
  .balign 32
kernel:
  .set block_number, 0
  .rept JUMPS
  jump_block %block_number, %(block_number + 1)
  .set block_number, block_number + 1
  .endr
  .balign 32
jump_1536:
  addi s1, s1, -1
  bnez s1, jump_0
  ret
