// Loads of a native loop that join a prefetch whose read ends in an error
// (design review row 22): the error is the load's own, so the region rolls
// back, and the replay in guest mode reads the line again and gets the data,
// which the reference checks at every commit point.
#include "prefetch_native.h"

#define LINES (PF_DATA_PAGES * 64)

int main(void)
{
  uint64_t sum;

  native_setup();
  pf_native_warm();
  prefetch_on(PREFETCH_CONTROL(1, 4));
  sum = pf_native_stream((uint64_t)pf_data, LINES, 64);
  prefetch_check(0, 10);
  native_off();
  printf_lite("pf_join_error_native: sum %lx\n", sum);
  return 0;
}
