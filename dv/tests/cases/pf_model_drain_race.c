// A prefetch refill races committed stores to its line: the stores drain into
// the prefetched line after its fill, or merge into the prefetch's MSHR when
// they miss while it is on its way. The delay between the request and the
// stores is swept across the refill latency.
#include "pf_model.h"

#define STREAM_BASE 0x81860000ul
#define ROUNDS 24
#define DELAY_STEP 12

int main(void)
{
  uint64_t used = prefetch_used();
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t stream = STREAM_BASE + round * PAGE_BYTES;
    uint64_t target = stream + 7 * LINE_BYTES;
    uint64_t first = target + 8 * (round % 8);
    uint64_t second = target + 8 * ((round + 3) % 8);
    uint64_t value = 0xd1a1000000000000ul + ((uint64_t)round << 8);

    prefetch_off();
    warm(stream, LINE_BYTES, 4);
    prefetch_on(4, 4);
    train(stream, LINE_BYTES, 4);
    wait_cycles(round * DELAY_STEP);
    store_word(first, value + 1);
    store_word(second, value + 2);
    expect_equal("first store", load_word(first), value + 1, 100 + round);
    expect_equal("second store", load_word(second), value + 2, 200 + round);
  }

  // Again once every store has drained and the lines have settled
  prefetch_off();
  asm volatile ("fence" ::: "memory");
  wait_cycles(2000);
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t target = STREAM_BASE + round * PAGE_BYTES + 7 * LINE_BYTES;
    uint64_t value = 0xd1a1000000000000ul + ((uint64_t)round << 8);
    expect_equal("first store later", load_word(target + 8 * (round % 8)), value + 1, 300 + round);
    expect_equal("second store later", load_word(target + 8 * ((round + 3) % 8)), value + 2, 400 + round);
  }
  printf_lite("pf_model_drain_race: %lu prefetched lines used\n", prefetch_used() - used);
  return first_failure;
}
