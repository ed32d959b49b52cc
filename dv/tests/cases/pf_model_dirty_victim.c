// Prefetches against dirty victims: a prefetch fill that evicts a dirty line,
// with that line loaded back at once, and a prefetch of a line whose own
// writeback has not had its write response yet. Four ways per set; lines
// WAY_BYTES apart share a set.
#include "pf_model.h"

#define VICTIM_BASE 0x81900000ul
#define EVICTED_BASE 0x81a00000ul
#define ROUNDS 8

static uint64_t victim_value(int round, int way)
{
  return 0x71c7000000000000ul + ((uint64_t)round << 16) + way;
}

int main(void)
{
  // A: four dirty lines fill the set of line 7; a prefetch of line 7 of the
  // next page of that set evicts one, and all four are loaded back right away
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t page = VICTIM_BASE + round * 8 * WAY_BYTES;
    uint64_t set_line = page + 7 * LINE_BYTES;
    uint64_t stream = page + 4 * WAY_BYTES;
    prefetch_off();
    for (int way = 0; way < 4; way++) {
      store_word(set_line + way * WAY_BYTES + 8 * (round % 8), victim_value(round, way));
    }
    warm(stream, LINE_BYTES, 4);
    asm volatile ("fence" ::: "memory");
    prefetch_on(4, 4);
    train(stream, LINE_BYTES, 4);
    wait_cycles(100 + 40 * round);
    for (int way = 0; way < 4; way++) {
      expect_equal("dirty line after a prefetch fill",
                   load_word(set_line + way * WAY_BYTES + 8 * (round % 8)),
                   victim_value(round, way), 10 + round * 4 + way);
    }
  }

  // B: line 7 is stored to and then evicted dirty by a burst of eight
  // independent loads of its set; right after, a stream in its page asks for
  // it while the writeback is still out
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t page = EVICTED_BASE + round * 16 * WAY_BYTES;
    uint64_t line = page + 7 * LINE_BYTES;
    uint64_t value = 0xe71c000000000000ul + round;
    uint64_t way = line + WAY_BYTES;
    prefetch_off();
    warm(page, LINE_BYTES, 4);
    store_word(line + 8 * (round % 8), value);
    asm volatile ("fence" ::: "memory");
    prefetch_on(4, 4);
    asm volatile (
      "  ld t0, 0(%[a])\n"
      "  ld t1, 0(%[b])\n"
      "  ld t2, 0(%[c])\n"
      "  ld t3, 0(%[d])\n"
      "  ld t4, 0(%[e])\n"
      "  ld t5, 0(%[f])\n"
      "  ld t6, 0(%[g])\n"
      "  ld t0, 0(%[h])\n"
      :
      : [a] "r"(way), [b] "r"(way + WAY_BYTES), [c] "r"(way + 2 * WAY_BYTES),
        [d] "r"(way + 3 * WAY_BYTES), [e] "r"(way + 4 * WAY_BYTES), [f] "r"(way + 5 * WAY_BYTES),
        [g] "r"(way + 6 * WAY_BYTES), [h] "r"(way + 7 * WAY_BYTES)
      : "t0", "t1", "t2", "t3", "t4", "t5", "t6", "memory");
    train(page, LINE_BYTES, 4);
    wait_cycles(20 * round);
    expect_equal("evicted line prefetched back", load_word(line + 8 * (round % 8)), value, 50 + round);
  }

  printf_lite("pf_model_dirty_victim: done\n");
  return first_failure;
}
