// Stores and loads through four synonyms of one physical page
#include "supervisor.h"

#define TEST_VA 0xc0000000ul

static uint64_t root[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint8_t frame[PAGE] __attribute__((aligned(4 * PAGE))) IN_IMAGE;
static uint64_t results[4];

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("synonym: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

// One pass over 64 lines; each line is first touched through a synonym
static void supervisor_body(void)
{
  uint64_t sum = 0;
  uint64_t value = 0x0f1e2d3c4b5a6978ul;
  for (uint64_t line = 0; line < 64; line++) {
    uint64_t va0 = TEST_VA + 0 * PAGE + line * 64;
    uint64_t va1 = TEST_VA + 1 * PAGE + line * 64;
    uint64_t va2 = TEST_VA + 2 * PAGE + line * 64;
    uint64_t va3 = TEST_VA + 3 * PAGE + line * 64;
    uint64_t a, b, c, d;
    value += 0x1234567;
    asm volatile (
      // store through VA1, load through VA2 of the same bytes at once
      "  sd %[value], 0(%[va0])\n"
      "  ld %[a], 0(%[va1])\n"
      // narrow store, wider load through a third synonym
      "  sw %[value], 8(%[va2])\n"
      "  ld %[b], 8(%[va3])\n"
      // loads through two synonyms, then a store and load through the other
      "  ld %[c], 16(%[va0])\n"
      "  ld %[d], 16(%[va1])\n"
      "  add %[c], %[c], %[d]\n"
      "  sd %[c], 16(%[va1])\n"
      "  ld %[d], 16(%[va0])\n"
      "  add %[a], %[a], %[d]\n"
      // two stores through different synonyms, load through a third
      "  sd %[value], 24(%[va3])\n"
      "  sb %[a], 25(%[va2])\n"
      "  ld %[d], 24(%[va1])\n"
      "  add %[b], %[b], %[d]\n"
      : [a] "=&r"(a), [b] "=&r"(b), [c] "=&r"(c), [d] "=&r"(d)
      : [value] "r"(value), [va0] "r"(va0), [va1] "r"(va1), [va2] "r"(va2), [va3] "r"(va3)
      : "memory");
    sum += a * 3 + b;
  }
  results[0] = sum;
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  root[3] = pte((uint64_t)level1_test, PTE_V);
  level1_test[0] = pte((uint64_t)level0_test, PTE_V);
  for (int i = 0; i < 4; i++) {
    level0_test[i] = pte((uint64_t)frame, PTE_LEAF);
  }
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  enter_supervisor(supervisor_body);
  enter_supervisor(supervisor_body);
  printf_lite("synonym: %lx\n", results[0]);
  return 0;
}
