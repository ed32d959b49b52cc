// A prefetch trained through one virtual page of a frame while its line sits
// dirty in the set of another virtual page of the same frame. The prefetch
// probes the other sets, evicts the copy with its writeback and reads the line
// only after the write response, so the line is cached once and never stale.
#include "supervisor.h"
#define PF_MODEL_OWN_TRAP
#include "pf_model.h"

#define TEST_VA 0xc0000000ul
#define ROUNDS 8

static uint64_t root[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level1_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint64_t level0_test[512] __attribute__((aligned(PAGE))) IN_IMAGE;
static uint8_t frame[PAGE] __attribute__((aligned(4 * PAGE))) IN_IMAGE;
static volatile uint64_t mismatches;
static volatile uint64_t first_mismatch;

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == 9) {
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("pf_model_synonym: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(0x80 | (int)(cause & 0x3f));
}

static uint64_t synonym(int page, uint64_t offset)
{
  return TEST_VA + page * PAGE + offset;
}

static void compare(uint64_t seen, uint64_t wanted, uint64_t code)
{
  if (seen != wanted) {
    if (!mismatches) {
      first_mismatch = code;
    }
    mismatches++;
  }
}

static uint64_t value_of(int round, int word)
{
  return 0x5e0e000000000000ul + ((uint64_t)round << 8) + word;
}

static void supervisor_body(void)
{
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t line = (8 + round) * LINE_BYTES;
    uint64_t word = 8 * (round % 4);

    // Dirty through page 1, then a stream through page 0 that asks for the line
    *(volatile uint64_t *)synonym(1, line + word) = value_of(round, 0);
    asm volatile ("fence" ::: "memory");
    train(synonym(0, line - 7 * LINE_BYTES), LINE_BYTES, 4);

    // A store through page 3 while the prefetch is on its way
    *(volatile uint64_t *)synonym(3, line + word + 32) = value_of(round, 1);
    wait_cycles(30 * round);
    compare(*(volatile uint64_t *)synonym(2, line + word), value_of(round, 0), 100 + round);
    compare(*(volatile uint64_t *)synonym(0, line + word), value_of(round, 0), 200 + round);
    compare(*(volatile uint64_t *)synonym(1, line + word + 32), value_of(round, 1), 300 + round);
  }

  // Every line through every page
  for (int round = 0; round < ROUNDS; round++) {
    uint64_t line = (8 + round) * LINE_BYTES;
    uint64_t word = 8 * (round % 4);
    for (int page = 0; page < 4; page++) {
      compare(*(volatile uint64_t *)synonym(page, line + word), value_of(round, 0), 400 + round * 4 + page);
      compare(*(volatile uint64_t *)synonym(page, line + word + 32), value_of(round, 1), 500 + round * 4 + page);
    }
  }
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

  // S-mode reads the cycle counter in its waits
  csr_set(mcounteren, 1);
  prefetch_on(4, 4);
  enter_supervisor(supervisor_body);
  prefetch_off();
  printf_lite("pf_model_synonym: %lu mismatches, first at case %lu\n", mismatches, first_mismatch);
  return mismatches == 0 ? 0 : 1;
}
