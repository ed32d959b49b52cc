// Loads that join a prefetch whose read ends in an error (design review row
// 22). The even lines are cached first, so with one stride of distance each
// even load, which hits, asks for the odd line after it some thirty cycles
// before that line's own load, which then finds the prefetch in flight and
// merges into it. The error is then the load's own: a precise load access fault at the
// load. The sum of the loads that did not fault is checked.
#include "prefetch_error.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum;

  error_trap_on();
  (void)pf_warm(data, LINES / 2, 128);
  prefetch_expect_stream(&expect, data, 64, LINES, 1);
  expect.used_equals_issued = 0;
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_CONTROL(1, 4));
  sum = pf_stream_slow(data, LINES, 64);
  prefetch_check(&expect, 10);
  check(sum == pf_data_sum_faulted(0, LINES, 8), 2);
  check(fault_count != 0, 3);
  error_trap_off();
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 5);
  printf_lite("pf_join_error: %lu loads faulted\n", fault_count);
  return 0;
}
