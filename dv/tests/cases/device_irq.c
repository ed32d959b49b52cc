// Device counter reads under interrupts swept over every cycle offset after their arming write
#include "supervisor.h"

#define CAUSE_INTERRUPT (1ul << 63)
#define MIE_STIE (1ul << 5)
#define MIE_MTIE (1ul << 7)
#define MIE_SEIE (1ul << 9)
#define MIE_MEIE (1ul << 11)
#define MENVCFG_STCE (1ul << 63)

#define OFFSETS 48
#define LOADS 10
#define SHAPES 3
#define REPORTS 8
// The timer compare is set this many cycles ahead, about the time from the
// CSR write to the first device load, so the offsets fall on the loads
#define TIMER_LEAD 32

// ld t1, 0(a0)
#define DEVICE_LOAD 0x00053303u

enum { KIND_MEI, KIND_MTI, KIND_SEI, KIND_STI, KINDS };

// Each block reads the counter at a0 ten times and returns the sum. The
// device load stands alone, first in a pair with an ALU operation, or second
// in a pair behind a load of a1. The jump ahead of each run starts a new
// bundle, so the pairs line up as written.
#define BLOCK(name, body)            \
  "  .globl " #name "\n"            \
  #name ":\n"                       \
  "  li t2, 0\n"                    \
  "  j 1f\n"                        \
  "1:\n"                            \
  "  .globl " #name "_loads\n"      \
  #name "_loads:\n"                 \
  "  .rept 10\n"                    \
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
  BLOCK(block_first, "  ld t1, 0(a0)\n  addi t5, t5, 1\n  add t2, t2, t1\n")
  BLOCK(block_second, "  ld t4, 0(a1)\n  ld t1, 0(a0)\n  add t2, t2, t1\n  add t4, t4, t1\n")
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
static volatile uint64_t at_load[KINDS];
static volatile uint64_t last_epc[KINDS];
static uint64_t failures[KINDS];
static uint64_t failed_total;
static const char kind_names[KINDS][4] = {"MEI", "MTI", "SEI", "STI"};

// An interrupt taken past the first device load of a block arrived while
// the loads were running
static void note(int kind, uint64_t epc)
{
  static char *const ranges[SHAPES][2] = {
    {block_alone_loads, block_alone_done},
    {block_first_loads, block_first_done},
    {block_second_loads, block_second_done},
  };
  taken[kind]++;
  last_epc[kind] = epc;
  for (int shape = 0; shape < SHAPES; shape++) {
    if (epc < (uint64_t)ranges[shape][0] || epc > (uint64_t)ranges[shape][1]) {
      continue;
    }
    if (epc > (uint64_t)ranges[shape][0]) {
      during[kind]++;
    }
    if (*(volatile uint32_t *)epc == DEVICE_LOAD) {
      at_load[kind]++;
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
  if (cause == 9) {
    // ECALL from S: back to M after the mret
    csr_set(mstatus, MSTATUS_MPP);
    return return_pc[0];
  }
  printf_lite("device_irq: trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(90);
}

uint64_t handle_strap(uint64_t cause, uint64_t epc, uint64_t tval, uint64_t *regs)
{
  (void)regs;
  if (cause == (CAUSE_INTERRUPT | 9)) {
    note(KIND_SEI, epc);
    dev_write(DEV_SEIP, 0);
    (void)dev_read(DEV_SEIP);
    return epc;
  }
  if (cause == (CAUSE_INTERRUPT | 5)) {
    note(KIND_STI, epc);
    csr_write(CSR_STIMECMP, ~0ul);
    return epc;
  }
  printf_lite("device_irq: supervisor trap cause %lx epc %lx tval %lx\n", cause, epc, tval);
  exit(91);
}

static void arm(int kind, uint64_t offset)
{
  switch (kind) {
    case KIND_MEI:
      dev_write(DEV_DELAY, offset);
      dev_write(DEV_DELAY_MASK, IRQ_LINE_MEI);
      break;
    case KIND_SEI:
      dev_write(DEV_DELAY, offset);
      dev_write(DEV_DELAY_MASK, IRQ_LINE_SEI);
      break;
    case KIND_MTI:
      csr_write(CSR_MTIMECMP, csr_read(time) + TIMER_LEAD + offset);
      break;
    default:
      csr_write(CSR_STIMECMP, csr_read(time) + TIMER_LEAD + offset);
      break;
  }
}

static int wait_for(int kind, uint64_t target)
{
  for (int spin = 0; spin < 2000; spin++) {
    if (taken[kind] >= target) {
      return 1;
    }
  }
  return 0;
}

// One round: the arming write, then the ten device loads. The handler never
// reads the counter, so the loads must see the ten values after `before`.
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
    printf_lite("device_irq: %s shape %d offset %lu: sum %lu, expected %lu, counter %lu after %lu, "
                "interrupt %s at %lx\n", kind_names[kind], shape, offset, sum, expected, after, before,
                arrived ? "taken" : "lost", last_epc[kind]);
  }
}

static void sweep(int kind)
{
  for (int shape = 0; shape < SHAPES; shape++) {
    for (uint64_t offset = 0; offset < OFFSETS; offset++) {
      run_round(kind, shape, offset);
    }
  }
}

static void supervisor_main(void)
{
  csr_set(sstatus, MSTATUS_SIE);
  sweep(KIND_SEI);
  sweep(KIND_STI);
  csr_clear(sstatus, MSTATUS_SIE);
  asm volatile ("ecall" ::: "memory");
}

int main(void)
{
  // Machine external and timer interrupts in M-mode
  csr_write(CSR_MTIMECMP, ~0ul);
  csr_write(mie, MIE_MTIE | MIE_MEIE);
  csr_set(mstatus, MSTATUS_MIE);
  sweep(KIND_MEI);
  sweep(KIND_MTI);

  // Supervisor external and timer interrupts, delegated, in S-mode
  csr_write(mideleg, MIE_SEIE | MIE_STIE);
  csr_set(0x30a, MENVCFG_STCE);
  csr_set(mcounteren, 2);
  csr_write(CSR_STIMECMP, ~0ul);
  csr_write(stvec, strap_entry);
  csr_write(sscratch, csr_read(mscratch) - 1024);
  csr_set(mie, MIE_SEIE | MIE_STIE);
  enter_supervisor(supervisor_main);
  csr_clear(mstatus, MSTATUS_MIE);

  int coverage = 1;
  for (int kind = 0; kind < KINDS; kind++) {
    printf_lite("device_irq: %s %d rounds, %lu failed, %lu taken during the loads, %lu at a device load\n",
                kind_names[kind], SHAPES * OFFSETS, failures[kind], during[kind], at_load[kind]);
    if (during[kind] == 0) {
      coverage = 0;
    }
  }
  check(failed_total == 0, 2);
  // Without an interrupt taken during the loads the sweep missed its window
  check(coverage, 3);
  return 0;
}
