// Walks in flight across a change of ASID and root without SFENCE.VMA: two
// loads miss right behind the satp write, so their walks start under the old
// translation and meet the walks of the same loads after the write's flush
#include "supervisor.h"

#define ROUNDS 6
#define TABLE_BASE 0x81800000ul
#define FRAME_BASE 0x81900000ul
#define CONFLICT_BASE 0x82800000ul
#define WAY_BYTES 0x4000ul
#define PAGE_VA 0xd0000000ul
#define MEGAPAGE 0x200000ul
#define SECOND_PAGE (8 * PAGE)
#define ASID_A 1ul
#define ASID_B 2ul

// Tables: root, level 1 and one level 0 per round, for each address space
#define ROOT(space) ((uint64_t *)(TABLE_BASE + (space) * 0x40000))
#define LEVEL1(space) ((uint64_t *)(TABLE_BASE + (space) * 0x40000 + PAGE))
#define LEVEL0(space, round) ((uint64_t *)(TABLE_BASE + (space) * 0x40000 + (2 + (round)) * PAGE))
#define FRAME(space, round, page) (FRAME_BASE + ((((space) * ROUNDS + (round)) * 2 + (page)) * PAGE))

static uint64_t satp_a;
static uint64_t satp_b;
static uint64_t total;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("asid_walk: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static void build(int space)
{
  uint64_t *root = ROOT(space);
  uint64_t *level1 = LEVEL1(space);
  root[1] = pte(0x40000000ul, PTE_LEAF | PTE_G);
  root[2] = pte(0x80000000ul, PTE_LEAF | PTE_X | PTE_G);
  root[3] = pte((uint64_t)level1, PTE_V);
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t *level0 = LEVEL0(space, round);
    level1[(PAGE_VA - 0xc0000000ul) / MEGAPAGE + round] = pte((uint64_t)level0, PTE_V);
    level0[0] = pte(FRAME(space, round, 0), PTE_LEAF);
    level0[SECOND_PAGE / PAGE] = pte(FRAME(space, round, 1), PTE_LEAF);
    for (int page = 0; page < 2; page++) {
      uint64_t *frame = (uint64_t *)FRAME(space, round, page);
      for (int word = 0; word < 4; word++) {
        frame[word] = ((uint64_t)(space + 1) << 48) | ((uint64_t)round << 32) | ((uint64_t)page << 16) | word;
      }
    }
  }
}

// Push the level-0 table lines out of the D-cache, so the walks wait on memory
static void evict_tables(int round)
{
  for (int space = 0; space < 2; space++) {
    uint64_t line = (uint64_t)LEVEL0(space, round);
    for (int part = 0; part < 2; part++) {
      for (uint64_t way = 1; way <= 12; way++) {
        (void)*(volatile uint64_t *)(CONFLICT_BASE + (line & 0xffffful) + part * 64 + way * WAY_BYTES * 64);
      }
    }
  }
}

static void supervisor_body(void)
{
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t first = PAGE_VA + round * MEGAPAGE;
    uint64_t second = first + SECOND_PAGE;
    uint64_t a0;
    uint64_t a1;
    uint64_t a2;
    uint64_t a3;
    evict_tables(round);

    // A to B, loads of both pages right behind the write
    asm volatile ("csrw satp, %4\n  ld %0, 0(%5)\n  ld %1, 0(%6)\n"
                  "  csrw satp, %7\n  ld %2, 8(%5)\n  ld %3, 8(%6)\n"
                  : "=&r"(a0), "=&r"(a1), "=&r"(a2), "=&r"(a3)
                  : "r"(satp_b), "r"(first), "r"(second), "r"(satp_a)
                  : "memory");
    total = total * 31 + a0 + a1 * 3 + a2 * 5 + a3 * 7;

    // The other order, with the walks of A's translation still cached in the L2 TLB
    asm volatile ("csrw satp, %4\n  ld %0, 16(%6)\n  ld %1, 16(%5)\n"
                  "  csrw satp, %7\n  ld %2, 24(%6)\n  ld %3, 24(%5)\n"
                  : "=&r"(a0), "=&r"(a1), "=&r"(a2), "=&r"(a3)
                  : "r"(satp_b), "r"(first), "r"(second), "r"(satp_a)
                  : "memory");
    total = total * 31 + a0 + a1 * 3 + a2 * 5 + a3 * 7;
  }
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  build(0);
  build(1);
  asm volatile ("fence" ::: "memory");
  satp_a = (8ul << 60) | (ASID_A << 44) | ((uint64_t)ROOT(0) >> 12);
  satp_b = (8ul << 60) | (ASID_B << 44) | ((uint64_t)ROOT(1) >> 12);
  csr_write(satp, satp_a);
  asm volatile ("sfence.vma" ::: "memory");
  enter_supervisor(supervisor_body);
  csr_write(satp, 0);
  asm volatile ("sfence.vma" ::: "memory");
  printf_lite("asid_walk: %lx\n", total);
  return 0;
}
