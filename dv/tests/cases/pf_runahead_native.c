// The prefetcher and runahead together in native mode: the stream translated
// into a native loop with a commit point each iteration, checked against the
// reference at every commit point
#include "prefetch_native.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  struct prefetch_expect expect = {PREFETCH_ANY, 0, 0, 0, 1};
  uint64_t sum;

  native_setup();
  native_setup_runahead();
  PREFETCH_CLEAR_TEMPORARIES();
  pf_native_warm();
  prefetch_on(PREFETCH_DEFAULT);
  sum = pf_native_stream((uint64_t)pf_data, LINES, 64);
  prefetch_check(&expect, 10);
  native_off();
  printf_lite("pf_runahead_native: sum %lx\n", sum);
  return 0;
}
