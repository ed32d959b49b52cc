// Stores race the prefetches of their lines. Each iteration loads its line,
// stores into the line four on, whose request the load has just made, and
// into the line two on, whose prefetch is in flight or has arrived. Every
// load then reads the value stored two iterations before it, which the
// reference checks.
#include "prefetch_stream.h"

#define LINES (PF_DATA_PAGES * 64 - 4)

asm(
  "  .text\n"
  "  .globl pf_stream_store\n"
  "pf_stream_store:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  ld t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  sd a1, 256(a0)\n"
  "  sd t0, 128(a0)\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

uint64_t pf_stream_store(uint64_t address, uint64_t count, int64_t stride);

int main(void)
{
  struct prefetch_expect expect;
  uint64_t sum;

  // A drain that misses while a prefetch is in flight merges into it and
  // makes it a demand miss, whose line then counts for no load
  prefetch_expect_stream(&expect, (uint64_t)pf_data, 64, LINES, 4);
  expect.used_equals_issued = 0;
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_DEFAULT);
  sum = pf_stream_store((uint64_t)pf_data, LINES, 64);
  prefetch_check(&expect, 10);

  // Read everything back, stored words and the untouched rest
  sum += pf_stream((uint64_t)pf_data + 8, LINES, 64);
  sum += pf_stream((uint64_t)pf_data, LINES + 4, 64);
  printf_lite("pf_store_race: sum %lx\n", sum);
  return 0;
}
