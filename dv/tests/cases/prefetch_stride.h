// A strided load loop checked against the reference, with the prefetcher's
// counters checked against the training rule. The including file sets
// STRIDE, COUNT, START (the first load's offset in the data pages) and
// USED_AT_LEAST.
#ifndef PREFETCH_STRIDE_H
#define PREFETCH_STRIDE_H

#include "prefetch_stream.h"

int main(void)
{
  struct prefetch_expect expect;
  uint64_t start = (uint64_t)pf_data + START;
  uint64_t sum;

  prefetch_expect_stream(&expect, start, STRIDE, COUNT, 4);
  expect.used_at_least = USED_AT_LEAST;
  prefetch_on(PREFETCH_DEFAULT);
  sum = pf_stream(start, COUNT, STRIDE);
  prefetch_check(&expect, 10);
  printf_lite("pf_stride: %d loads %d bytes apart, %lu requests, sum %lx\n", COUNT, STRIDE,
              expect.requests, sum);
  return 0;
}

#endif
