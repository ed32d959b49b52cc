// Case B3: a translation entered on page A runs into page B; page B is then
// remapped with SFENCE.VMA, and the next entry must run the new page's code, not
// the translation of the old one
#include "supervisor.h"
#include "native.h"

#define CODE_VA 0xc0000000ul

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static uint64_t results[16];

extern char remap_page_a[], remap_page_b1[], remap_page_b2[];

// Page A ends with four instructions that fall through into page B
asm(
"  .section .text.remap, \"ax\"\n"
"  .balign 4096\n"
"  .globl remap_page_a\n"
"remap_page_a:\n"
"  .skip 4080\n"
"  .globl xlate_remap_a\n"
"xlate_remap_a:\n"
"  addi a0, a0, 1\n"
"  slli t1, a0, 1\n"
"  add a0, a0, t1\n"
"  xori a0, a0, 0x5a\n"
"  .globl remap_page_b1\n"
"remap_page_b1:\n"
"  .globl xlate_remap_b1\n"
"xlate_remap_b1:\n"
"  addi a0, a0, 100\n"
"  slli t2, a0, 2\n"
"  sub a0, t2, a0\n"
"  ret\n"
"  .balign 4096\n"
"  .globl remap_page_b2\n"
"remap_page_b2:\n"
"  addi a0, a0, 200\n"
"  srli t2, a0, 1\n"
"  add a0, t2, a0\n"
"  ret\n"
"  .balign 4096\n"
"  .text\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("unexpected trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static void supervisor_main(void)
{
  uint64_t (*entry)(uint64_t) = (uint64_t (*)(uint64_t))(CODE_VA + 4080);
  uint64_t value = 5;
  for (int round = 0; round < 4; round++) {
    for (int i = 0; i < 4; i++) {
      value = entry(value);
      results[4 * round + i] = value;
    }
    // Page B alternates between its two frames
    level0[1] = pte((uint64_t)((round & 1) ? remap_page_b1 : remap_page_b2), PTE_V | PTE_R | PTE_X | PTE_A);
    asm volatile ("sfence.vma" ::: "memory");
  }
  asm volatile ("ecall");
}

int main(void)
{
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X);
  root[3] = pte((uint64_t)level1, PTE_V);
  level1[0] = pte((uint64_t)level0, PTE_V);
  level0[0] = pte((uint64_t)remap_page_a, PTE_V | PTE_R | PTE_X | PTE_A);
  level0[1] = pte((uint64_t)remap_page_b1, PTE_V | PTE_R | PTE_X | PTE_A);
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  native_setup();
  enter_supervisor(supervisor_main);
  native_off();
  csr_write(satp, 0);
  printf_lite("native_remap %lx %lx\n", results[3], results[15]);
  return 0;
}
