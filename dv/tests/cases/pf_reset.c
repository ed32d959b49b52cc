// Reset of the core and the memory in the middle of prefetches. Every start
// of the program, the one after the mid-run reset included, must find the
// prefetcher's control register and counters at their reset values; the
// stream then runs again from the beginning and its sum is checked.
#define PF_DATA_PAGES 8
#include "prefetch_stream.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  uint64_t expected = pf_data_sum(0, LINES, 8);
  uint64_t sum;

  check(lod_csr_read(LOD_CSR_DBTPREFETCH) == LOD_DBTPREFETCH_RESET, 2);
  check(lod_csr_read(LOD_CSR_DBTPFISSUED) == 0 && lod_csr_read(LOD_CSR_DBTPFDROPPED) == 0
        && lod_csr_read(LOD_CSR_DBTPFUSED) == 0, 3);
  lod_csr_write(LOD_CSR_DBTPREFETCH, PREFETCH_DEFAULT);
  sum = pf_stream((uint64_t)pf_data, LINES, 64);
  check(sum == expected, 4);
  printf_lite("pf_reset: sum %lx\n", sum);
  return 0;
}
