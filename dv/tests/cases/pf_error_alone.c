// Prefetches whose reads end in an error with no load waiting on them: they
// raise nothing and install nothing, and each later load gets its own answer.
// In the data pages only the first read of a line fails, so a load finds the
// data there unless it sent or joined that first read itself, in which case
// it faults precisely (fifteen strides ahead, that is the lines at the start
// of each page, which no request reaches). In the persistent range every
// read fails, so every load faults.
#include "prefetch_error.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum;

  error_trap_on();
  prefetch_expect_stream(&expect, data, 64, LINES, 15);
  expect.used_equals_issued = 0;
  prefetch_on(PREFETCH_CONTROL(15, 4));
  sum = pf_stream(data, LINES, 64);
  prefetch_check(&expect, 10);
  check(sum == pf_data_sum_faulted(0, LINES, 8), 2);

  prefetch_expect_stream(&expect, PERSISTENT_BASE, 64, PERSISTENT_BYTES / 64, 15);
  expect.used_equals_issued = 0;
  prefetch_on(PREFETCH_CONTROL(15, 4));
  (void)pf_stream(PERSISTENT_BASE, PERSISTENT_BYTES / 64, 64);
  prefetch_check(&expect, 20);
  check(faults_in(PERSISTENT_BASE, PERSISTENT_BYTES) == PERSISTENT_BYTES / 64, 4);

  error_trap_off();
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 5);
  printf_lite("pf_error_alone: %lu faults in the data pages, %lu in the persistent range\n",
              faults_in(data, LINES * 64), faults_in(PERSISTENT_BASE, PERSISTENT_BYTES));
  return 0;
}
