// A loop round calls four untranslated routines and then a translated probe,
// and each call target and return site misses the lookup cache. The probe
// answers 1 in guest mode and 2 from its translation, and the program records
// the answer of every visit. The misses of a round come far faster than one
// bucket read, and a delay loop at the end of the round outlasts the reads,
// so the refill queue takes the first eight distinct misses of round 1 and
// the probe in round 2. The probe must run in guest mode at exactly its first
// GUEST_VISITS visits and natively afterwards.
//
// A visit counts when fetch looks the target up, also on a wrong path. Each
// delay loop is therefore followed by more straight-line code than the fetch
// queue holds, so that fetch running ahead of a mispredicted loop exit never
// reaches the calls.
#include "lib.h"
#include "native.h"
#include "lod_csr.h"

#define ROUNDS       6
#define GUEST_VISITS 2

void queue_rounds(uint64_t rounds, uint64_t *answers);
uint64_t queue_probe(void);

asm(".text\n"
    ".balign 64\n"
    ".globl queue_rounds\n"
    "queue_rounds:\n"
    "  addi sp, sp, -32\n"
    "  sd ra, 0(sp)\n"
    "  sd s0, 8(sp)\n"
    "  sd s1, 16(sp)\n"
    "  mv s0, a0\n"
    "  mv s1, a1\n"
    // Settle: the misses of the call and of this loop are refilled here
    "  li t0, 400\n"
    ".balign 32\n"
    "1:\n"
    "  addi t0, t0, -1\n"
    "  bnez t0, 1b\n"
    "  .rept 96\n"
    "  nop\n"
    "  .endr\n"
    ".balign 32\n"
    "2:\n"
    "  call queue_guest_a\n"
    "  call queue_guest_b\n"
    "  call queue_guest_c\n"
    "  call queue_guest_d\n"
    "  call queue_probe\n"
    "  sd a0, 0(s1)\n"
    "  addi s1, s1, 8\n"
    "  li t0, 400\n"
    ".balign 32\n"
    "3:\n"
    "  addi t0, t0, -1\n"
    "  bnez t0, 3b\n"
    "  .rept 96\n"
    "  nop\n"
    "  .endr\n"
    "  addi s0, s0, -1\n"
    "  bnez s0, 2b\n"
    "  ld ra, 0(sp)\n"
    "  ld s0, 8(sp)\n"
    "  ld s1, 16(sp)\n"
    "  addi sp, sp, 32\n"
    "  ret\n"
    ".balign 16\n"
    "queue_guest_a:\n"
    "  addi a2, a2, 1\n"
    "  ret\n"
    ".balign 16\n"
    "queue_guest_b:\n"
    "  addi a2, a2, 2\n"
    "  ret\n"
    ".balign 16\n"
    "queue_guest_c:\n"
    "  addi a2, a2, 3\n"
    "  ret\n"
    ".balign 16\n"
    "queue_guest_d:\n"
    "  addi a2, a2, 4\n"
    "  ret\n"
    ".balign 16\n"
    ".globl queue_probe\n"
    "queue_probe:\n"
    "  li a0, 1\n"
    "  ret\n");

static uint64_t answers[ROUNDS];

int main(void)
{
  // The first pass, with the lookup off, fills the I-cache and trains the
  // predictors, so that the misses of a measured round come close together
  queue_rounds(2, answers);
  check(answers[0] == 1 && answers[1] == 1, 2);

  native_setup();
  queue_rounds(ROUNDS, answers);
  native_off();

  for (int visit = 0; visit < ROUNDS; visit++) {
    check(answers[visit] == (visit < GUEST_VISITS ? 1u : 2u), 10 + visit);
  }
  return 0;
}
