// Alias checks cost no cycle: the same native loop, one bundle a iteration
// with a load in LS0 and a store in LS1 that do not overlap, runs as plain
// accesses and as a protected load and a checking store. The cycles of the
// two must be equal.
#include "lib.h"
#include "native.h"

#define ITERATIONS 16
#define CALLS 6

#define GUEST_LOOP(name)              \
  "  .globl " #name "\n"             \
  #name ":\n"                         \
  "1:\n"                              \
  "  ld t0, 0(a0)\n"                  \
  "  sd t1, 8(a0)\n"                  \
  "  addi a2, a2, -1\n"               \
  "  bnez a2, 1b\n"                   \
  "  ret\n"

// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .balign 64\n"
  GUEST_LOOP(loop_plain)
  GUEST_LOOP(loop_checked)
  "  .balign 4096\n"
  "  .text\n");

static uint64_t buffer[4] = {11, 22, 33, 44};

#define TIMED(name)                                                            \
  ({                                                                           \
    register uint64_t a0_ asm("a0") = (uint64_t)buffer;                        \
    register uint64_t a2_ asm("a2") = ITERATIONS;                              \
    register uint64_t t1_ asm("t1") = 0x77;                                    \
    uint64_t start_, end_;                                                     \
    asm volatile ("rdcycle %[s]\n"                                             \
                  "call " #name "\n"                                           \
                  "rdcycle %[e]\n"                                             \
                  : [s] "=&r"(start_), [e] "=&r"(end_), "+r"(a0_), "+r"(a2_)   \
                  : "r"(t1_)                                                   \
                  : "ra", "t0", "memory");                                     \
    end_ - start_;                                                             \
  })

int main(void)
{
  uint64_t plain = ~0ul;
  uint64_t checked = ~0ul;
  native_setup();
  for (int i = 0; i < CALLS; i++) {
    uint64_t a = TIMED(loop_plain);
    uint64_t b = TIMED(loop_checked);
    plain = a < plain ? a : plain;
    checked = b < checked ? b : checked;
  }
  native_off();
  printf_lite("alias_throughput: %lu cycles plain, %lu with alias checks\n", plain, checked);
  check(buffer[1] == 0x77, 2);
  check(checked <= plain, 3);
  // The loop must have run natively: a guest run takes at least two cycles
  // a iteration
  check(plain < 2 * ITERATIONS, 4);
  return 0;
}
