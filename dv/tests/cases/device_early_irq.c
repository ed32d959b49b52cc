// Device counter reads that enter an empty pipe behind a FENCE, under MEI and MTI swept over cycle offsets
#include "lib.h"

#define CAUSE_INTERRUPT (1ul << 63)
#define MIE_MTIE (1ul << 7)
#define MIE_MEIE (1ul << 11)

#define OFFSETS 96
#define LOADS 8
#define SHAPES 3
#define REPORTS 8
#define TIMER_LEAD 24

enum { KIND_MEI, KIND_MTI, KINDS };

// Each FENCE retires with a flush, so the bundle after it reaches E4 with
// nothing in E5 to W, and its device read can go out before W. The device
// load stands alone, first in a pair beside a load of a1, or second.
#define BLOCK(name, body)            \
  "  .globl " #name "\n"            \
  #name ":\n"                       \
  "  li t2, 0\n"                    \
  "  .globl " #name "_loads\n"      \
  #name "_loads:\n"                 \
  "  .rept 8\n"                     \
  "  fence\n"                       \
  body                              \
  "  .endr\n"                       \
  "  .globl " #name "_done\n"       \
  #name "_done:\n"                  \
  "  mv a0, t2\n"                   \
  "  ret\n"

asm(
  "  .text\n"
  "  .option push\n"
  "  .option norvc\n"
  "  .balign 64\n"
  BLOCK(block_alone, "  ld t1, 0(a0)\n  add t2, t2, t1\n")
  BLOCK(block_first, "  ld t1, 0(a0)\n  ld t4, 0(a1)\n  add t2, t2, t1\n")
  BLOCK(block_second, "  ld t4, 0(a1)\n  ld t1, 0(a0)\n  add t2, t2, t1\n")
  "  .option pop\n");

#define DECLARE(name) \
  uint64_t name(uint64_t device, volatile uint64_t *memory); extern char name##_loads[], name##_done[]
DECLARE(block_alone);
DECLARE(block_first);
DECLARE(block_second);

typedef uint64_t (*block_t)(uint64_t device, volatile uint64_t *memory);

static volatile uint64_t memory_word = 7;
static volatile uint64_t taken[KINDS];
static volatile uint64_t during[KINDS];
static uint64_t failures[KINDS];
static uint64_t failed_total;
static const char kind_names[KINDS][4] = {"MEI", "MTI"};

static void note(int kind, uint64_t epc)
{
  static char *const ranges[SHAPES][2] = {
    {block_alone_loads, block_alone_done},
    {block_first_loads, block_first_done},
    {block_second_loads, block_second_done},
  };
  taken[kind]++;
  for (int shape = 0; shape < SHAPES; shape++) {
    if (epc > (uint64_t)ranges[shape][0] && epc <= (uint64_t)ranges[shape][1]) {
      during[kind]++;
    }
  }
}

uint64_t handle_trap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == (CAUSE_INTERRUPT | 11)) {
    note(KIND_MEI, epc);
    dev_write(DEV_MEIP, 0);
    (void)dev_read(DEV_MEIP);
    return epc;
  }
  if (cause == (CAUSE_INTERRUPT | 7)) {
    note(KIND_MTI, epc);
    csr_write(CSR_MTIMECMP, ~0ul);
    return epc;
  }
  printf_lite("device_early_irq: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(90);
}

static void arm(int kind, uint64_t offset)
{
  if (kind == KIND_MEI) {
    dev_write(DEV_DELAY, offset);
    dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
  } else {
    csr_write(CSR_MTIMECMP, csr_read(time) + TIMER_LEAD + offset);
  }
}

static int wait_for(int kind, uint64_t target)
{
  for (int spin = 0; spin < 4000; spin++) {
    if (taken[kind] >= target) {
      return 1;
    }
  }
  return 0;
}

// The handler never reads the counter, so the loads must see the values
// right after `before`, and the counter must have moved by LOADS plus the
// read after the block
static void run_round(int kind, int shape, uint64_t offset)
{
  static const block_t blocks[SHAPES] = {block_alone, block_first, block_second};
  uint64_t target = taken[kind] + 1;
  uint64_t before = dev_read(DEV_COUNTER);
  arm(kind, offset);
  uint64_t sum = blocks[shape](DEV_COUNTER, &memory_word);
  uint64_t after = dev_read(DEV_COUNTER);
  int arrived = wait_for(kind, target);
  uint64_t expected = LOADS * before + LOADS * (LOADS + 1) / 2;
  if (sum == expected && after == before + LOADS + 1 && arrived) {
    return;
  }
  failures[kind]++;
  if (failed_total++ < REPORTS) {
    printf_lite("device_early_irq: %s shape %d offset %lu: sum %lu, expected %lu, counter %lu after %lu, "
                "interrupt %s\n", kind_names[kind], shape, offset, sum, expected, after, before,
                arrived ? "taken" : "lost");
  }
}

int main(void)
{
  csr_write(CSR_MTIMECMP, ~0ul);
  csr_write(mie, MIE_MTIE | MIE_MEIE);
  csr_set(mstatus, MSTATUS_MIE);
  for (int kind = 0; kind < KINDS; kind++) {
    for (int shape = 0; shape < SHAPES; shape++) {
      for (uint64_t offset = 0; offset < OFFSETS; offset++) {
        run_round(kind, shape, offset);
      }
    }
  }
  csr_clear(mstatus, MSTATUS_MIE);

  int coverage = 1;
  for (int kind = 0; kind < KINDS; kind++) {
    printf_lite("device_early_irq: %s %d rounds, %lu failed, %lu taken during the loads\n", kind_names[kind],
                SHAPES * OFFSETS, failures[kind], during[kind]);
    if (during[kind] == 0) {
      coverage = 0;
    }
  }
  check(failed_total == 0, 2);
  check(coverage, 3);
  return 0;
}
