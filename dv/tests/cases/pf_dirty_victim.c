// Prefetch fills whose victims are dirty. Every way of every set that the
// stream's page uses is first filled with a dirty line, so each fill, prefetch
// or demand, writes a line back. The dirty lines are read back afterwards,
// and the reference checks every value; the store scoreboard checks every
// line written back.
#include "prefetch_stream.h"

#define DIRTY_BASE 0x81000000ul
#define WAY_BYTES  0x4000ul
#define LINES      64

int main(void)
{
  struct prefetch_expect expect;
  uint64_t dirty = DIRTY_BASE + ((uint64_t)pf_data & (WAY_BYTES - 1));
  uint64_t sum;

  // Eight lines per set, so the four ways end up dirty whatever the victim order
  for (int way = 0; way < 8; way++) {
    for (int line = 0; line < LINES; line++) {
      *(volatile uint64_t *)(dirty + way * WAY_BYTES + line * 64) = (uint64_t)(way << 8 | line);
    }
  }

  prefetch_expect_stream(&expect, (uint64_t)pf_data, 64, LINES, 4);
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_DEFAULT);
  sum = pf_stream((uint64_t)pf_data, LINES, 64);
  prefetch_check(&expect, 10);

  for (int way = 0; way < 8; way++) {
    sum += pf_stream(dirty + way * WAY_BYTES, LINES, 64);
  }
  printf_lite("pf_dirty_victim: sum %lx\n", sum);
  return 0;
}
