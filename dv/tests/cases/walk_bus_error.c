// Page-table reads answered with a bus error: each walk ends in the access
// fault of the load, store or fetch that needed it
#include "supervisor.h"

// Level-0 table inside the memory model's error range (TOP_ARGS_walk_bus_error)
#define ERROR_TABLE 0x80c00000ul

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static volatile uint64_t causes[8];
static volatile uint64_t values[8];
static volatile uint64_t trap_count;
static volatile uint64_t calls;

static void probe(void)
{
  (void)*(volatile uint64_t *)0x40000010ul;
  *(volatile uint64_t *)0x40000018ul = 1;
  ((void (*)(void))0x40001000ul)();
  asm volatile ("ecall" ::: "memory");
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  uint16_t parcel;

  if (trap_count < 8) {
    causes[trap_count] = cause;
    values[trap_count] = tval;
    trap_count++;
  }
  if (cause == 9) {
    calls++;
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  if (cause == 1) {
    return regs[1];
  }
  if (cause == 5 || cause == 7) {
    parcel = *(volatile uint16_t *)epc;
    return epc + ((parcel & 3) == 3 ? 4 : 2);
  }
  printf_lite("walk_bus_error: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  root[1] = pte((uint64_t)level1, PTE_V);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  level1[0] = pte(ERROR_TABLE, PTE_V);
  asm volatile ("fence" ::: "memory");
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor(probe);
  csr_write(satp, 0);
  asm volatile ("sfence.vma" ::: "memory");

  check(trap_count == 4, 2);
  check(causes[0] == 5 && values[0] == 0x40000010ul, 3);
  check(causes[1] == 7 && values[1] == 0x40000018ul, 4);
  check(causes[2] == 1 && values[2] == 0x40001000ul, 5);
  check(causes[3] == 9 && calls == 1, 6);
  return 0;
}
