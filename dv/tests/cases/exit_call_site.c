// A translated region that reaches a guest call exits to the call instruction
#include "lib.h"
#include "native.h"

#define WARM_ROUNDS 40
#define ROUNDS      48

// The region at call_region ends at the guest call, so its translation exits
// to call_site and the call runs in guest mode and pushes. The callee's
// translation then returns with EXIT x1, and call_outer's own return must
// still find its entry on the return stack.
asm(
  "  .text\n"
  "  .balign 32\n"
  "  .globl call_outer\n"
  "call_outer:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  j call_region\n"
  "  .balign 32\n"
  "  .globl call_region\n"
  "call_region:\n"
  "  addi a3, a3, 1\n"
  "  .globl call_site\n"
  "call_site:\n"
  "  jal ra, call_callee\n"
  "  addi a5, a5, 1\n"
  "  ld ra, 0(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n"
  "  .balign 32\n"
  "  .globl call_callee\n"
  "call_callee:\n"
  "  addi a4, a4, 1\n"
  "  ret\n"
  "  .balign 32\n"
  "  .globl call_rounds\n"
  "call_rounds:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  li a3, 0\n"
  "  li a4, 0\n"
  "  li a5, 0\n"
  "1:\n"
  "  call call_outer\n"
  "  addi a0, a0, -1\n"
  "  bnez a0, 1b\n"
  "  add a0, a3, a4\n"
  "  add a0, a0, a5\n"
  "  ld ra, 0(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n"
  "  .balign 32\n"
  "  .globl measured_rounds\n"
  "measured_rounds:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  .globl window_begin\n"
  "window_begin:\n"
  "  nop\n"
  "  call call_rounds\n"
  "  .globl window_end\n"
  "window_end:\n"
  "  .rept 16\n"
  "  nop\n"
  "  .endr\n"
  "  ld ra, 0(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n");

uint64_t call_rounds(uint64_t rounds);
uint64_t measured_rounds(uint64_t rounds);

int main(void)
{
  native_setup();

  // The first rounds refill the lookup entries, which a pause lets land. The
  // callee's entry only takes after a few dozen rounds, because the return
  // sites and loop heads also miss and the refill engine takes one at a time.
  uint64_t warm = call_rounds(2);
  for (volatile int i = 0; i < 200; i++) {
  }
  warm += call_rounds(WARM_ROUNDS);
  uint64_t total = measured_rounds(ROUNDS);
  native_off();
  return warm == 3 * (2 + WARM_ROUNDS) && total == 3 * ROUNDS ? 0 : 1;
}
