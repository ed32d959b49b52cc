// A page fault inside a translated region: the region rolls back, the fault is
// taken precisely in guest mode, the handler maps the page and returns, and the
// next call enters the translation again
#include "supervisor.h"
#include "native.h"

#define TEST_VA 0xc0000000ul

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static uint64_t frame[512] __attribute__((aligned(PAGE)));
static uint64_t result;
static uint64_t faults;

uint64_t xlate_fault_mid(uint64_t *p, uint64_t a);
uint64_t xlate_fault_last(uint64_t *p, uint64_t a);

asm(
"  .text\n"
"  .globl xlate_fault_mid\n"
"xlate_fault_mid:\n"
"  addi a1, a1, 3\n"
"  slli t1, a1, 2\n"
"  add a1, a1, t1\n"
"  ld t2, 8(a0)\n"
"  add a1, a1, t2\n"
"  sd a1, 16(a0)\n"
"  xori a1, a1, 0x2f\n"
"  srli t3, a1, 1\n"
"  add a0, a1, t3\n"
"  ret\n"
"  .globl xlate_fault_last\n"
"xlate_fault_last:\n"
"  addi a1, a1, 1\n"
"  mul t1, a1, a1\n"
"  add a1, a1, t1\n"
"  sd a1, 24(a0)\n"
"  fence\n"
"  mv a0, a1\n"
"  ret\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  if ((cause == 13 || cause == 15) && (tval & ~0xffful) == TEST_VA) {
    faults++;
    level0[0] = pte((uint64_t)frame, PTE_LEAF);
    asm volatile ("sfence.vma" ::: "memory");
    return epc;
  }
  printf_lite("unexpected trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)cause);
}

static void supervisor_main(void)
{
  uint64_t value = 1;
  for (int i = 0; i < 12; i++) {
    if (i % 3 == 0) {
      level0[0] = 0;
      asm volatile ("sfence.vma" ::: "memory");
    }
    value += xlate_fault_mid((uint64_t *)TEST_VA, value);
    if (i % 3 == 1) {
      level0[0] = 0;
      asm volatile ("sfence.vma" ::: "memory");
    }
    value ^= xlate_fault_last((uint64_t *)TEST_VA, value);
  }
  result = value;
  asm volatile ("ecall");
}

int main(void)
{
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X);
  root[3] = pte((uint64_t)level1, PTE_V);
  level1[0] = pte((uint64_t)level0, PTE_V);
  frame[1] = 0x1234;
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  native_setup();
  enter_supervisor(supervisor_main);
  native_off();
  csr_write(satp, 0);
  printf_lite("native_page_fault %lx faults %ld\n", result, faults);
  return faults == 8 ? 0 : 1;
}
