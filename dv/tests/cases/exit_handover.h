// Guest code around the decoder hand-over at a predicted EXIT back to guest
// code. handover_leaf returns with EXIT x1 to return sites that start with a
// jump, which the guest decoder redirects the first time it meets one.
// handover_skip returns four bytes past its return address, so its EXIT x1 is
// predicted to the wrong site and the guest bundles started there are dropped.
#ifndef EXIT_HANDOVER_H
#define EXIT_HANDOVER_H

#define HANDOVER_SITES 24

uint64_t handover_rounds(uint64_t rounds);
uint64_t handover_sites(void);

asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl handover_leaf\n"
  "handover_leaf:\n"
  "  addi a3, a3, 1\n"
  "  ret\n"
  "  .balign 64\n"
  "  .globl handover_skip\n"
  "handover_skip:\n"
  "  addi a4, a4, 1\n"
  "  addi ra, ra, 4\n"
  "  ret\n"
  "  .balign 64\n"
  "  .globl handover_rounds\n"
  "handover_rounds:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  li a3, 0\n"
  "  li a4, 0\n"
  "1:\n"
  "  jal ra, handover_leaf\n"
  "  jal ra, handover_skip\n"
  "  addi a3, a3, 1000\n"
  "  addi a0, a0, -1\n"
  "  bnez a0, 1b\n"
  "  slli a4, a4, 16\n"
  "  add a0, a3, a4\n"
  "  ld ra, 0(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n"
  "  .balign 64\n"
  "  .globl handover_sites\n"
  "handover_sites:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  li a3, 0\n"
  "  li a4, 0\n"
  "  li a5, 0\n"
  "  li a6, 0\n"
  "  .rept " XSTR(HANDOVER_SITES) "\n"
  "  jal ra, handover_leaf\n"
  "  j 1f\n"
  "  addi a5, a5, 1000\n"
  "1:\n"
  "  addi a5, a5, 1\n"
  "  jal ra, handover_skip\n"
  "  addi a6, a6, 1000\n"
  "  addi a6, a6, 1\n"
  "  .endr\n"
  "  slli a4, a4, 16\n"
  "  slli a5, a5, 32\n"
  "  slli a6, a6, 48\n"
  "  add a0, a3, a4\n"
  "  add a0, a0, a5\n"
  "  add a0, a0, a6\n"
  "  ld ra, 0(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n");

// Every site runs its leaf and skip function once and skips both dropped adds
#define HANDOVER_EXPECTED \
  ((uint64_t)HANDOVER_SITES * (1 + (1ull << 16) + (1ull << 32) + (1ull << 48)))

#endif
