// Guest accesses and guest walks into the translation cache range
#include "supervisor.h"
#include "lod_csr.h"

#define TC_BASE 0x80600000ul
#define TC_MASK 0xffffff0000ul
#define TEST_VA 0xc0000000ul

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint8_t frame[PAGE] __attribute__((aligned(PAGE)));

static volatile uint64_t fault_count;
static volatile uint64_t last_cause;
static volatile uint64_t last_tval;
static uint64_t results[16][2];
static int result_count;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  fault_count++;
  last_cause = cause;
  last_tval = tval;
  if (cause == 1 || cause == 12 || cause == 2) {
    // fetch fault: back to the caller of the jump
    return regs[1];
  }
  uint16_t low = *(uint16_t *)epc;
  return epc + ((low & 3) == 3 ? 4 : 2);
}

// Each probe records the cause and tval of the fault it raised, or zero
static void record(uint64_t before)
{
  results[result_count][0] = fault_count == before ? 0 : last_cause;
  results[result_count][1] = fault_count == before ? 0 : last_tval;
  result_count++;
}

static void probe_load(uint64_t address)
{
  uint64_t before = fault_count;
  asm volatile ("ld t0, 0(%0)" :: "r"(address) : "t0", "memory");
  record(before);
}

static void probe_store(uint64_t address)
{
  uint64_t before = fault_count;
  asm volatile ("sd zero, 0(%0)" :: "r"(address) : "memory");
  record(before);
}

static void probe_fetch(uint64_t address)
{
  uint64_t before = fault_count;
  asm volatile ("jalr ra, 0(%0)" :: "r"(address) : "ra", "memory");
  record(before);
}

static void probes(void)
{
  probe_load(TC_BASE + 0x2008);
  probe_store(TC_BASE + 0xfff8);
  probe_fetch(TC_BASE + 0x100);
  probe_load(TEST_VA + 0x10);
  probe_store(TEST_VA + 0x18);
  probe_fetch(TEST_VA + 0x20);
}

static void supervisor_body(void)
{
  probes();
  asm volatile ("ecall" ::: "memory");
}

static void expect(int index, uint64_t cause, uint64_t tval, int code)
{
  if (results[index][0] != cause || (cause != 1 && results[index][1] != tval)) {
    printf_lite("tc_range: probe %d gave cause %lx tval %lx, expected %lx %lx\n",
                index, results[index][0], results[index][1], cause, tval);
    exit(code);
  }
}

int main(void)
{
  // A level-1 table, a level-0 table and code inside the range, written
  // before the range is set, so a walk through them would succeed
  uint64_t *level1 = (uint64_t *)TC_BASE;
  uint64_t *level0 = (uint64_t *)(TC_BASE + PAGE);
  level1[0] = pte((uint64_t)level0, PTE_V);
  level0[0] = pte((uint64_t)frame, PTE_LEAF | PTE_X);
  *(volatile uint32_t *)(TC_BASE + 0x100) = 0x00008067;
  *(uint64_t *)(frame + 0x10) = 0x77;
  *(uint32_t *)(frame + 0x20) = 0x00008067;
  asm volatile ("fence.i" ::: "memory");

  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  root[3] = pte((uint64_t)level1, PTE_V);
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  // Without the range every probe works
  enter_supervisor(supervisor_body);
  for (int i = 0; i < 6; i++) {
    expect(i, 0, 0, 2 + i);
  }

  lod_csr_write(LOD_CSR_DBTTCBASE, TC_BASE);
  lod_csr_write(LOD_CSR_DBTTCMASK, TC_MASK);
  asm volatile ("sfence.vma" ::: "memory");

  // M-mode, translation off: the three physical probes fault
  result_count = 0;
  csr_write(satp, 0);
  probe_load(TC_BASE + 0x2008);
  probe_store(TC_BASE + 0xfff8);
  probe_fetch(TC_BASE + 0x100);
  expect(0, 5, TC_BASE + 0x2008, 10);
  expect(1, 7, TC_BASE + 0xfff8, 11);
  expect(2, 1, TC_BASE + 0x100, 12);

  // S-mode: direct accesses and walks through the range raise access faults
  result_count = 0;
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor(supervisor_body);
  expect(0, 5, TC_BASE + 0x2008, 20);
  expect(1, 7, TC_BASE + 0xfff8, 21);
  expect(2, 1, TC_BASE + 0x100, 22);
  expect(3, 5, TEST_VA + 0x10, 23);
  expect(4, 7, TEST_VA + 0x18, 24);
  expect(5, 1, TEST_VA + 0x20, 25);

  // The range ends where the mask says
  result_count = 0;
  csr_write(satp, 0);
  probe_load(TC_BASE + 0x10000);
  probe_load(TC_BASE - 8);
  expect(0, 0, 0, 30);
  expect(1, 0, 0, 31);

  lod_csr_write(LOD_CSR_DBTTCMASK, 0);
  printf_lite("tc_range: %lu faults\n", fault_count);
  return 0;
}
