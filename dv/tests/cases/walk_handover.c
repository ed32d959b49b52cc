// A data walk under the old ASID restarted onto the fetch walk of its page
#include "supervisor.h"

#define CODE_VA 0x1fffff000ul
#define NEXT_VA 0x200000000ul
#define OTHER_VA 0xc0000000ul
#define ROUNDS 5
#define EVICT_STRIDE 0x40000ul
#define EVICT_LINES 16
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

// The end of the code page, global in both spaces. Round r enters at
// handover_entries + 8 r, where a branch that the predictor has never seen
// is predicted not taken and taken. The load after it runs only on the wrong
// path and starts a data walk of the next page under A, through page-table
// lines that miss in both cache levels. The satp write to B retires while
// that walk waits on memory, and fetch runs through the no-ops into the next
// page and starts its walk under B. The SFENCE.VMA then makes both walks
// stale, and the data walk restarts under B while the fetch walk of the same
// page is in flight. No load or store may sit between the two: the DTLB holds
// every access behind its miss until the data walk fills it. The entries
// behind the one a round enters lie on its wrong path, so all eight stay.
asm(
  "  .section .text.mapped, \"ax\"\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 4096\n"
  "  .globl code_page\n"
  "code_page:\n"
  "  .org code_page + 4096 - 808 - 8 * 8\n"
  "  .globl handover_entries\n"
  "handover_entries:\n"
  "  .rept 8\n"
  "  bnez a2, 1f\n"
  "  ld t1, 0(a7)\n"
  "  .endr\n"
  "1:\n"
  "  csrw satp, a5\n"
  "  .rept 200\n"
  "  nop\n"
  "  .endr\n"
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

extern char code_page[];
extern char handover_entries[];
extern char next_a[];
extern char next_b[];

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("walk_handover: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t satp_of(const struct space *space, uint64_t asid)
{
  return (8ul << 60) | (asid << 44) | ((uint64_t)space->root >> 12);
}

// Lines that share the set of `line` in the D-cache and in the memory's
// second level push it out of both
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
    register uint64_t taken asm("a2") = 1;
    register uint64_t satp_b asm("a5") = satp_of(&space_b, ASID_B);
    register uint64_t other asm("a6") = OTHER_VA;
    register uint64_t next asm("a7") = NEXT_VA;

    csr_write(satp, satp_of(&space_a, ASID_A));
    asm volatile ("sfence.vma" ::: "memory");
    evict(&space_a.root[8]);
    evict(&space_a.next_level1[0]);
    evict(&space_a.next_level0[0]);
    evict(&space_b.root[8]);
    evict(&space_b.next_level1[0]);
    evict(&space_b.next_level0[0]);

    asm volatile ("jalr ra, 0(%[entry])\n"
                  : "=r"(result), "+r"(taken), "+r"(satp_b), "+r"(other), "+r"(next)
                  : [entry] "r"(CODE_VA + (uint64_t)(handover_entries - code_page) + 8 * (uint64_t)round)
                  : "ra", "t1", "memory");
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
      printf_lite("walk_handover: round %d ran %lx under B and %lx under A\n", round, results[round][0],
                  results[round][1]);
      exit(2 + round);
    }
  }
  csr_write(satp, 0);
  return 0;
}
