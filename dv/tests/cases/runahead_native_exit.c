// Runahead exit in native mode (design-review rows 7 and 18). In the first
// routine a region read-modify-writes a counter, so its gated store lies
// before the load that misses and starts runahead; the exit must discard
// that store, or the replay reads the counter already incremented. In the
// second routine runahead runs a store and a load beside it, then two loads
// in one bundle, one of them reading the stored word from the runahead store
// cache. The reference simulator checks every commit point.
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

// The translated routines have a code page of their own, which the
// translated-page bitmap marks, so no guest store of the program writes it
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl ra_counter\n"
  "ra_counter:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_counter_region\n"
  "ra_counter_region:\n"
  "  ld t0, 0(a2)\n"
  "  addi t0, t0, 1\n"
  "  sd t0, 0(a2)\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t0, t1\n"
  "  ret\n"
  "  .globl ra_bundles\n"
  "ra_bundles:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_bundles_region\n"
  "ra_bundles_region:\n"
  "  ld t0, 0(a0)\n"
  "  sd a4, 24(a1)\n"
  "  ld t1, 32(a1)\n"
  "  ld t2, 24(a1)\n"
  "  ld t3, 40(a1)\n"
  "  add a3, t0, t1\n"
  "  add a3, a3, t2\n"
  "  add a3, a3, t3\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

#define LINES 16
#define LINE_BASE 0x81000000ul

static uint64_t counter;
static uint64_t table[8] = {1, 2, 3, 4, 5, 6, 7, 8};
static uint64_t results[2 * LINES];

#define CALL(name, line, a1v, count, out)                                       \
  do {                                                                         \
    register uint64_t a0_ asm("a0") = (line);                                  \
    register uint64_t a1_ asm("a1") = (a1v);                                   \
    register uint64_t a2_ asm("a2") = (uint64_t)&counter;                      \
    register uint64_t a3_ asm("a3");                                           \
    register uint64_t a4_ asm("a4") = (count);                                 \
    asm volatile ("call " #name                                                \
                  : "+r"(a0_), "+r"(a1_), "+r"(a2_), "=r"(a3_), "+r"(a4_)     \
                  :                                                            \
                  : "ra", "t0", "t1", "t2", "t3", "memory");                   \
    (out) = a3_ + a4_;                                                         \
  } while (0)

int main(void)
{
  native_setup();
  native_setup_runahead(8);
  for (uint64_t i = 0; i < LINES; i++) {
    CALL(ra_counter, LINE_BASE + 4096 * i, 0, i, results[i]);
  }
  for (uint64_t i = 0; i < LINES; i++) {
    CALL(ra_bundles, LINE_BASE + 4096 * i + 1024, (uint64_t)table, i, results[LINES + i]);
  }
  native_off();
  uint64_t sum = 0;
  for (int i = 0; i < 2 * LINES; i++) {
    sum = sum * 31 + results[i];
  }
  printf_lite("runahead_native_exit: counter %lu sum %lx\n", counter, sum);
  check(counter == LINES, 2);
  return 0;
}
