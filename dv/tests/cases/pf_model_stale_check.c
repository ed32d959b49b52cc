// A prefetch request passes its tag check and waits at the MSHR limit while a
// store's write-allocate refill brings its line in and the drain dirties it.
// The request must be checked again and dropped; allocating it would install
// the line a second time over the stored data. The line of the waiting
// request is in the bench's L2, so its demand refill is fast, while the line
// of the issued prefetch comes from DRAM.
#include "pf_model.h"

#define STREAM_BASE 0x81850000ul
#define ROUNDS 4

int main(void)
{
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t stream = STREAM_BASE + round * PAGE_BYTES;
    uint64_t waiting = stream + 8 * LINE_BYTES;
    uint64_t value = 0x0badcafe00000000ul + round;

    // Line 8 into the bench's L2, then out of the D-cache by eight lines of its set
    prefetch_off();
    (void)load_word(waiting);
    warm(waiting + WAY_BYTES, WAY_BYTES, 8);
    warm(stream, LINE_BYTES, 5);

    // Lines 0 to 4 with one MSHR for prefetches: line 7 is issued and line 8 waits
    uint64_t issued = prefetch_issued();
    uint64_t dropped = prefetch_dropped();
    prefetch_on(4, 1);
    train(stream, LINE_BYTES, 5);
    store_word(waiting + 8 * round, value);
    asm volatile ("fence" ::: "memory");
    wait_cycles(1500);

    expect_equal("stored word", load_word(waiting + 8 * round), value, 10 + round);
    expect_equal("issued", prefetch_issued() - issued, 1, 20 + round);
    expect_equal("dropped", prefetch_dropped() - dropped, 1, 30 + round);
  }

  // Every stored word again, after the lines of the set have moved around
  prefetch_off();
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t waiting = STREAM_BASE + round * PAGE_BYTES + 8 * LINE_BYTES;
    warm(waiting + WAY_BYTES, WAY_BYTES, 8);
  }
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t waiting = STREAM_BASE + round * PAGE_BYTES + 8 * LINE_BYTES;
    expect_equal("stored word after eviction", load_word(waiting + 8 * round),
                 0x0badcafe00000000ul + round, 40 + round);
  }
  printf_lite("pf_model_stale_check: done\n");
  return first_failure;
}
