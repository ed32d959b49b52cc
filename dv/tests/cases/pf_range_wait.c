// A translation cache range written while a prefetch waits for the write
// response of its own line (design review row 26). Line 7 is dirty and is
// evicted by loads of its set just before the stream asks for it, so the
// prefetch allocates and holds its read until the writeback is answered,
// which takes 300 cycles. The range then covers the line. The bench requires
// the line's read after that response with the range in force, a guest load
// of the line faults, and once the range is gone the line holds the store.
#include "prefetch_stream.h"

#define PF_LINE    7
#define WAY_BYTES  16384
#define SWEEP      0x80c00000ul

// The line, for the bench
asm("  .globl pf_wait_line\n  .set pf_wait_line, pf_data + 7 * 64\n");

static volatile uint64_t faults;
static volatile uint64_t last_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause != 5) {
    printf_lite("pf_range_wait: trap cause %lx at %lx\n", cause, epc);
    exit(0x80 | (int)cause);
  }
  faults++;
  last_tval = tval;
  return epc + 4;
}

// Eight loads of one set, so that every way of it is replaced. All of them
// are sent before any of their values is used, so their refills overlap.
static uint64_t sweep_set(uint64_t set_offset)
{
  volatile uint64_t *base = (volatile uint64_t *)(SWEEP + set_offset);
  uint64_t v0 = base[0 * WAY_BYTES / 8];
  uint64_t v1 = base[1 * WAY_BYTES / 8];
  uint64_t v2 = base[2 * WAY_BYTES / 8];
  uint64_t v3 = base[3 * WAY_BYTES / 8];
  uint64_t v4 = base[4 * WAY_BYTES / 8];
  uint64_t v5 = base[5 * WAY_BYTES / 8];
  uint64_t v6 = base[6 * WAY_BYTES / 8];
  uint64_t v7 = base[7 * WAY_BYTES / 8];
  return v0 + v1 + v2 + v3 + v4 + v5 + v6 + v7;
}

int main(void)
{
  struct prefetch_expect expect;
  uint64_t data = (uint64_t)pf_data;
  uint64_t line = data + PF_LINE * 64;
  uint64_t stored = 0x5a17c0de00000000ull | line;
  uint64_t value = 0;

  // Lines 0 to 3 cached, line 7 cached and dirty
  (void)pf_warm(data, 4, 64);
  *(volatile uint64_t *)line = stored;
  asm volatile("fence" ::: "memory");
  value = *(volatile uint64_t *)line;
  check(value == stored, 2);

  // Line 7 leaves for memory, and the fourth load asks for it
  prefetch_expect_stream(&expect, data, 64, 4, 4);
  expect.used_equals_issued = 0;
  prefetch_on(PREFETCH_DEFAULT);
  (void)sweep_set(line & (WAY_BYTES - 1));
  (void)pf_stream(data, 4, 64);
  lod_csr_write(LOD_CSR_DBTTCBASE, data);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0xfffffff000ull);
  for (volatile int wait = 0; wait < 1000; wait++) {
  }
  prefetch_check(&expect, 10);

  asm volatile("ld %0, 0(%1)" : "=r"(value) : "r"(line) : "memory");
  check(faults == 1 && last_tval == line, 3);
  lod_csr_write(LOD_CSR_DBTTCMASK, 0);
  asm volatile("ld %0, 0(%1)" : "=r"(value) : "r"(line) : "memory");
  check(faults == 1 && value == stored, 4);
  printf_lite("pf_range_wait: value %lx\n", value);
  return 0;
}
