// Streams that run up to the end of a page and down to its start, and a byte
// stream whose step is not a line, with distances that point past the page.
// No request may leave the page of the load that made it, which the bench
// checks at the bus against the guard pages and the pages not yet reached.
#define PF_DATA_PAGES 3
#include "prefetch_stream.h"

static uint64_t run(uint64_t start, int64_t stride, uint64_t count, uint64_t distance, int bytes,
                    int code)
{
  struct prefetch_expect expect;
  uint64_t sum;

  prefetch_expect_stream(&expect, start, stride, count, distance);
  prefetch_on(PREFETCH_CONTROL(distance, 4));
  sum = bytes ? pf_stream_bytes(start, count, stride) : pf_stream(start, count, stride);
  prefetch_check(&expect, code);
  return sum;
}

int main(void)
{
  uint64_t base = (uint64_t)pf_data;
  uint64_t sum = 0;

  // Page 0 upwards to its last line, 15 strides ahead
  sum += run(base, 64, 64, 15, 0, 10);

  // Page 2 downwards to its first line, 15 strides ahead
  sum += run(base + 3 * 4096 - 64, -64, 64, 15, 0, 20);

  // Page 1 in bytes 65 apart, from offset 3 to the last byte that fits
  sum += run(base + 4096 + 3, 65, 63, 4, 1, 30);

  printf_lite("pf_page_end: sum %lx\n", sum);
  return 0;
}
