// The MSHR limit and the three-free rule. With a limit of 0 no request
// allocates, and the waiting ones are dropped when the prefetcher is turned
// off. With no limit, prefetches still leave two data MSHRs free, so a bundle
// of two missing loads right behind a burst of prefetches is served at once.
#include "pf_model.h"

#define STREAM_BASE 0x81b00000ul
#define PAIR_BASE 0x81c00000ul
#define MEMORY_LATENCY 400
#define ROUNDS 6

int main(void)
{
  // Limit 0: eight loads make five requests and none is issued
  warm(STREAM_BASE, LINE_BYTES, 8);
  uint64_t issued = prefetch_issued();
  uint64_t dropped = prefetch_dropped();
  prefetch_on(8, 0);
  train(STREAM_BASE, LINE_BYTES, 8);
  wait_cycles(2 * MEMORY_LATENCY);
  expect_equal("issued at limit 0", prefetch_issued() - issued, 0, 10);
  prefetch_off();
  expect_equal("counted after the clear", prefetch_issued() + prefetch_dropped() - issued - dropped, 5, 11);

  // No limit: eleven requests for lines 18 to 28, then two missing loads in one bundle
  uint64_t worst = 0;
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t stream = STREAM_BASE + (round + 1) * PAGE_BYTES;
    uint64_t first = PAIR_BASE + round * 2 * PAGE_BYTES;
    uint64_t second = first + PAGE_BYTES + LINE_BYTES;
    uint64_t a, b, start, end;
    warm(stream, LINE_BYTES, 14);
    prefetch_on(15, 15);
    train(stream, LINE_BYTES, 14);
    wait_cycles(round * 4);
    asm volatile (
      "  rdcycle %[start]\n"
      "  ld %[a], 0(%[first])\n"
      "  ld %[b], 0(%[second])\n"
      "  add %[a], %[a], %[b]\n"
      "  rdcycle %[end]\n"
      : [start] "=&r"(start), [end] "=&r"(end), [a] "=&r"(a), [b] "=&r"(b)
      : [first] "r"(first), [second] "r"(second)
      : "memory");
    if (end - start > worst) {
      worst = end - start;
    }
    prefetch_off();
    wait_cycles(2 * MEMORY_LATENCY);
  }
  printf_lite("pf_model_cap: slowest pair %lu cycles\n", worst);
  check(worst < MEMORY_LATENCY + MEMORY_LATENCY / 2, 20);
  return first_failure;
}
