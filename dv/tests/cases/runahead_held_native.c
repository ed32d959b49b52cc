// Runahead entered from a native bundle that holds in E4 or E5 on its own
// missing load. Each routine is called on fresh lines over a sweep of the
// miss timer, so that entry meets every point of the refill, the return of
// the trigger in the entry cycle included. The reference simulator checks
// every commit point.
#include "lib.h"
#include "native.h"
#include "native_runahead.h"

// The translated routines have a code page of their own
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  // A gated store lies before the held bundle, whose ALU reads its load
  "  .globl ra_held_counter\n"
  "ra_held_counter:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_held_counter_region\n"
  "ra_held_counter_region:\n"
  "  ld t0, 0(a2)\n"
  "  addi t0, t0, 1\n"
  "  sd t0, 0(a2)\n"
  "  ld t1, 0(a0)\n"
  "  add a3, t0, t1\n"
  "  ret\n"
  // Two misses in one bundle, the ALU reading the second
  "  .globl ra_held_pair\n"
  "ra_held_pair:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_held_pair_region\n"
  "ra_held_pair_region:\n"
  "  ld t0, 0(a0)\n"
  "  ld t1, 1536(a0)\n"
  "  add a3, a4, t1\n"
  "  add a3, a3, t0\n"
  "  ret\n"
  // Store data from the load of its own bundle, then a load of that word
  "  .globl ra_held_copy\n"
  "ra_held_copy:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_held_copy_region\n"
  "ra_held_copy_region:\n"
  "  ld t0, 0(a0)\n"
  "  sd t0, 0(a1)\n"
  "  ld t2, 0(a1)\n"
  "  add a3, t2, a4\n"
  "  ret\n"
  // An FP add reading the FP load of its own bundle
  "  .globl ra_held_fp\n"
  "ra_held_fp:\n"
  "  addi a4, a4, 1\n"
  "  .globl ra_held_fp_region\n"
  "ra_held_fp_region:\n"
  "  fld ft1, 0(a0)\n"
  "  fadd.d ft2, ft1, ft1\n"
  "  fmv.x.d a3, ft2\n"
  "  add a3, a3, a4\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

#define LINE_BASE 0x81000000ul
#define TIMER_LOW 120
#define TIMER_HIGH 176

static uint64_t counter;
static uint64_t slot[2];
static uint64_t sum;

#define CALL(name, line, count)                                                \
  do {                                                                         \
    register uint64_t a0_ asm("a0") = (line);                                  \
    register uint64_t a1_ asm("a1") = (uint64_t)slot;                          \
    register uint64_t a2_ asm("a2") = (uint64_t)&counter;                      \
    register uint64_t a3_ asm("a3");                                           \
    register uint64_t a4_ asm("a4") = (count);                                 \
    asm volatile ("call " #name                                                \
                  : "+r"(a0_), "+r"(a1_), "+r"(a2_), "=r"(a3_), "+r"(a4_)     \
                  :                                                            \
                  : "ra", "t0", "t1", "t2", "ft1", "ft2", "memory");           \
    sum = sum * 31 + a3_ + a4_;                                                \
  } while (0)

int main(void)
{
  native_setup();
  uint64_t line = LINE_BASE;
  uint64_t calls = 0;
  for (uint64_t timer = TIMER_LOW; timer <= TIMER_HIGH; timer++) {
    native_setup_runahead(timer);
    CALL(ra_held_counter, line, calls);
    CALL(ra_held_pair, line + 1024, calls);
    CALL(ra_held_copy, line + 3072, calls);
    line += 4096;
    CALL(ra_held_fp, line, calls);
    line += 4096;
    calls++;
  }
  native_off();
  printf_lite("runahead_held_native: counter %lu sum %lx\n", counter, sum);
  check(counter == calls, 2);
  return 0;
}
