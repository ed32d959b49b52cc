// Requests dropped for each reason the loads alone can produce: two loads of
// one line in one bundle (duplicate), no MSHR allowed (full, then cleared when
// the prefetcher is turned off), lines already cached (cached) and a
// distance of 0, which names the load's own line while its miss is in flight
// (in flight). Device memory, the translation cache range and the page end
// have tests of their own. Every request is counted once, so the counts are
// exact, and none of these may allocate an MSHR except the pair's.
#include "prefetch_stream.h"

#define LINES 64

// Two loads of one doubleword apart, paired in one bundle; a0 address, a1
// count, a2 stride
asm(
  "  .text\n"
  "  .balign 64\n"
  "  .globl pf_stream_pair\n"
  "pf_stream_pair:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t3, t3, 0\n"
  "  ld t2, 0(a0)\n"
  "  ld t3, 8(a0)\n"
  "  add t0, t0, t2\n"
  "  add t0, t0, t3\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

uint64_t pf_stream_pair(uint64_t address, uint64_t count, int64_t stride);

static uint64_t run(uint64_t start, uint64_t distance, uint64_t limit, int pair, int issued,
                    int code)
{
  struct prefetch_expect expect;
  uint64_t sum;

  prefetch_expect_stream(&expect, start, 64, LINES, distance);
  if (pair) {
    expect.requests *= 2;
    expect.dropped_at_least *= 2;
    expect.issued_at_most = expect.requests / 2 - expect.dropped_at_least / 2;
  }
  if (!issued) {
    expect.issued_at_most = 0;
  }
  expect.used_at_least = issued;
  prefetch_on(PREFETCH_CONTROL(distance, limit));
  sum = pair ? pf_stream_pair(start, LINES, 64) : pf_stream(start, LINES, 64);
  prefetch_check(&expect, code);
  return sum;
}

int main(void)
{
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum = 0;

  // Pairs of loads of one line: the second request of each pair is a duplicate
  sum += run(data, 4, 4, 1, 1, 10);

  // MSHRLIMIT 0: the queue fills and stays full until the prefetcher is turned off
  sum += run(data + 4096, 4, 0, 0, 0, 20);

  // The same page again, now cached
  sum += run(data + 4096, 4, 4, 0, 0, 30);

  // Distance 0 on a fresh page: each request names the line its own load missed
  sum += run(data + 2 * 4096, 0, 4, 0, 0, 40);

  printf_lite("pf_drop_reasons: sum %lx\n", sum);
  return 0;
}
