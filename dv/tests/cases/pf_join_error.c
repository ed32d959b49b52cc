// Loads that join a prefetch whose read ends in an error (design review row
// 22). With one stride of distance and a slow memory, each load finds the
// prefetch of its line in flight and merges into it, so the error is the
// load's own: a precise load access fault at the load, after which the retry
// reads the line again and gets the data.
#include "prefetch_error.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;
  uint64_t expected = pf_data_sum(0, LINES, 8);
  uint64_t sum;

  enable_bus_error_interrupt();
  prefetch_expect_stream(&expect, data, 64, LINES, 1);
  expect.used_equals_issued = 0;
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_CONTROL(1, 4));
  sum = pf_stream(data, LINES, 64);
  prefetch_check(&expect, 10);
  check(sum == expected, 2);
  check(retried != 0, 3);
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0 && bad_traps == 0, 5);
  printf_lite("pf_join_error: %lu loads faulted and were retried\n", retried);
  return 0;
}
