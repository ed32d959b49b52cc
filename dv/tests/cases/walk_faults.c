// Walks that end in a fault: misaligned superpages, a pointer at the last
// level, physical addresses at or above 2^40 and a root above them
#include "supervisor.h"

#define HIGH_PHYSICAL 0x10000000000ul
#define MEGAPAGE 0x200000ul

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static volatile uint64_t causes[16];
static volatile uint64_t values[16];
static volatile uint64_t trap_count;
static volatile uint64_t calls;
static volatile uint64_t probe_sum;

// Virtual addresses of the probes, one per walk
static const uint64_t probe_address[] = {
  0x40000000ul,        // megapage leaf with PPN[0] set
  0x40200008ul,        // pointer in the level-0 table
  0x40400010ul,        // megapage leaf above 2^40
  0x40600018ul,        // level-0 table above 2^40
  0xc0000020ul,        // gigapage leaf with PPN[1] set
  0x100000028ul,       // gigapage leaf above 2^40
};
#define PROBES (sizeof(probe_address) / sizeof(probe_address[0]))

static void probe_loads(void)
{
  uint64_t sum = 0;

  for (unsigned i = 0; i < PROBES; i++) {
    sum += *(volatile uint64_t *)probe_address[i];
  }
  probe_sum = sum;

  // The same walks for a store
  *(volatile uint64_t *)probe_address[3] = sum;
  *(volatile uint64_t *)probe_address[1] = sum;
  asm volatile ("ecall" ::: "memory");
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  uint16_t parcel = *(volatile uint16_t *)epc;

  (void)regs;
  if (cause == 9 || cause == 1) {
    // The ECALL that ends the probes, or a fetch under the root above 2^40
    if (trap_count < 16) {
      causes[trap_count] = cause;
      values[trap_count] = tval;
      trap_count++;
    }
    calls++;
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  if ((cause == 5 || cause == 7 || cause == 13 || cause == 15) && trap_count < 16) {
    causes[trap_count] = cause;
    values[trap_count] = tval;
    trap_count++;
    return epc + ((parcel & 3) == 3 ? 4 : 2);
  }
  printf_lite("walk_faults: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  root[1] = pte((uint64_t)level1, PTE_V);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  root[3] = pte(0x80000000ul + MEGAPAGE, PTE_LEAF);
  root[4] = pte(HIGH_PHYSICAL, PTE_LEAF);
  level1[0] = pte(0x80000000ul + PAGE, PTE_LEAF);
  level1[1] = pte((uint64_t)level0, PTE_V);
  level1[2] = pte(HIGH_PHYSICAL, PTE_LEAF);
  level1[3] = pte(HIGH_PHYSICAL + PAGE, PTE_V);
  level0[0] = pte((uint64_t)level1, PTE_V);
  asm volatile ("fence" ::: "memory");
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor(probe_loads);

  // Every fetch walk starts at a root above 2^40
  csr_write(satp, (8ul << 60) | (HIGH_PHYSICAL >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor(probe_loads);
  csr_write(satp, 0);
  asm volatile ("sfence.vma" ::: "memory");

  // Loads: page faults for the misaligned leaves and the last-level pointer,
  // access faults above 2^40; then the two stores, the ECALL and the fetch
  check(trap_count == PROBES + 4, 2);
  check(causes[0] == 13 && causes[1] == 13 && causes[4] == 13, 3);
  check(causes[2] == 5 && causes[3] == 5 && causes[5] == 5, 4);
  check(causes[6] == 7 && causes[7] == 15, 5);
  check(causes[8] == 9 && causes[9] == 1, 6);
  for (unsigned i = 0; i < PROBES; i++) {
    check(values[i] == probe_address[i], 7);
  }
  check(calls == 2, 8);
  return 0;
}
