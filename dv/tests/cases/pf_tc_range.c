// Loads near and inside the translation cache range with the prefetcher on.
// No request may allocate a line of the range: guest loads below a range of
// two lines, guest loads into it (which fault and train nothing), and
// native-class loads through the native range from a translation.
#define PF_DATA_PAGES 1
#include "prefetch_stream.h"
#include "native.h"

#define RANGE_MASK     0xffffffff80ul
#define RANGE_BYTES    0x80
#define NATIVE_LINES   16
#define NATIVE_ADDRESS 0x803f0000ul

static volatile uint64_t faults;
static volatile uint64_t last_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause != 5) {
    printf_lite("pf_tc_range: trap cause %lx at %lx\n", cause, epc);
    exit(0x80 | (int)cause);
  }
  faults++;
  last_tval = tval;
  return epc + 4;
}

// Last byte of the two-line range, for the bench's forbidden range
asm("  .globl pf_range_last\n  .set pf_range_last, pf_data + 0x7f\n");

// Guest version of the translated loop: it only reports that it ran
asm(
  "  .section .text.translated, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl tc_stream\n"
  "tc_stream:\n"
  "  li a3, 1\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

static uint64_t tc_stream(uint64_t address, uint64_t count, int64_t stride)
{
  register uint64_t a0 asm("a0") = address;
  register uint64_t a1 asm("a1") = count;
  register int64_t a2 asm("a2") = stride;
  register uint64_t a3 asm("a3") = 0;
  asm volatile("call tc_stream" : "+r"(a0), "+r"(a1), "+r"(a3) : "r"(a2) : "ra", "t0", "memory");
  return a3;
}

int main(void)
{
  struct prefetch_expect expect;
  uint64_t base = (uint64_t)pf_data;
  uint64_t start = base + 4096 - 64;
  uint64_t loads = (4096 - RANGE_BYTES) / 64;
  uint64_t in_range = 0;
  uint64_t ran = 0;

  // A range of the first two lines of the data page; guest loads step down
  // through the rest of the page towards it
  lod_csr_write(LOD_CSR_DBTTCBASE, base);
  lod_csr_write(LOD_CSR_DBTTCMASK, RANGE_MASK);
  prefetch_expect_stream(&expect, start, -64, loads, 4);
  for (uint64_t k = 3; k < loads; k++) {
    int64_t offset = (int64_t)((start - 64 * k) & 0xfff) - 4 * 64;
    in_range += offset >= 0 && offset < RANGE_BYTES;
  }
  expect.dropped_at_least += in_range;
  expect.issued_at_most = expect.requests - expect.dropped_at_least;
  expect.used_at_least = 1;
  prefetch_on(PREFETCH_DEFAULT);
  (void)pf_stream(start, loads, -64);
  prefetch_check(&expect, 10);
  check(faults == 0 && in_range == 2, 2);

  // Guest loads into the range fault, and a faulting load does not train
  expect.requests = 0;
  expect.dropped_at_least = 0;
  expect.issued_at_most = 0;
  expect.used_equals_issued = 1;
  expect.used_at_least = 0;
  prefetch_on(PREFETCH_DEFAULT);
  (void)pf_stream(base, 8, 16);
  prefetch_check(&expect, 20);
  check(faults == 8 && last_tval == base + 7 * 16, 3);

  // Native-class loads through the native range: every request is dropped
  native_setup();
  (void)tc_stream(NATIVE_ADDRESS, 1, 64);
  for (volatile int wait = 0; wait < 200; wait++) {
  }
  prefetch_expect_stream(&expect, NATIVE_ADDRESS, 64, NATIVE_LINES, 4);
  expect.dropped_at_least = expect.requests;
  expect.issued_at_most = 0;
  expect.used_at_least = 0;
  for (int tries = 0; tries < 4 && ran != 2; tries++) {
    prefetch_on(PREFETCH_DEFAULT);
    ran = tc_stream(NATIVE_ADDRESS, NATIVE_LINES, 64);
  }
  prefetch_check(&expect, 30);
  native_off();
  check(ran == 2, 4);

  printf_lite("pf_tc_range: %lu faults, %lu requests into the range\n", faults, in_range);
  return 0;
}
