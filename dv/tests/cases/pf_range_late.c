// A translation cache range written while a prefetch of a line inside it is
// in flight (design review row 26). The prefetch has allocated its MSHR, so
// it completes as a refill and the bench must see its read. A guest load of
// the line then faults as any guest access to the range does, and once the
// range is gone the line reads as memory holds it.
#include "prefetch_stream.h"

#define PF_LINE 7

// The line, for the bench, which must see it read
asm("  .globl pf_range_line\n  .set pf_range_line, pf_data + 7 * 64\n");

static volatile uint64_t faults;
static volatile uint64_t last_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause != 5) {
    printf_lite("pf_range_late: trap cause %lx at %lx\n", cause, epc);
    exit(0x80 | (int)cause);
  }
  faults++;
  last_tval = tval;
  return epc + 4;
}

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;
  uint64_t line = data + PF_LINE * 64;
  uint64_t value = 0;

  // Lines 0 to 3 hit, so the fourth load's request for line 7 allocates a
  // few cycles before the range is written, and its read takes 300 cycles
  (void)pf_warm(data, 4, 64);
  prefetch_expect_stream(&expect, data, 64, 4, 4);
  expect.used_equals_issued = 0;
  prefetch_on(PREFETCH_DEFAULT);
  (void)pf_stream(data, 4, 64);
  lod_csr_write(LOD_CSR_DBTTCBASE, data);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0xfffffff000ull);
  for (volatile int wait = 0; wait < 200; wait++) {
  }
  prefetch_check(&expect, 10);

  asm volatile("ld %0, 0(%1)" : "=r"(value) : "r"(line) : "memory");
  check(faults == 1 && last_tval == line, 2);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0);
  asm volatile("ld %0, 0(%1)" : "=r"(value) : "r"(line) : "memory");
  check(faults == 1 && value == pf_data_sum(PF_LINE * 8, 1, 1), 3);
  printf_lite("pf_range_late: value %lx\n", value);
  return 0;
}
