// The prefetcher and runahead together in guest mode: a stream over lines
// that miss, with a short miss timer and a 150-cycle memory, checked against
// the reference
#include "prefetch_stream.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  struct prefetch_expect expect = {PREFETCH_ANY, 0, 0, 0, 1};
  uint64_t sum;

  prefetch_on(PREFETCH_DEFAULT);
  native_setup_runahead();
  PREFETCH_CLEAR_TEMPORARIES();
  sum = pf_stream((uint64_t)pf_data, LINES, 64);
  prefetch_check(&expect, 10);
  printf_lite("pf_runahead_guest: sum %lx\n", sum);
  return 0;
}
