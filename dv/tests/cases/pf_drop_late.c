// Requests dropped after they have waited: at the prefetcher's turning off
// (cleared), and at their allocation by a translation cache range written
// while they waited (range, checked again at allocation). MSHRLIMIT 0 holds
// the requests of a stream over half a page in the queue. In the second part
// the range then covers the page and MSHRLIMIT goes to 4, so the waiting
// requests meet the range when they allocate; none may be read on the bus.
#define PF_DATA_PAGES 2
#include "prefetch_stream.h"

#define LOADS 32

// The half of page 1 that the stream never reaches, for the bench
asm("  .globl pf_late_low\n  .set pf_late_low, pf_data + 4096 + 32 * 64\n"
    "  .globl pf_late_high\n  .set pf_late_high, pf_data + 2 * 4096 - 1\n");

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;

  // Cleared: the requests for the lines past the stream still wait when the
  // prefetcher is turned off
  prefetch_expect_stream(&expect, data, 64, LOADS, 4);
  expect.issued_at_most = 0;
  expect.dropped_at_least = expect.requests;
  prefetch_on(PREFETCH_CONTROL(4, 0));
  (void)pf_stream(data, LOADS, 64);
  prefetch_check(&expect, 10);

  // Range at allocation: the same on page 1, then the range over page 1 and
  // MSHRs allowed while the requests wait
  prefetch_expect_stream(&expect, data + 4096, 64, LOADS, 4);
  expect.issued_at_most = 0;
  expect.dropped_at_least = expect.requests;
  prefetch_on(PREFETCH_CONTROL(4, 0));
  (void)pf_stream(data + 4096, LOADS, 64);
  lod_csr_write(LOD_CSR_DBTTCBASE, data + 4096);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0xfffffff000ull);
  lod_csr_write(LOD_CSR_DBTPREFETCH, PREFETCH_CONTROL(4, 4));
  for (volatile int wait = 0; wait < 100; wait++) {
  }
  prefetch_check(&expect, 20);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0);

  printf_lite("pf_drop_late: done\n");
  return 0;
}
