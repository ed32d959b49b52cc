// Walks of one page under two ASIDs around a satp write without a flush
//
// Address spaces A (ASID 1) and B (ASID 2) share the global code page C and
// map the page V after it to different code. The tail of C is a load that
// misses, a branch around a load of V, a write of satp to B, enough no-ops
// that fetch cannot reach V while the first load waits, three stores that
// miss and an SFENCE.VMA of an unrelated page. On the first pass the branch
// is predicted not taken, so the load of V starts a data walk of V under A
// through page-table lines evicted from both cache levels. The satp write
// refetches, fetch runs into V and walks it under B, and the SFENCE.VMA
// restarts what is still in flight. Switching back to A without a flush must
// then run A's code again, so no walk may tag B's page with A's ASID.
//
// The sequence aims at a restarted walk of A meeting the walk of B. With the
// latencies of this run the walk of A ends before the satp write retires, so
// the two do not meet here; the MMU unit testbench drives that case.
#include "supervisor.h"

#define CODE_VA 0x1fffff000ul
#define NEXT_VA 0x200000000ul
#define OTHER_VA 0xc0000000ul
#define ROUNDS 2
#define EVICT_STRIDE 0x40000ul
#define EVICT_LINES 16
#define STORE_BASE 0x83800000ul
#define MISS_BASE 0x83000000ul
#define ASID_A 1ul
#define ASID_B 2ul

struct space {
  uint64_t root[512];
  uint64_t code_level1[512];
  uint64_t code_level0[512];
  uint64_t next_level1[512];
  uint64_t next_level0[512];
};

static struct space space_a __attribute__((aligned(PAGE))) IN_IMAGE;
static struct space space_b __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t results[ROUNDS][2];

extern char code_page[];
extern char next_a[];
extern char next_b[];

asm(
  "  .section .text.mapped, \"ax\"\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 4096\n"
  "  .globl code_page\n"
  "code_page:\n"
  "  .org code_page + 4096 - 432\n"
  "  ld t0, 0(a4)\n"
  "  beqz t0, 1f\n"
  "  ld t1, 0(a7)\n"
  "1:\n"
  "  csrw satp, a5\n"
  "  .rept 100\n"
  "  nop\n"
  "  .endr\n"
  "  sd zero, 0(a3)\n"
  "  sd zero, 64(a3)\n"
  "  sd zero, 128(a3)\n"
  "  sfence.vma a6, zero\n"
  "  .balign 4096\n"
  "  .globl next_a\n"
  "next_a:\n"
  "  li a0, 0x0a1\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .globl next_b\n"
  "next_b:\n"
  "  li a0, 0x0b2\n"
  "  ret\n"
  "  .balign 4096\n"
  "  .option pop\n"
  "  .text\n");

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("walk_asid_restart: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t satp_of(const struct space *space, uint64_t asid)
{
  return (8ul << 60) | (asid << 44) | ((uint64_t)space->root >> 12);
}

// Push one line out of the D-cache, and out of the memory's second level
// too, with loads of lines that share its set in both
static void evict(const void *line)
{
  for (uint64_t i = 1; i <= EVICT_LINES; i++) {
    (void)*(volatile uint64_t *)(((uint64_t)line & ~63ul) + i * EVICT_STRIDE);
  }
}

static void map(struct space *space, const char *next)
{
  space->root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  space->root[7] = pte((uint64_t)space->code_level1, PTE_V);
  space->code_level1[511] = pte((uint64_t)space->code_level0, PTE_V);
  space->code_level0[511] = pte((uint64_t)code_page, PTE_V | PTE_R | PTE_X | PTE_A | PTE_G);
  space->root[8] = pte((uint64_t)space->next_level1, PTE_V);
  space->next_level1[0] = pte((uint64_t)space->next_level0, PTE_V);
  space->next_level0[0] = pte((uint64_t)next, PTE_V | PTE_R | PTE_X | PTE_A);
}

static void supervisor_body(void)
{
  for (int round = 0; round < ROUNDS; round++) {
    register uint64_t result asm("a0");
    register uint64_t miss asm("a4") = MISS_BASE + (uint64_t)round * (PAGE + 64);
    register uint64_t satp_b asm("a5") = satp_of(&space_b, ASID_B);
    register uint64_t other asm("a6") = OTHER_VA;
    register uint64_t next asm("a7") = NEXT_VA;
    register uint64_t stores asm("a3") = STORE_BASE + (uint64_t)round * 0x10000;

    csr_write(satp, satp_of(&space_a, ASID_A));
    asm volatile ("sfence.vma" ::: "memory");
    evict(&space_a.root[8]);
    evict(&space_a.next_level1[0]);
    evict(&space_a.next_level0[0]);
    evict(&space_b.root[8]);
    evict(&space_b.next_level1[0]);
    evict(&space_b.next_level0[0]);

    // Runs the end of the code page under A and the next page under B
    asm volatile ("jalr ra, 0(%[entry])\n"
                  : "=r"(result), "+r"(miss), "+r"(satp_b), "+r"(other), "+r"(next),
                    "+r"(stores)
                  : [entry] "r"(CODE_VA + PAGE - 432)
                  : "ra", "t0", "t1", "memory");
    results[round][0] = result;

    // Back to A without a flush: the next page must run A's code
    csr_write(satp, satp_of(&space_a, ASID_A));
    asm volatile ("jalr ra, 0(%[entry])\n"
                  : "=r"(result)
                  : [entry] "r"(NEXT_VA)
                  : "ra", "memory");
    results[round][1] = result;
  }
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  map(&space_a, next_a);
  map(&space_b, next_b);
  csr_write(satp, satp_of(&space_a, ASID_A));
  asm volatile ("sfence.vma" ::: "memory");

  enter_supervisor(supervisor_body);

  for (int round = 0; round < ROUNDS; round++) {
    if (results[round][0] != 0x0b2 || results[round][1] != 0x0a1) {
      printf_lite("walk_asid_restart: round %d ran %lx under B and %lx under A\n",
                  round, results[round][0], results[round][1]);
      exit(2 + round);
    }
  }
  csr_write(satp, 0);
  return 0;
}
