// An EXIT x1 into a translated return site whose page is remapped with
// SFENCE.VMA. The exit is predicted by the BTB and the return stack, so fetch
// looks up the return address beside the callee's native block. While the
// other frame is mapped the old translation must not run, and the reference
// runs the new frame's code.
#include "supervisor.h"
#include "native.h"

#define CODE_VA      0xc0000000ul
#define ROUNDS       48
#define FIRST_SUM    (ROUNDS * 17)
#define SECOND_SUM   (ROUNDS * 23)

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static uint64_t results[3];

extern char remap2_page_a[], remap2_page_b1[], remap2_page_b2[];
uint64_t remap2_callee(void);
uint64_t remap2_round(uint64_t callee, uint64_t second_call);

// The callee returns to two sites. The first follows the call in the round
// and jumps to the last word of page A, where the second call returns to the
// start of page B, whose frame the test switches.
asm(
"  .text\n"
"  .balign 64\n"
"  .globl remap2_callee\n"
"remap2_callee:\n"
"  addi a4, a4, 1\n"
"  ret\n"
"  .balign 64\n"
"  .globl remap2_round\n"
"remap2_round:\n"
"  mv t3, ra\n"
"  mv t5, a0\n"
"  mv t4, a1\n"
"  li a3, 0\n"
"  jalr ra, 0(t5)\n"
"  .globl xlate_remap2_back\n"
"xlate_remap2_back:\n"
"  addi a3, a3, 16\n"
"  jr t4\n"
"  .section .text.remap2, \"ax\"\n"
"  .balign 4096\n"
"  .globl remap2_page_a\n"
"remap2_page_a:\n"
"  .skip 4092\n"
"  jalr ra, 0(t5)\n"
"  .globl remap2_page_b1\n"
"remap2_page_b1:\n"
"  .globl xlate_remap2_b1\n"
"xlate_remap2_b1:\n"
"  addi a3, a3, 1\n"
"  mv a0, a3\n"
"  jr t3\n"
"  .balign 4096\n"
"  .globl remap2_page_b2\n"
"remap2_page_b2:\n"
"  addi a3, a3, 7\n"
"  mv a0, a3\n"
"  jr t3\n"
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

// Page B holds its first frame, then its second, then its first again
static void supervisor_main(void)
{
  for (int phase = 0; phase < 3; phase++) {
    uint64_t sum = 0;
    for (int round = 0; round < ROUNDS; round++) {
      sum += remap2_round((uint64_t)remap2_callee, CODE_VA + PAGE - 4);
    }
    results[phase] = sum;
    level0[1] = pte((uint64_t)(phase == 0 ? remap2_page_b2 : remap2_page_b1),
                    PTE_V | PTE_R | PTE_X | PTE_A);
    asm volatile ("sfence.vma" ::: "memory");
  }
  asm volatile ("ecall");
}

int main(void)
{
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X);
  root[3] = pte((uint64_t)level1, PTE_V);
  level1[0] = pte((uint64_t)level0, PTE_V);
  level0[0] = pte((uint64_t)remap2_page_a, PTE_V | PTE_R | PTE_X | PTE_A);
  level0[1] = pte((uint64_t)remap2_page_b1, PTE_V | PTE_R | PTE_X | PTE_A);
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  native_setup();
  enter_supervisor(supervisor_main);
  native_off();
  csr_write(satp, 0);
  printf_lite("exit_probe_remap %lx %lx %lx\n", results[0], results[1], results[2]);
  check(results[0] == FIRST_SUM && results[1] == SECOND_SUM && results[2] == FIRST_SUM, 2);
  return 0;
}
