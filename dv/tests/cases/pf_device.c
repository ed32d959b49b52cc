// Strided loads over device memory with the prefetcher on. Device loads
// train, and every request they make is dropped, so no data refill may reach
// the device region and each device load is performed once.
#define PF_DATA_PAGES 1
#include "prefetch_stream.h"

#define LINE_LOADS 60
#define WORD_LOADS 32

static void device_run(uint64_t stride, uint64_t count, int code)
{
  struct prefetch_expect expect;
  uint64_t expected = 0;
  uint64_t sum;

  // Scratch words repeat every 256 bytes from offset 0x100 on
  for (uint64_t i = 0; i < count; i++) {
    expected += 0x1000 + ((i * stride / 8) & 31);
  }
  prefetch_expect_stream(&expect, DEV_SCRATCH, (int64_t)stride, count, 4);
  expect.dropped_at_least = expect.requests;
  expect.issued_at_most = 0;
  expect.used_at_least = 0;
  prefetch_on(PREFETCH_DEFAULT);
  sum = pf_stream(DEV_SCRATCH, count, (int64_t)stride);
  prefetch_check(&expect, code);
  check(sum == expected, code + 5);
}

int main(void)
{
  for (int i = 0; i < 32; i++) {
    dev_write(DEV_SCRATCH + 8 * i, 0x1000 + i);
  }

  // One load per line from offset 0x100 to 0xfc0, then every scratch word
  device_run(64, LINE_LOADS, 10);
  device_run(8, WORD_LOADS, 20);

  printf_lite("pf_device: %d device loads\n", LINE_LOADS + WORD_LOADS);
  return 0;
}
