// SFENCE.VMA after a page-table store while a wrong-path walk is in flight
#include "supervisor.h"

#define TEST_VA 0xc0000000ul
#define FRAMES 24
#define CACHE_WAY_BYTES 0x4000ul
#define EVICT_BASE 0x82000000ul
#define EVICT_LINES 16
#define MISS_BASE 0x83000000ul
#define MISS_STEP (4096ul + 64)

static uint64_t root[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint8_t frames[FRAMES][PAGE] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t results[32];

extern char code_page[];
extern char old_page[];
extern char new_page[];

// Code run through translated pages. The branch at the end of code_page is
// taken, but until its load returns, fetch runs on into the next page.
asm(
  "  .section .text.mapped, \"ax\"\n"
  "  .balign 4096\n"
  "  .globl code_page\n"
  "code_page:\n"
  "  mv t5, ra\n"
  "  j 2f\n"
  "1:\n"
  "  sd a1, 0(a2)\n"
  "  sfence.vma\n"
  "  jalr ra, 0(a3)\n"
  "  mv ra, t5\n"
  "  ret\n"
  "  .org code_page + 4096 - 12\n"
  "2:\n"
  "  ld t0, 0(a4)\n"
  "  add t0, t0, t0\n"
  "  beqz t0, 1b\n"
  "  .balign 4096\n"
  "  .globl old_page\n"
  "old_page:\n"
  "  li a0, 0x01d\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .globl new_page\n"
  "new_page:\n"
  "  li a0, 0x2e3\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .text\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("sfence_walk: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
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

static uint64_t miss_address(int index)
{
  return MISS_BASE + (uint64_t)index * MISS_STEP;
}

// A load of zero from a missing line holds the branch, and the wrong path
// below it starts a walk of the page that is remapped next
#define WRONG_PATH_REMAP(page, frame, pad)                                     \
  do {                                                                         \
    uint64_t value_;                                                           \
    evict(&level0_test[8]);                                                    \
    asm volatile (                                                             \
      "  ld t0, 0(%[miss])\n"                                                  \
      "  beqz t0, 1f\n"                                                        \
      "  ld t1, 0(%[address])\n"                                               \
      "  add t1, t1, t0\n"                                                     \
      "1:\n"                                                                   \
      "  sd %[entry], 0(%[slot])\n"                                            \
      "  .rept " #pad "\n"                                                     \
      "  addi t2, t2, 1\n"                                                     \
      "  .endr\n"                                                              \
      "  sfence.vma\n"                                                         \
      "  ld %[value], 0(%[address])\n"                                         \
      : [value] "=&r"(value_)                                                  \
      : [miss] "r"(miss_address(page * 4 + pad)), [address] "r"(va(page)),      \
        [entry] "r"(pte((uint64_t)frames[frame], PTE_LEAF)),                   \
        [slot] "r"(&level0_test[page])                                         \
      : "t0", "t1", "t2", "memory");                                           \
    *r++ = value_;                                                             \
  } while (0)

static void supervisor_body(void)
{
  uint64_t *r = results;
  uint64_t before;
  uint64_t after;

  WRONG_PATH_REMAP(8, 16, 0);
  WRONG_PATH_REMAP(9, 17, 1);
  WRONG_PATH_REMAP(10, 18, 3);
  WRONG_PATH_REMAP(11, 19, 0);

  // The old entry in use, then the store, SFENCE.VMA and the new entry
  evict(&level0_test[8]);
  asm volatile (
    "  ld %[before], 0(%[address])\n"
    "  sd %[entry], 0(%[slot])\n"
    "  sfence.vma\n"
    "  ld %[after], 0(%[address])\n"
    : [before] "=&r"(before), [after] "=&r"(after)
    : [address] "r"(va(12)), [entry] "r"(pte((uint64_t)frames[20], PTE_LEAF)),
      [slot] "r"(&level0_test[12])
    : "memory");
  *r++ = before;
  *r++ = after;

  // Remap twice in a row, the first time with the walk still going
  evict(&level0_test[8]);
  asm volatile (
    "  ld t0, 0(%[miss])\n"
    "  beqz t0, 1f\n"
    "  ld t1, 0(%[address])\n"
    "1:\n"
    "  sd %[entry], 0(%[slot])\n"
    "  sfence.vma\n"
    "  sd %[entry2], 0(%[slot])\n"
    "  sfence.vma\n"
    "  ld %[after], 0(%[address])\n"
    : [after] "=&r"(after)
    : [miss] "r"(miss_address(100)), [address] "r"(va(13)),
      [entry] "r"(pte((uint64_t)frames[21], PTE_LEAF)),
      [entry2] "r"(pte((uint64_t)frames[22], PTE_LEAF)), [slot] "r"(&level0_test[13])
    : "t0", "t1", "memory");
  *r++ = after;

  // Fetch runs from page 23 into page 24 on the wrong path, and page 24 is
  // remapped; first with only its level-0 line evicted, then with the root
  // and level-1 lines too
  for (int round = 0; round < 2; round++) {
    register uint64_t result asm("a0");
    register uint64_t entry asm("a1") =
      pte((uint64_t)(round == 0 ? new_page : old_page), PTE_V | PTE_R | PTE_X | PTE_A);
    register uint64_t slot asm("a2") = (uint64_t)&level0_test[24];
    register uint64_t next_page asm("a3") = va(24);
    register uint64_t miss asm("a4") = miss_address(200 + round);
    evict(&level0_test[24]);
    if (round == 1) {
      evict(&root[3]);
      evict(&level1_test[0]);
    }
    asm volatile ("jalr ra, 0(%[entry_point])\n"
                  : "=r"(result), "+r"(entry), "+r"(slot), "+r"(next_page), "+r"(miss)
                  : [entry_point] "r"(va(23))
                  : "ra", "t0", "t5", "memory");
    *r++ = result;
  }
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
  level0_test[23] = pte((uint64_t)code_page, PTE_V | PTE_R | PTE_X | PTE_A);
  level0_test[24] = pte((uint64_t)old_page, PTE_V | PTE_R | PTE_X | PTE_A);
  csr_write(satp, (8ul << 60) | ((uint64_t)root >> 12));
  asm volatile ("sfence.vma" ::: "memory");

  enter_supervisor(supervisor_body);

  uint64_t expected[9] = {0x110, 0x111, 0x112, 0x113, 0x10c, 0x114, 0x116, 0x2e3, 0x01d};
  for (int i = 0; i < 9; i++) {
    if (results[i] != expected[i]) {
      printf_lite("sfence_walk: result %d is %lx, expected %lx\n", i, results[i], expected[i]);
      exit(2 + i);
    }
  }
  return 0;
}
