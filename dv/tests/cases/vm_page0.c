// Code at virtual page 0: the first translated fetch after reset goes to
// page 0, before any fetch has faulted and before any flush
#include "supervisor.h"

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static volatile uint64_t result;
static volatile uint64_t calls;
static volatile uint64_t fetch_cause;

// One page of code, mapped at virtual address 0
asm(".section .text.page0, \"ax\", @progbits\n"
    "  .balign 4096\n"
    "  .globl page0_code\n"
    "page0_code:\n"
    "  li a0, 0x2a\n"
    "  ld a1, 64(zero)\n"
    "  add a0, a0, a1\n"
    "  ecall\n"
    "  .balign 64\n"
    "  .dword 0x1000\n"
    "  .balign 4096\n"
    "  .text\n");
extern char page0_code[];

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    result = regs[10];
    calls++;
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  if (cause == 1 && epc == 0 && fetch_cause == 0) {
    fetch_cause = cause | (tval << 8);
    return regs[1];
  }
  printf_lite("vm_page0: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

int main(void)
{
  // Without translation, address 0 is device memory: a fetch there is an
  // access fault, before any fetch has faulted
  asm volatile ("jalr ra, 0(zero)" ::: "ra", "memory");
  check(fetch_cause == 1, 4);

  root[0] = pte((uint64_t)level1, PTE_V);
  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  level1[0] = pte((uint64_t)level0, PTE_V);
  level0[0] = pte((uint64_t)page0_code, PTE_LEAF | PTE_X);
  // The TLBs are empty after reset, so the first entry goes without SFENCE.VMA
  // and nothing has flushed the fetch side before it. FENCE drains the table
  // stores, and the walker reads through the D-cache, so the walk sees them.
  asm volatile ("fence" ::: "memory");
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  enter_supervisor((void (*)(void))0);
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor((void (*)(void))0);
  csr_write(satp, 0);
  asm volatile ("sfence.vma" ::: "memory");
  check(calls == 2, 2);
  check(result == 0x102a, 3);
  return 0;
}
