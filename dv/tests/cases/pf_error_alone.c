// Prefetches whose reads end in an error with no load waiting on them: they
// raise nothing and install nothing, and each later load gets its own answer.
// In the data pages only the first read of a line fails, so a load finds the
// data there unless it sent or joined that first read itself, in which case
// it faults precisely and is retried. In the persistent range every read
// fails, so every load faults.
#include "prefetch_error.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;
  uint64_t expected = pf_data_sum(0, LINES, 8);
  uint64_t sum;

  enable_bus_error_interrupt();

  // Fifteen strides ahead with a short memory, so most prefetches end long
  // before their load arrives
  prefetch_expect_stream(&expect, data, 64, LINES, 15);
  expect.used_equals_issued = 0;
  prefetch_on(PREFETCH_CONTROL(15, 4));
  sum = pf_stream(data, LINES, 64);
  prefetch_check(&expect, 10);
  check(sum == expected, 2);
  check(retried != 0, 3);

  prefetch_expect_stream(&expect, PERSISTENT_BASE, 64, PERSISTENT_BYTES / 64, 15);
  expect.used_equals_issued = 0;
  prefetch_on(PREFETCH_CONTROL(15, 4));
  (void)pf_stream(PERSISTENT_BASE, PERSISTENT_BYTES / 64, 64);
  prefetch_check(&expect, 20);
  check(skipped == PERSISTENT_BYTES / 64, 4);

  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0 && bad_traps == 0, 5);
  printf_lite("pf_error_alone: %lu loads retried, %lu faulted in the persistent range\n", retried,
              skipped);
  return 0;
}
