// SFENCE.VMA and a satp write in the middle of a stream clear the table, so
// the first load after them starts a new entry and makes no request. Each
// stream runs over the last eight lines of a page into the first line of the
// next. Without a clear that load asks for line 4 of its page, which the
// bench requires; after a clear nothing of that page beyond line 0 may be read.
#define PF_DATA_PAGES 6
#include "prefetch_stream.h"

#define CLEAR_NONE   0
#define CLEAR_SFENCE 1
#define CLEAR_SATP   2
#define LOADS        9

// a0 address, a1 count, a2 stride, a3 the count left at which the clear comes
// before the load, a4 its kind; returns the sum in a0
asm(
  "  .text\n"
  "  .globl pf_stream_clear\n"
  "pf_stream_clear:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "1:\n"
  "  bne a1, a3, 3f\n"
  "  li t3, 1\n"
  "  bne a4, t3, 2f\n"
  "  sfence.vma\n"
  "  j 3f\n"
  "2:\n"
  "  csrw satp, zero\n"
  "3:\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  addi t1, t1, 1\n"
  "  ld t2, 0(a0)\n"
  "  add t0, t0, t2\n"
  "  add a0, a0, a2\n"
  "  addi a1, a1, -1\n"
  "  bnez a1, 1b\n"
  "  mv a0, t0\n"
  "  ret\n");

// Lines for the bench: the one the stream without a clear must read, and the
// ends of the two pages that a stream after a clear must leave alone
asm("  .globl pf_clear_expected\n  .set pf_clear_expected, pf_data + 0x1100\n"
    "  .globl pf_clear_sfence_low\n  .set pf_clear_sfence_low, pf_data + 0x3040\n"
    "  .globl pf_clear_sfence_high\n  .set pf_clear_sfence_high, pf_data + 0x3fff\n"
    "  .globl pf_clear_satp_low\n  .set pf_clear_satp_low, pf_data + 0x5040\n"
    "  .globl pf_clear_satp_high\n  .set pf_clear_satp_high, pf_data + 0x5fff\n");

uint64_t pf_stream_clear(uint64_t address, uint64_t count, int64_t stride, uint64_t clear_at,
                         uint64_t kind);

static uint64_t run(uint64_t page, uint64_t kind, int code)
{
  struct prefetch_expect expect;
  uint64_t start = page + 4096 - 8 * 64;
  uint64_t sum;

  // A clear before the last load leaves the requests of the eight before it
  prefetch_expect_stream(&expect, start, 64, kind == CLEAR_NONE ? LOADS : LOADS - 1, 4);
  expect.used_equals_issued = 0;
  expect.issued_at_most = expect.requests - expect.dropped_at_least;
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_DEFAULT);
  sum = pf_stream_clear(start, LOADS, 64, kind == CLEAR_NONE ? 0 : 1, kind);
  prefetch_check(&expect, code);
  return sum;
}

int main(void)
{
  uint64_t data = (uint64_t)pf_data;
  uint64_t sum = 0;

  sum += run(data, CLEAR_NONE, 10);
  sum += run(data + 2 * 4096, CLEAR_SFENCE, 20);
  sum += run(data + 4 * 4096, CLEAR_SATP, 30);
  printf_lite("pf_clear: sum %lx\n", sum);
  return 0;
}
