// Runahead loads that join a prefetch whose read ends in an error (design
// review row 22): they return invalid like any runahead miss, the episode
// ends when its own miss returns, and the loads after it fault precisely or
// find the data, by the same rule as in pf_join_error.
#include "prefetch_error.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum;

  error_trap_on();
  lod_csr_write(LOD_CSR_DBTMISSTIMER, 16);
  lod_csr_set(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  prefetch_on(PREFETCH_CONTROL(4, 4));
  sum = pf_stream(data, LINES, 64);
  prefetch_check(0, 10);
  lod_csr_clear(LOD_CSR_DBTCTRL, LOD_DBTCTRL_RUNAHEAD);
  check(sum == pf_data_sum_faulted(0, LINES, 8), 2);
  error_trap_off();
  check(lod_csr_read(LOD_CSR_DBTSTATUS) == 0, 5);
  printf_lite("pf_join_error_runahead: %lu loads faulted\n", fault_count);
  return 0;
}
