// Translation cache range edges for guest loads, stores, AMOs, LR and SC
#include "lib.h"
#include "lod_csr.h"

// The base is 4 KB aligned but not aligned to the size the mask gives, so the
// range [base, base | ~mask] starts one page into the 64 KB block
#define TC_BLOCK 0x80600000ul
#define TC_BASE (TC_BLOCK + 0x1000ul)
#define TC_MASK 0xffffff0000ul
#define TC_LAST (TC_BLOCK + 0xfffful)

static volatile uint64_t fault_count;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  fault_count++;
  last_cause = cause;
  last_tval = tval;
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

static int checks;

static void expect(uint64_t before, uint64_t cause, uint64_t tval)
{
  checks++;
  uint64_t seen = fault_count == before ? 0 : last_cause;
  if (seen != cause || (cause != 0 && last_tval != tval)) {
    printf_lite("lsu_tc_edges: check %d gave cause %lx tval %lx, expected %lx %lx\n",
                checks, seen, last_tval, cause, tval);
    exit(10 + checks);
  }
}

#define PROBE(insn, address, cause)                                           \
  do {                                                                        \
    uint64_t before = fault_count;                                            \
    uint64_t where = (address);                                               \
    asm volatile (insn :: "r"(where) : "t0", "memory");                       \
    expect(before, (cause), where);                                           \
  } while (0)

int main(void)
{
  // Memory around both ends, written before the range is set
  for (uint64_t a = TC_BLOCK; a < TC_BLOCK + 0x2000; a += 8) {
    *(volatile uint64_t *)a = a;
  }
  for (uint64_t a = TC_LAST - 0x0f; a < TC_LAST + 0x11; a += 8) {
    *(volatile uint64_t *)(a & ~7ul) = a;
  }

  lod_csr_write(LOD_CSR_DBTTCBASE, TC_BASE);
  lod_csr_write(LOD_CSR_DBTTCMASK, TC_MASK);

  // Below the base, inside the mask's block: no fault
  PROBE("ld t0, 0(%0)", TC_BLOCK, 0);
  PROBE("ld t0, 0(%0)", TC_BASE - 8, 0);
  PROBE("lb t0, 0(%0)", TC_BASE - 1, 0);
  PROBE("sd zero, 0(%0)", TC_BASE - 8, 0);
  PROBE("sb zero, 0(%0)", TC_BASE - 1, 0);

  // First bytes of the range
  PROBE("lb t0, 0(%0)", TC_BASE, 5);
  PROBE("sb zero, 0(%0)", TC_BASE, 7);
  PROBE("ld t0, 0(%0)", TC_BASE, 5);
  PROBE("sd zero, 0(%0)", TC_BASE, 7);

  // Last bytes of the range
  PROBE("lb t0, 0(%0)", TC_LAST, 5);
  PROBE("sb zero, 0(%0)", TC_LAST, 7);
  PROBE("lh t0, 0(%0)", TC_LAST - 1, 5);
  PROBE("sw zero, 0(%0)", TC_LAST - 3, 7);
  PROBE("ld t0, 0(%0)", TC_LAST - 7, 5);
  PROBE("fsd f0, 0(%0)", TC_LAST - 7, 7);

  // Past the end: no fault
  PROBE("lb t0, 0(%0)", TC_LAST + 1, 0);
  PROBE("sd zero, 0(%0)", TC_LAST + 1, 0);

  // Atomics: AMO and SC as stores, LR as a load
  PROBE("amoadd.d t0, zero, (%0)", TC_BASE + 0x40, 7);
  PROBE("amoswap.w t0, zero, (%0)", TC_LAST - 3, 7);
  PROBE("lr.d t0, (%0)", TC_BASE + 0x48, 5);
  PROBE("sc.d t0, zero, (%0)", TC_BASE + 0x48, 7);
  PROBE("amoor.d t0, zero, (%0)", TC_BASE - 8, 0);

  // Nothing inside the range changed
  lod_csr_write(LOD_CSR_DBTTCMASK, 0);
  for (uint64_t a = TC_BASE; a < TC_BLOCK + 0x2000; a += 8) {
    if (*(volatile uint64_t *)a != a) {
      printf_lite("lsu_tc_edges: %lx changed\n", a);
      exit(3);
    }
  }
  if (*(volatile uint64_t *)(TC_LAST - 7) != TC_LAST - 7) {
    printf_lite("lsu_tc_edges: last doubleword changed\n");
    exit(4);
  }

  printf_lite("lsu_tc_edges: %d checks, %lu faults\n", checks, fault_count);
  return 0;
}
