// Page-table store to an uncached line with a walk of the same line behind it
#include "supervisor.h"

#define TEST_VA 0xc0000000ul
#define FRAMES 24
#define CACHE_WAY_BYTES 0x4000ul
#define EVICT_BASE 0x82000000ul
#define EVICT_LINES 16

static uint64_t root[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint8_t frames[FRAMES][PAGE] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t results[32];

extern char code_page[];

// Code reached through a translated page
asm(
  "  .section .text.mapped, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl code_page\n"
  "code_page:\n"
  "  li a0, 0x5a5\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("pte_store_walk: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

// Flush the TLBs, then push the page-table line out of the D-cache with
// loads of lines of its own set
static void evict(const void *line)
{
  uint64_t set_offset = (uint64_t)line & (CACHE_WAY_BYTES - 64);
  asm volatile ("sfence.vma" ::: "memory");
  for (uint64_t i = 0; i < EVICT_LINES; i++) {
    (void)*(volatile uint64_t *)(EVICT_BASE + set_offset + i * CACHE_WAY_BYTES);
  }
}

static uint64_t va(int page)
{
  return TEST_VA + (uint64_t)page * PAGE;
}

// Entries 8 to 15 of the level-0 table share one line, away from the line
// that holds the root and level-1 entries in use
static void supervisor_body(void)
{
  uint64_t *r = results;
  uint64_t value;
  uint64_t second;

  // Store to entry 9, then a load whose walk reads entry 10
  evict(&level0_test[8]);
  asm volatile (
    "  sd %[entry], 0(%[slot])\n"
    "  ld %[value], 0(%[address])\n"
    : [value] "=&r"(value)
    : [entry] "r"(pte((uint64_t)frames[19], PTE_LEAF)), [slot] "r"(&level0_test[9]),
      [address] "r"(va(10))
    : "memory");
  *r++ = value;

  // Store to entry 11, one unrelated bundle, then a store whose walk reads entry 12
  evict(&level0_test[8]);
  asm volatile (
    "  sd %[entry], 0(%[slot])\n"
    "  addi %[value], zero, 3\n"
    "  addi t0, zero, 4\n"
    "  sd %[value], 8(%[address])\n"
    : [value] "=&r"(value)
    : [entry] "r"(pte((uint64_t)frames[20], PTE_LEAF)), [slot] "r"(&level0_test[11]),
      [address] "r"(va(12))
    : "t0", "memory");

  // Store to entry 13, then an instruction fetch whose walk reads entry 14
  evict(&level0_test[8]);
  asm volatile (
    "  sd %[entry], 0(%[slot])\n"
    "  jalr ra, 0(%[target])\n"
    "  mv %[value], a0\n"
    : [value] "=&r"(value)
    : [entry] "r"(pte((uint64_t)frames[21], PTE_LEAF)), [slot] "r"(&level0_test[13]),
      [target] "r"(va(14))
    : "ra", "a0", "memory");
  *r++ = value;

  // A load that misses on the line paired with a load whose walk reads it
  evict(&level0_test[8]);
  asm volatile (
    "  ld %[value], 0(%[slot])\n"
    "  ld %[second], 0(%[address])\n"
    : [value] "=&r"(value), [second] "=&r"(second)
    : [slot] "r"(&level0_test[15]), [address] "r"(va(8))
    : "memory");
  *r++ = value;
  *r++ = second;

  // Two stores to the line, the second one behind a walk that reads it
  evict(&level0_test[8]);
  asm volatile (
    "  sd %[entry], 0(%[slot])\n"
    "  ld %[value], 0(%[address])\n"
    "  sd %[entry2], 8(%[slot])\n"
    : [value] "=&r"(value)
    : [entry] "r"(pte((uint64_t)frames[22], PTE_LEAF)), [slot] "r"(&level0_test[15]),
      [entry2] "r"(pte((uint64_t)frames[23], PTE_LEAF)), [address] "r"(va(10))
    : "memory");
  *r++ = value;

  // Every stored entry is there, and translation uses it after SFENCE.VMA
  asm volatile ("sfence.vma" ::: "memory");
  *r++ = level0_test[9];
  *r++ = level0_test[11];
  *r++ = level0_test[13];
  *r++ = level0_test[15];
  *r++ = *(volatile uint64_t *)va(9);
  *r++ = *(volatile uint64_t *)va(11);
  *r++ = *(volatile uint64_t *)va(13);
  *r++ = *(volatile uint64_t *)va(15);
  *r++ = *(volatile uint64_t *)(va(12) + 8);
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  for (int i = 0; i < FRAMES; i++) {
    *(uint64_t *)frames[i] = 0x100 + i;
  }

  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  root[3] = pte((uint64_t)level1_test, PTE_V);
  level1_test[0] = pte((uint64_t)level0_test, PTE_V);
  for (int i = 8; i < 16; i++) {
    level0_test[i] = pte((uint64_t)frames[i], PTE_LEAF);
  }
  level0_test[14] = pte((uint64_t)code_page, PTE_V | PTE_R | PTE_X | PTE_A);
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  enter_supervisor(supervisor_body);

  uint64_t expected[14] = {
    0x10a, 0x5a5, pte((uint64_t)frames[15], PTE_LEAF), 0x108, 0x10a,
    pte((uint64_t)frames[19], PTE_LEAF), pte((uint64_t)frames[20], PTE_LEAF),
    pte((uint64_t)frames[21], PTE_LEAF), pte((uint64_t)frames[22], PTE_LEAF),
    0x113, 0x114, 0x115, 0x116, 3};
  for (int i = 0; i < 14; i++) {
    if (results[i] != expected[i]) {
      printf_lite("pte_store_walk: result %d is %lx, expected %lx\n", i, results[i], expected[i]);
      exit(2 + i);
    }
  }
  check(*(volatile uint64_t *)&level0_test[16] == pte((uint64_t)frames[23], PTE_LEAF), 20);
  check(*(volatile uint64_t *)(frames[12] + 8) == 3, 21);
  return 0;
}
