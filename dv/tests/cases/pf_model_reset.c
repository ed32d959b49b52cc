// Strided copies with the prefetcher on, many prefetches in flight and dirty
// lines on their way out, safe to restart from reset. The bench pulses reset
// in the middle of the traffic; the program then starts again and must find
// the prefetcher off with its reset values and every counter at zero.
#include "pf_model.h"

#define WORDS (4 * 1024)
#define STRIDE_WORDS 8

// Outside the image, so start-up code spends no time clearing it
#define AREA_BASE 0x81d00000ul
#define area ((uint64_t (*)[WORDS])AREA_BASE)

int main(void)
{
  expect_equal("dbtprefetch after reset", lod_csr_read(LOD_CSR_DBTPREFETCH), LOD_DBTPREFETCH_RESET, 2);
  expect_equal("dbtpfissued after reset", prefetch_issued(), 0, 3);
  expect_equal("dbtpfdropped after reset", prefetch_dropped(), 0, 4);
  expect_equal("dbtpfused after reset", prefetch_used(), 0, 5);

  prefetch_on(6, 4);
  for (int i = 0; i < WORDS; i++) {
    area[0][i] = (uint64_t)i * 0x9e3779b97f4a7c15ull;
  }
  for (int round = 0; round < 3; round++) {
    int from = round & 1;
    for (int i = 0; i < WORDS; i += STRIDE_WORDS) {
      area[!from][i] = area[from][i] + 1;
    }
  }
  uint64_t sum = 0;
  for (int i = 0; i < WORDS; i += STRIDE_WORDS) {
    sum += area[1][i];
  }
  uint64_t expected = 0;
  for (int i = 0; i < WORDS; i += STRIDE_WORDS) {
    expected += (uint64_t)i * 0x9e3779b97f4a7c15ull + 3;
  }
  expect_equal("sum", sum, expected, 6);
  check(prefetch_issued() > 0, 7);
  prefetch_off();
  printf_lite("pf_model_reset: sum %lx, %lu issued\n", sum, prefetch_issued());
  return first_failure;
}
