// A translation cache slot reused for a routine with a direct JAL where the
// old routine's EXIT was predicted, the JAL's native target equal in value to
// the old exit's guest target
#include "supervisor.h"
#include "native.h"

#define FIRMWARE_VECTOR 0x80382000
#define OLD_SLOT        0x80380000ul
#define ROUNDS          40

// Guest address that stale_entry jumps to with the old routine. It is the
// native address of the new routine's JAL target, and its page is mapped to
// stale_page, outside the translation cache. With the new routine the jump
// goes to stale_near instead, so that no guest fetch at that address after
// the reuse comes from the program itself.
#ifndef STALE_FAR_OFFSET
#define STALE_FAR_OFFSET 0x20
#endif
#define STALE_FAR_VA (OLD_SLOT + STALE_FAR_OFFSET)

static uint64_t root[512] __attribute__((aligned(PAGE)));
static uint64_t level1[512] __attribute__((aligned(PAGE)));
static uint64_t level0[512] __attribute__((aligned(PAGE)));
static uint64_t results[2];
static volatile uint64_t request[2];

extern char stale_page[], stale_near[];

asm(
  "  .section .text.stale, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl stale_page\n"
  "stale_page:\n"
  "  .skip " XSTR(STALE_FAR_OFFSET) "\n"
  "  addi a4, a4, 1\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n"
  "  .balign 32\n"
  "  .globl stale_near\n"
  "stale_near:\n"
  "  addi a4, a4, 1\n"
  "  ret\n"
  "  .balign 32\n"
  "  .globl stale_entry\n"
  "stale_entry:\n"
  "  addi a3, a3, 1\n"
  "  jr s2\n"
  "  .balign 32\n"
  "  .globl stale_rounds\n"
  "stale_rounds:\n"
  "  addi sp, sp, -16\n"
  "  sd ra, 0(sp)\n"
  "  sd s2, 8(sp)\n"
  "  mv s2, a1\n"
  "  li a3, 0\n"
  "  li a4, 0\n"
  "1:\n"
  "  call stale_entry\n"
  "  addi a0, a0, -1\n"
  "  bnez a0, 1b\n"
  "  add a0, a3, a4\n"
  "  ld ra, 0(sp)\n"
  "  ld s2, 8(sp)\n"
  "  addi sp, sp, 16\n"
  "  ret\n");

// The firmware request is left out of the comparison, because the reference
// simulator has no DBT CSRs. It clears t0 and t1 on both paths.
asm(
  "  .text\n"
  "  .globl native_setup_reuse\n"
  "  .type native_setup_reuse, @function\n"
  "native_setup_reuse:\n"
  "  csrr t0, marchid\n"
  "  bnez t0, 2f\n"
  "  li t0, " XSTR(FIRMWARE_VECTOR) "\n"
  "  csrw 0x7c9, t0\n"
  "  la t0, request\n"
  "  la t1, stale_entry\n"
  "  sd t1, 0(t0)\n"
  "  sd zero, 8(t0)\n"
  "  csrw 0x7cc, t0\n"
  "1:\n"
  "  ld t1, 8(t0)\n"
  "  beqz t1, 1b\n"
  "2:\n"
  "  li t0, 0\n"
  "  li t1, 0\n"
  "  ret\n"
  "  .size native_setup_reuse, .-native_setup_reuse\n");

uint64_t stale_rounds(uint64_t rounds, uint64_t far);
void native_setup_reuse(void);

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

static void old_routine_rounds(void)
{
  results[0] = stale_rounds(ROUNDS, STALE_FAR_VA);
  asm volatile ("ecall");
}

static void new_routine_rounds(void)
{
  asm volatile (".globl window_begin\nwindow_begin:\n nop");
  results[1] = stale_rounds(ROUNDS, (uint64_t)stale_near);
  asm volatile (".globl window_end\nwindow_end:\n nop");
  asm volatile ("ecall");
}

int main(void)
{
  // The code and data megapage and the translation cache's pages map to
  // themselves, except the page of the old slot, which holds guest code
  root[2] = pte((uint64_t)level1, PTE_V);
  level1[0] = pte(0x80000000ul, PTE_LEAF | PTE_X);
  level1[1] = pte((uint64_t)level0, PTE_V);
  for (int i = 0; i < 512; i++) {
    level0[i] = pte(0x80200000ul + (uint64_t)i * PAGE, PTE_LEAF | PTE_X);
  }
  level0[(OLD_SLOT >> 12) & 0x1ff] = pte((uint64_t)stale_page, PTE_V | PTE_R | PTE_X | PTE_A);
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");
  native_setup();

  enter_supervisor(old_routine_rounds);
  native_setup_reuse();
  enter_supervisor(new_routine_rounds);

  native_off();
  csr_write(satp, 0);
  check(results[0] == 2 * ROUNDS && results[1] == 2 * ROUNDS, 2);
  return 0;
}
