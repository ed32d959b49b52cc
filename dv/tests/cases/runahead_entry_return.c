// Miss timer swept one cycle at a time across the return of the trigger line
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

#define TIMER_FIRST 110
#define TIMER_LAST 190
#define ROUNDS (TIMER_LAST - TIMER_FIRST + 1)
#define WARM_BASE 0x81800000ul

// a0 held line, a1 line loaded after it, a3 result, a4 count
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_return\n"
  "ra_return:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_return_region\n"
  "ra_return_region:\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t1, a4\n"
  "  ld t2, 0(a1)\n"
  "  add a3, a3, t2\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

// Two lines a round
#define LINE_VALUE(i) (0x3300ul + 3 * (i)), 0, 0, 0, 0, 0, 0, 0
#define LINES_4(i) LINE_VALUE(i), LINE_VALUE(i + 1), LINE_VALUE(i + 2), LINE_VALUE(i + 3)
#define LINES_16(i) LINES_4(i), LINES_4(i + 4), LINES_4(i + 8), LINES_4(i + 12)
#define LINES_64(i) LINES_16(i), LINES_16(i + 16), LINES_16(i + 32), LINES_16(i + 48)

static const uint64_t lines[2 * 96 * 8] __attribute__((aligned(4096))) = {
  LINES_64(0), LINES_64(64), LINES_64(128)
};

// Zero from a device read, which runahead never makes, so an episode of an
// earlier call cannot send the line ahead of its own call
static uint64_t fresh(uint64_t address)
{
  return address + dev_read(DEV_SCRATCH);
}

static uint64_t return_call(uint64_t held, uint64_t after, uint64_t count)
{
  register uint64_t a0 asm("a0") = fresh(held);
  register uint64_t a1 asm("a1") = fresh(after);
  register uint64_t a3 asm("a3");
  register uint64_t a4 asm("a4") = count;
  asm volatile ("call ra_return" : "+r"(a0), "+r"(a1), "=r"(a3), "+r"(a4) : : "ra", "t1", "t2", "memory");
  return a3;
}

int main(void)
{
  native_setup();
  native_setup_runahead(8);

  // The first call runs in guest mode and installs the lookup entry
  for (uint64_t i = 0; i < 4; i++) {
    check(return_call(WARM_BASE + 4096 * i, WARM_BASE + 4096 * i + 2048, i) == i + 1, 2);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }

  for (uint64_t round = 0; round < ROUNDS; round++) {
    native_setup_runahead(TIMER_FIRST + round);
    uint64_t result = return_call((uint64_t)&lines[16 * round], (uint64_t)&lines[16 * round + 8], round);
    check(result == 0x3300ul + 6 * round + round + 1 + 0x3300ul + 6 * round + 3, 3);
  }
  native_off();
  return 0;
}
