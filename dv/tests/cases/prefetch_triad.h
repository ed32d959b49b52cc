// A dense native stream, c[i] = a[i] + b[i] over doublewords, from 150-cycle
// memory (design review row 25). Its bundles put a load or a store into E2
// of both pipes nearly every cycle, and a miss holds them there, so the tag
// checks have to use the cycles the specification allows while W waits on a
// refill. The counters must grow with the loop: a run four times as long
// issues and uses more prefetches. The reference checks every commit point.
// With TRIAD_RUNAHEAD the misses start native runahead episodes.
#ifndef PREFETCH_TRIAD_H
#define PREFETCH_TRIAD_H

#define PF_DATA_PAGES 8
#include "prefetch_native.h"

#define OUTPUT_BASE 0x81000000ul
#define SHORT_COUNT 256
#define LONG_COUNT  1024

// a0 a, a1 b, a2 c, a3 count
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl xlate_pf_triad\n"
  "xlate_pf_triad:\n"
  "  ld t2, 0(a0)\n"
  "  ld t3, 0(a1)\n"
  "  add t2, t2, t3\n"
  "  sd t2, 0(a2)\n"
  "  addi a0, a0, 8\n"
  "  addi a1, a1, 8\n"
  "  addi a2, a2, 8\n"
  "  addi a3, a3, -1\n"
  "  bnez a3, xlate_pf_triad\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static void triad(uint64_t a, uint64_t b, uint64_t c, uint64_t count)
{
  register uint64_t a0 asm("a0") = a;
  register uint64_t a1 asm("a1") = b;
  register uint64_t a2 asm("a2") = c;
  register uint64_t a3 asm("a3") = count;
  asm volatile("call xlate_pf_triad" : "+r"(a0), "+r"(a1), "+r"(a2), "+r"(a3) : : "ra", "t2", "t3",
               "memory");
}

int main(void)
{
  struct prefetch_expect expect = {PREFETCH_ANY, 0, 0, 0, 1};
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum = 0;

  native_setup();
#if TRIAD_RUNAHEAD
  native_setup_runahead();
  PREFETCH_CLEAR_TEMPORARIES();
#endif
  for (int i = 0; i < 4; i++) {
    triad(PF_WARM_BASE + 4096ul * i, PF_WARM_BASE + 0x10000ul + 4096ul * i,
          PF_WARM_BASE + 0x20000ul + 4096ul * i, 1);
    for (volatile int wait = 0; wait < 200; wait++) {
    }
  }

  prefetch_on(PREFETCH_CONTROL(15, 4));
  triad(data, data + 4 * 4096, OUTPUT_BASE, SHORT_COUNT);
  prefetch_check(&expect, 10);

  prefetch_on(PREFETCH_CONTROL(15, 4));
  triad(data + SHORT_COUNT * 8, data + 4 * 4096 + SHORT_COUNT * 8, OUTPUT_BASE + 0x10000, LONG_COUNT);
  prefetch_check(&expect, 20);
  prefetch_grew(30);
  native_off();

  for (int i = 0; i < SHORT_COUNT; i++) {
    sum += ((volatile uint64_t *)OUTPUT_BASE)[i];
  }
  for (int i = 0; i < LONG_COUNT; i++) {
    sum += ((volatile uint64_t *)(OUTPUT_BASE + 0x10000))[i];
  }
  printf_lite("%s: sum %lx\n", TRIAD_NAME, sum);
  return 0;
}

#endif
